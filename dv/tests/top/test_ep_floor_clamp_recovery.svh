// Floor clamp and recovery after a load drop

// The stimulus comes from the program that the pre script writes
class test_ep_floor_clamp_recovery extends test_ep_loop_base;
endclass
