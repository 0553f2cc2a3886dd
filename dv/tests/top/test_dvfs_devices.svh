// DVFS traffic across device timings and resets
class test_dvfs_devices extends test_dvfs_traffic;

  virtual function void configure();
    super.configure();
    max_epochs = 100;
  endfunction

  // Set the acknowledge, lock and drop latencies of the devices and the slew of new moves
  function void set_latencies(int vreg_ack, int vreg_drop, int pll_lock, int pll_drop, int slew);
    env.vreg.ack_latency = vreg_ack;
    env.vreg.drop_latency = vreg_drop;
    env.pll.lock_cycles = pll_lock;
    env.pll.drop_latency = pll_drop;
    env.vreg.slew_cycles = slew;
  endfunction

  // Reset after a request has risen, with the regulators booting at a given voltage
  task reset_in_flight(int limit, int offset, int cycles, int boot_vcode);
    int waited;

    // Wait for a request, then for the offset
    waited = 0;
    while (env.vif.vreg_req == '0 && env.vif.pll_req == '0 && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(offset);
    note($sformatf("reset for %0d cycles at cycle %0d, requests up %0x %0x", cycles, env.cycle,
                   env.vif.vreg_req, env.vif.pll_req));
    env.vreg.boot_vcode = boot_vcode;
    env.reset(cycles);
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
    if (fields[1] == "PLANT" && (fields.size() < 7 || fields[6].atoi() < 1))
      error($sformatf("program line %0d needs four latencies and a slew: %s", line_number, text));
    else if (fields[1] == "PLANT")
      set_latencies(fields[2].atoi(), fields[3].atoi(), fields[4].atoi(), fields[5].atoi(),
                    fields[6].atoi());
    else reset_in_flight(fields[2].atoi(), fields[3].atoi(), fields[4].atoi(), fields[5].atoi());
  endtask

endclass
