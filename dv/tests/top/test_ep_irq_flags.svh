// Run interrupt bits of every epoch of a random program against the model

// The stimulus comes from the program that the pre script writes
class test_ep_irq_flags extends test_ep_stable_base;
endclass
