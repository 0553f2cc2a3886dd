// DVFS_VF writes refused while a domain is in error
class test_lock_vf_domain_error extends test_lock_base;

  int domain = 1;

  virtual function void configure();
    env.adc.enable = 0;
    env.max_ticks = 80 * 1024;
    env.vreg.fault[domain] = FAULT_MISSING;
  endfunction

  // Move the targets between the ends of the table until the regulator is in error
  task wait_vreg_error(int limit);
    logic [31:0] value;
    for (int attempt = 0; attempt < limit; attempt++) begin
      dvfs_uniform(attempt % 2 == 0 ? 15 : 0);
      env.wait_epoch_cycle(900);
      read("DVFS_VREG_ERR_LO", value);
      if (value[domain]) return;
    end
    error($sformatf("regulator %0d never reached its error state", domain));
  endtask

  virtual task run();
    logic [31:0] entry;
    logic [31:0] value;
    write("DVFS_VREG_TIMEOUT", 1200);
    write("DVFS_PLL_TIMEOUT", 400);

    // Drive regulator 1 into its error state, then disable and wait for idle
    note($sformatf("regulator %0d with a missing acknowledge", domain));
    write("DVFS_CTRL", 1);
    wait_vreg_error(40);
    write("DVFS_CTRL", 0);
    wait_dvfs_idle(400);

    // Refused while the flag is set, even when disabled and idle
    note("DVFS_VF write with a domain in error");
    read("DVFS_VF", entry, 7);
    write("DVFS_VF", entry, 7, 1);
    write("DVFS_VF", entry ^ 32'h1, 3, 1);
    read("DVFS_VREG_ERR_LO", value);
    check_eq("error flag still set", value[domain], 1);

    // Served once the flag is cleared
    note("DVFS_VF write after the clear");
    write("DVFS_VREG_ERR_LO", 32'h1 << domain);
    read("DVFS_VREG_ERR_LO", value);
    check_eq("error flag after the clear", value[domain], 0);

    // The clear sends the engine through its request gap, so wait for idle first
    wait_dvfs_idle(400);
    write("DVFS_VF", entry, 7);
    read("DVFS_VF", value, 7);
    check_eq("DVFS_VF[7]", value, entry);
  endtask

endclass
