// Estimator with voltage changes mid-epoch

// The stimulus comes from the program that the pre script writes
class test_ep_estimator extends test_ep_loop_base;
endclass
