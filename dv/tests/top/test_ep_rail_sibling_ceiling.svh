// Rail promotion against sibling ceilings

// The stimulus comes from the program that the pre script writes
class test_ep_rail_sibling_ceiling extends test_ep_loop_base;
endclass
