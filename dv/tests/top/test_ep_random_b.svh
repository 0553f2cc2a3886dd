// Random epoch settings, gating and activity

// The stimulus comes from the program that the pre script writes
class test_ep_random_b extends test_ep_loop_base;
endclass
