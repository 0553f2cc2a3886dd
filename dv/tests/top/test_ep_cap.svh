// Capping controller clamps and recovery

// The stimulus comes from the program that the pre script writes
class test_ep_cap extends test_ep_loop_base;
endclass
