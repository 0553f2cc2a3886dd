// Long-limit step response

// The stimulus comes from the program that the pre script writes
class test_ep_limit_step extends test_ep_loop_base;
endclass
