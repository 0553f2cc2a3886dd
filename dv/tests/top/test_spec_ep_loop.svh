// Directed estimator, averager and capping programs

// The stimulus comes from the program that the pre script writes
class test_spec_ep_loop extends test_spec_loop_base;
endclass
