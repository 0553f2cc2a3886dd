// Voltage raise and return within one epoch

// The stimulus comes from the program that the pre script writes
class test_ep_vrep_return extends test_ep_loop_base;
endclass
