// Closed-loop activity step

// The stimulus comes from the program that the pre script writes
class test_ep_closed_loop extends test_ep_loop_base;
endclass
