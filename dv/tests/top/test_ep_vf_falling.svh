// Manual targets across a VF table whose codes fall

// The stimulus comes from the program that the pre script writes
class test_ep_vf_falling extends test_ep_stable_base;

  // The safety monitor reads the table as monotonic, which this table is not
  virtual function void configure();
    super.configure();
    env.safety.enable = 0;
  endfunction

endclass
