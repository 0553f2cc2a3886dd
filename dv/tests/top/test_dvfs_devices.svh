// DVFS traffic across device timings and resets
class test_dvfs_devices extends test_dvfs_traffic;

  virtual function void configure();
    super.configure();
    max_epochs = 90;
  endfunction

  // Set the global acknowledge, lock and drop latencies of the devices
  function void set_latencies(int vreg_ack, int vreg_drop, int pll_lock, int pll_drop);
    env.vreg.ack_latency = vreg_ack;
    env.vreg.drop_latency = vreg_drop;
    env.pll.lock_cycles = pll_lock;
    env.pll.drop_latency = pll_drop;
  endfunction

  // Reset after a request has risen, with every regulator at the next boot voltage at release
  task reset_in_flight(int limit, int offset, int cycles, int boot_vcode);
    int waited;
    longint unsigned from;

    // Wait for a request, then for the offset
    waited = 0;
    while (env.vif.vreg_req == '0 && env.vif.pll_req == '0 && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(offset);
    note($sformatf("reset for %0d cycles at cycle %0d, requests up %0x %0x", cycles, env.cycle,
                   env.vif.vreg_req, env.vif.pll_req));

    // Hold reset, and raise every regulator to the boot voltage while it is low
    from = env.tick + 1;
    env.reset_at(from, cycles);
    env.wait_cycles(2);

    // A device that holds its acknowledge through reset still abandons the request that reset
    // dropped. Its timers are cleared here, because the bench skips the fall while it holds.
    for (int d = 0; d < NV; d++) begin
      if (env.vreg.fault[d] == FAULT_HELD_THROUGH_RESET) begin
        env.vreg.ack_timer[d]  = -1;
        env.vreg.late_timer[d] = -1;
        env.vreg.target[d]     = env.vreg.volt_low(d);
      end
      if (env.vreg.volt_low(d) < boot_vcode) begin
        env.vreg.volt_code[d] = real'(boot_vcode);
        env.vreg.target[d] = boot_vcode;
      end
    end
    for (int f = 0; f < NF; f++)
    if (env.pll.fault[f] == FAULT_HELD_THROUGH_RESET) begin
      env.pll.lock_timer[f] = -1;
      env.pll.late_timer[f] = -1;
    end
    env.wait_tick(from + longint'(cycles));

    // Reload the reset table into the safety monitor, as reset did in the register block
    env.load_vf_reset();
    env.safety.dirty = 1;
  endtask

  virtual task run_dvfs_line(string text);
    string fields[$];
    split(text, fields);
    if (fields.size() < 6 || (fields[1] != "PLANT" && fields[1] != "RESET")) begin
      super.run_dvfs_line(text);
      return;
    end
    wait_cycle(longint'(fields[0].atoi()));
    env.log.line($sformatf("EPCMD %0d %s", env.cycle, text.substr(0, text.len() - 2)));
    if (fields[1] == "PLANT")
      set_latencies(fields[2].atoi(), fields[3].atoi(), fields[4].atoi(), fields[5].atoi());
    else reset_in_flight(fields[2].atoi(), fields[3].atoi(), fields[4].atoi(), fields[5].atoi());
  endtask

endclass
