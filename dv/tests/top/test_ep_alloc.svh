// Allocator P-states

// The stimulus comes from the program that the pre script writes
class test_ep_alloc extends test_ep_loop_base;
endclass
