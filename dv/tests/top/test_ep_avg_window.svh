// Window averages and boundaries

// The stimulus comes from the program that the pre script writes
class test_ep_avg_window extends test_ep_loop_base;
endclass
