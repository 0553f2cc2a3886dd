// Regulator and PLL codes through a controller reset
class test_dvfs_reset_code_hold extends lat_test_base;

  localparam int ACK_AFTER = 350;
  localparam int SLOTS = NV + NF;

  // Place every regulator acknowledge a fixed number of cycles after its request rises
  class vreg_ack_hook extends lat_hook;
    longint unsigned due[NV];
    bit waiting[NV];
    bit last_req[NV];
    longint unsigned placed;

    virtual function void cycle(lat_env env);
      bit req;
      for (int d = 0; d < NV; d++) begin
        req = env.vif.vreg_req[d] === 1'b1;

        // Drop a placed acknowledge whose request is gone
        if (waiting[d] && (env.in_reset || !req)) begin
          waiting[d] = 0;
          env.vreg.fault[d] = FAULT_NONE;
        end

        // Hold the model's own acknowledge back at the rise
        if (!env.in_reset && req && !last_req[d]) begin
          env.vreg.fault[d] = FAULT_MISSING;
          due[d] = env.tick + longint'(ACK_AFTER);
          waiting[d] = 1;
        end

        // Release it in the placed cycle
        if (waiting[d] && env.tick == due[d]) begin
          env.vreg.fault[d] = FAULT_NONE;
          env.vreg.ack_timer[d] = 0;
          waiting[d] = 0;
          placed++;
        end
        last_req[d] = req;
      end
    endfunction
  endclass

  // Check every code port from the first reset cycle up to its next start
  // Slot n is regulator n for n < NV and PLL n - NV otherwise.
  class code_hook extends lat_hook;
    bit watching[SLOTS];
    bit high_at_reset[SLOTS];
    int held[SLOTS];
    bit last_req[SLOTS];
    bit was_in_reset = 1;
    int vreg_high;
    int pll_high;
    longint unsigned high_checks;
    longint unsigned low_checks;
    longint unsigned reset_checks;

    virtual function void cycle(lat_env env);
      bit req;
      int code;
      int domain;
      string kind;
      string where;
      string source;
      where = env.in_reset ? "a reset cycle" : $sformatf("cycle %0d", env.cycle);

      // Count the requests that the reset edge at the end of this cycle drops
      if (env.in_reset && !was_in_reset) begin
        vreg_high = 0;
        pll_high = 0;
      end
      for (int n = 0; n < SLOTS; n++) begin
        domain = n < NV ? n : n - NV;
        kind = n < NV ? "regulator" : "PLL";
        req = n < NV ? env.vif.vreg_req[domain] === 1'b1 : env.vif.pll_req[domain] === 1'b1;
        code = n < NV ? int'(env.vif.vreg_code[domain]) : int'(env.vif.pll_code[domain]);
        if (env.in_reset && !was_in_reset) begin
          watching[n] = 1;
          held[n] = code;
          high_at_reset[n] = req;
          if (req && n < NV) vreg_high++;
          if (req && n >= NV) pll_high++;
        end else if (watching[n] && !env.in_reset && req && !last_req[n]) watching[n] = 0;
        else if (watching[n]) begin
          if (high_at_reset[n]) begin
            high_checks++;
            if (env.in_reset) reset_checks++;
          end else low_checks++;

          // Report a port once and stop following it until the next reset
          if (code != held[n]) begin
            source = "its last start";
            if (high_at_reset[n]) source = "the request that the reset dropped";
            env.log.error(env.tick, $sformatf("%s %0d code 0x%02x in %s, expected 0x%02x held from %s",
                                              kind, domain, code, where, held[n], source));
            watching[n] = 0;
          end
        end
        last_req[n] = req;
      end
      was_in_reset = env.in_reset;
    endfunction
  endclass

  // First request of every port after a reset, and the acknowledge it gets
  class boot_hook extends lat_hook;
    longint rise[SLOTS];
    int code[SLOTS];
    longint ack[SLOTS];
    bit last_req[SLOTS];
    bit last_ack[SLOTS];
    int gap;
    longint unsigned early;

    virtual function void cycle(lat_env env);
      bit req;
      bit held;
      int domain;
      for (int n = 0; n < SLOTS; n++) begin
        domain = n < NV ? n : n - NV;
        req = n < NV ? env.vif.vreg_req[domain] === 1'b1 : env.vif.pll_req[domain] === 1'b1;
        held = n < NV ? env.vreg.ack[domain] : env.pll.ack[domain];
        if (env.in_reset) begin
          rise[n] = -1;
          ack[n] = -1;
          last_req[n] = 0;
          last_ack[n] = held;
          continue;
        end

        // Take the acknowledge that the port held in the cycle before
        if (held && !last_ack[n] && last_req[n] && rise[n] >= 0 && ack[n] < 0)
          ack[n] = longint'(env.cycle) - 1;
        if (req && !last_req[n] && rise[n] < 0) begin
          rise[n] = longint'(env.cycle);
          code[n] = n < NV ? int'(env.vif.vreg_code[domain]) : int'(env.vif.pll_code[domain]);
        end

        // Keep every request low through the reset gap
        if (req && env.cycle <= longint'(gap) + 1) begin
          early++;
          env.log.error(env.tick, $sformatf("%s %0d request high in cycle %0d of the request gap",
                                            n < NV ? "regulator" : "PLL", domain, env.cycle));
        end
        last_req[n] = req;
        last_ack[n] = held;
      end
    endfunction
  endclass

  vreg_ack_hook acks;
  code_hook codes;
  boot_hook boots;
  int gap;
  vf_entry_t low_entry;
  vf_entry_t top_entry;

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
    env.adc.enable = 0;
    gap = int'(reset_value("DVFS_REQ_GAP"));
    low_entry = env.safety.vf[0];
    top_entry = env.safety.vf[NPSTATE-1];

    // Acknowledge every request 350 cycles after it rises, with moves that settle before that
    env.vreg.slew_cycles = 1;
    env.pll.lock_cycles = ACK_AFTER;
    acks = new();
    codes = new();
    boots = new();
    boots.gap = gap;
    env.hooks.push_back(acks);
    env.hooks.push_back(codes);
    env.hooks.push_back(boots);
  endfunction

  // Write the case's settings inside the request gap after a reset
  task setup_sequencer();
    write("DVFS_VREG_TIMEOUT", 2000);
    write("DVFS_PLL_TIMEOUT", 2000);
    write("DVFS_REQ_GAP", 300);
    write("ALLOC_MANUAL", 1);
    for (int k = 0; k < NA; k++) write("ALLOC_MANUAL_TARGET", 15, k);
    write("LIM_COMMIT", 1);
    write("DVFS_CTRL", 1);
    if (env.cycle >= longint'(gap))
      error($sformatf("sequencer enabled in cycle %0d, after the request gap", env.cycle));
  endtask

  // Wait for the next rise of a request and give its tick
  task wait_rise(bit pll, int domain, int limit, output longint unsigned rise_tick);
    bit last;
    last = pll ? env.vif.pll_req[domain] === 1'b1 : env.vif.vreg_req[domain] === 1'b1;
    for (int waited = 0; waited < limit; waited++) begin
      env.wait_cycles(1);
      if (env.in_reset) last = 0;
      else if ((pll ? env.vif.pll_req[domain] === 1'b1 : env.vif.vreg_req[domain] === 1'b1) &&
               !last) begin
        rise_tick = env.tick;
        return;
      end else last = pll ? env.vif.pll_req[domain] === 1'b1 : env.vif.vreg_req[domain] === 1'b1;
    end
    error($sformatf("no %s %0d request rose within %0d cycles", pll ? "PLL" : "regulator", domain,
                    limit));
    rise_tick = env.tick;
  endtask

  // Reset in a tick for some cycles and check what the ports and the devices saw
  task reset_in(longint unsigned at_tick, int cycles, string what);
    longint unsigned samples_before[2];
    int vreg_high;
    int pll_high;
    env.wait_tick(at_tick - 1);
    note($sformatf("reset of %0d cycle(s) from tick %0d, %s, requests %0x %0x", cycles, at_tick,
                   what, env.vif.vreg_req, env.vif.pll_req));
    samples_before[0] = env.vreg.late_samples;
    samples_before[1] = env.pll.late_samples;
    env.reset_at(at_tick, cycles);
    env.wait_tick(at_tick + longint'(cycles) + 3);
    vreg_high = codes.vreg_high;
    pll_high = codes.pll_high;
    if (vreg_high + pll_high == 0) error("no request was high when the reset came");

    // Check that each device sampled the code in the two cycles it still saw its request
    if (env.vreg.late_samples - samples_before[0] < longint'(2 * vreg_high))
      error($sformatf("regulators took %0d samples after their requests fell, %0d were high",
                      env.vreg.late_samples - samples_before[0], vreg_high));
    if (env.pll.late_samples - samples_before[1] < longint'(2 * pll_high))
      error($sformatf("PLLs took %0d samples after their requests fell, %0d were high",
                      env.pll.late_samples - samples_before[1], pll_high));
    note($sformatf("%0d regulator and %0d PLL requests dropped by the reset", vreg_high, pll_high));
  endtask

  // Check the boot requests after the last reset against the device rules and the gap
  task check_boot(bit with_regulators, string when);
    longint last_lock;
    for (int f = 0; f < NF; f++) begin
      check_eq($sformatf("%s: PLL %0d boot request cycle", when, f), boots.rise[NV+f], gap + 2);
      check_eq($sformatf("%s: PLL %0d boot request code", when, f), boots.code[NV+f],
               low_entry.fcode);
    end
    if (!with_regulators) return;
    for (int d = 0; d < NV; d++) begin
      last_lock = -1;
      for (int f = d * F_PER_V; f < (d + 1) * F_PER_V; f++) begin
        check_eq($sformatf("%s: PLL %0d boot lock cycle", when, f), boots.ack[NV+f],
                 boots.rise[NV+f] + ACK_AFTER);
        if (boots.ack[NV+f] > last_lock) last_lock = boots.ack[NV+f];
      end
      check_eq($sformatf("%s: regulator %0d boot request cycle, PLLs locked in %0d", when, d,
                         last_lock), boots.rise[d], last_lock + 4);
      check_eq($sformatf("%s: regulator %0d boot request code", when, d), boots.code[d],
               low_entry.vcode);
    end
  endtask

  // Wait for the boot of regulator 0 and then its raise to P15, and give the tick of the raise
  task wait_raise(string when, output longint unsigned raise_tick);
    longint unsigned boot_tick;
    wait_rise(0, 0, 2 * 1024, boot_tick);
    check_eq($sformatf("%s: regulator 0 boot code", when), env.vif.vreg_code[0], low_entry.vcode);
    wait_rise(0, 0, 2 * 1024, raise_tick);
    check_eq($sformatf("%s: regulator 0 raise code", when), env.vif.vreg_code[0],
             top_entry.vcode);
    note($sformatf("%s: regulator 0 raised to code 0x%02x in cycle %0d", when,
                   env.vif.vreg_code[0], env.cycle));
  endtask

  virtual task run();
    longint unsigned raise_tick;
    longint unsigned pll_tick;
    logic [31:0] value;

    // Reset for one cycle 86 cycles after the raise of regulator 0
    setup_sequencer();
    wait_raise("power-up boot", raise_tick);
    reset_in(raise_tick + 86, 1, "raise to P15 in flight");

    // Reset for one cycle while the PLLs' boot requests are high
    setup_sequencer();
    wait_rise(1, 0, 2 * 1024, pll_tick);
    check_boot(0, "after the first reset");
    reset_in(pll_tick + 100, 1, "PLL boot requests in flight");

    // Reset for three cycles during the raise
    setup_sequencer();
    wait_raise("after the second reset", raise_tick);
    check_boot(1, "after the second reset");
    reset_in(raise_tick + 200, 3, "raise to P15 in flight");

    // Boot once more and finish at P15
    setup_sequencer();
    env.wait_tick(env.reset_release_tick + 3 * 1024);
    check_boot(1, "after the third reset");
    for (int d = 0; d < NV; d++) begin
      read("DVFS_VIDX", value, d);
      check_eq($sformatf("DVFS_VIDX(%0d)", d), value, NPSTATE - 1);
      check_eq($sformatf("regulator %0d voltage code", d), env.vreg.volt_low(d), top_entry.vcode);
    end
    for (int f = 0; f < NF; f++) begin
      read("DVFS_FIDX", value, f);
      check_eq($sformatf("DVFS_FIDX(%0d)", f), value, NPSTATE - 1);
      check_eq($sformatf("PLL %0d frequency code", f), env.pll.freq_code[f], top_entry.fcode);
    end
    read("DVFS_VREG_ERR_LO", value);
    check_eq("DVFS_VREG_ERR_LO", value, 0);
    read("DVFS_PLL_ERR_LO", value);
    check_eq("DVFS_PLL_ERR_LO", value, 0);
    if (NV > 32) begin
      read("DVFS_VREG_ERR_HI", value);
      check_eq("DVFS_VREG_ERR_HI", value, 0);
    end
    if (NF > 32) begin
      read("DVFS_PLL_ERR_HI", value);
      check_eq("DVFS_PLL_ERR_HI", value, 0);
    end

    note($sformatf("%0d code checks of dropped requests (%0d in reset cycles), %0d of other ports, %0d placed regulator acknowledges",
                   codes.high_checks, codes.reset_checks, codes.low_checks, acks.placed));
    note($sformatf("device samples with the synchronized request high: %0d regulator (%0d after the fall), %0d PLL (%0d after the fall)",
                   env.vreg.code_samples, env.vreg.late_samples, env.pll.code_samples,
                   env.pll.late_samples));
    if (codes.reset_checks == 0) error("no code was checked in a later reset cycle");
  endtask

endclass
