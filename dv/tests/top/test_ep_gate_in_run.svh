// Gating changes inside the allocator run, targets against the model's run at the grant

// The stimulus comes from the program that the pre script writes
class test_ep_gate_in_run extends test_ep_stable_base;
endclass
