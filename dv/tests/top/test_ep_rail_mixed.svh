// Rail pricing with mixed P-states on a rail

// The stimulus comes from the program that the pre script writes
class test_ep_rail_mixed extends test_ep_loop_base;
endclass
