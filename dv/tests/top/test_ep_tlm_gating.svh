// Telemetry gating, missing and out-of-slot beats

// The stimulus comes from the program that the pre script writes
class test_ep_tlm_gating extends test_ep_loop_base;
endclass
