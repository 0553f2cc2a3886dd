// Reset out of a faster VF table
class test_dvfs_reset_table extends lat_test_base;

  // First two requests of every regulator and PLL after the armed reset
  // Regulator d is slot d and PLL f is slot NV + f.
  class boot_recorder extends lat_hook;
    localparam int SLOTS = NV + NF;
    bit armed;
    bit last_req[SLOTS];
    bit last_ack[SLOTS];
    int count[SLOTS];
    int code[SLOTS][2];
    longint rise[SLOTS][2];
    longint ack[SLOTS][2];

    function void arm();
      armed = 1;
      for (int n = 0; n < SLOTS; n++) begin
        count[n] = 0;
        last_req[n] = 0;
        ack[n][0] = -1;
        ack[n][1] = -1;
      end
    endfunction

    // Take a rise in this cycle, and an acknowledge that the port held in the cycle before
    virtual function void cycle(lat_env env);
      bit req;
      bit held;
      int domain;
      int index;
      for (int n = 0; n < SLOTS; n++) begin
        domain = n < NV ? n : n - NV;
        held = n < NV ? env.vreg.ack[domain] : env.pll.ack[domain];
        req = n < NV ? env.vif.vreg_req[domain] === 1'b1 : env.vif.pll_req[domain] === 1'b1;
        index = count[n] - 1;
        if (armed && !env.in_reset) begin
          if (held && !last_ack[n] && last_req[n] && index >= 0 && index < 2 && ack[n][index] < 0)
            ack[n][index] = longint'(env.cycle) - 1;
          if (req && !last_req[n]) begin
            if (count[n] < 2) begin
              code[n][count[n]] = n < NV ? int'(env.vif.vreg_code[domain]) :
                                           int'(env.vif.pll_code[domain]);
              rise[n][count[n]] = longint'(env.cycle);
            end
            count[n]++;
          end
          last_req[n] = req;
        end
        last_ack[n] = held;
      end
    endfunction
  endclass

  int boot = 8;
  boot_recorder recorder;
  lat_dvfs_monitor reset_limits;
  lat_dvfs_monitor fast_limits;
  vf_entry_t reset_table[NPSTATE];
  vf_entry_t fast_table[NPSTATE];

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
    void'($value$plusargs("BOOT=%d", boot));
    recorder = new();
    env.hooks.push_back(recorder);
  endfunction

  task wait_idle();
    logic [31:0] value;
    do begin
      env.wait_cycles(16);
      read("DVFS_STATUS", value);
    end while (value[0] && env.cycle < 2000);
    if (value[0]) error("DVFS_STATUS still busy 2000 cycles after reset");
  endtask

  task check_indices(int want_v, int want_f, string when);
    logic [31:0] value;
    for (int f = 0; f < NF; f++) begin
      read("DVFS_FIDX", value, f);
      check_eq($sformatf("%s DVFS_FIDX(%0d)", when, f), value, want_f);
    end
    for (int d = 0; d < NV; d++) begin
      read("DVFS_VIDX", value, d);
      check_eq($sformatf("%s DVFS_VIDX(%0d)", when, d), value, want_v);
    end
  endtask

  virtual task run();
    int fit;
    int above;
    int first_rise;
    int pll;
    int last_lock;
    longint unsigned violations_before;

    // Build a table with the reset voltages and every frequency one P-state up
    reset_table = env.safety.vf;
    for (int q = 0; q < NPSTATE; q++) begin
      fast_table[q].vcode = reset_table[q].vcode;
      fast_table[q].fcode = q < NPSTATE - 1 ? reset_table[q+1].fcode : 8'hFF;
    end
    reset_limits = new();
    fast_limits = new();
    reset_limits.vf = reset_table;
    fast_limits.vf = fast_table;
    if (fast_limits.fmax_at(int'(reset_table[NPSTATE-1].vcode)) <=
        reset_limits.fmax_at(int'(reset_table[NPSTATE-1].vcode)))
      error("the written table allows no higher frequency at the top voltage");

    // Write it once the start-up gap is over, then run every domain at P15
    wait_idle();
    for (int q = 0; q < NPSTATE; q++)
      write("DVFS_VF", {16'h0, fast_table[q].vcode, fast_table[q].fcode}, q);
    write("ALLOC_MANUAL", 1);
    for (int k = 0; k < NA; k++) write("ALLOC_MANUAL_TARGET", 15, k);
    write("LIM_COMMIT", 1);
    write("DVFS_CTRL", 1);
    env.wait_tick(env.reset_release_tick + 3 * 1024);
    for (int f = 0; f < NF; f++)
      check_eq($sformatf("PLL %0d frequency code at P15 of the written table", f),
               env.pll.freq_code[f], fast_table[NPSTATE-1].fcode);
    for (int d = 0; d < NV; d++)
      check_eq($sformatf("regulator %0d voltage code at P15", d), env.vreg.volt_low(d),
               fast_table[NPSTATE-1].vcode);
    check_indices(NPSTATE - 1, NPSTATE - 1, "before the reset:");
    note($sformatf("every domain at P15, frequency code %0d at voltage code %0d, where the reset table allows %0d",
                   fast_table[NPSTATE-1].fcode, fast_table[NPSTATE-1].vcode,
                   reset_limits.fmax_at(int'(fast_table[NPSTATE-1].vcode))));

    // Reset with every PLL above what the reset table allows at its voltage
    note($sformatf("reset with every domain at P15 of the written table, boot P-state %0d", boot));
    violations_before = env.safety.violations;
    recorder.arm();
    env.reset(4);
    above = 0;
    for (int f = 0; f < NF; f++) begin
      check_eq($sformatf("PLL %0d frequency code kept through reset", f), env.pll.freq_code[f],
               fast_table[NPSTATE-1].fcode);
      if (env.pll.freq_high(f) > reset_limits.fmax_at(env.vreg.volt_low(f / F_PER_V))) above++;
    end
    if (above != NF)
      error($sformatf("%0d of %0d PLLs left reset above the reset table, the case needs all",
                      above, NF));

    // Set the boot P-state and enable the sequencer inside the request gap
    write("DVFS_BOOT_PSTATE", boot);
    write("DVFS_CTRL", 1);
    env.wait_tick(env.reset_release_tick + 1100);

    // Check that the PLLs ask for the boot P-state where it fits the P0 ceiling, else for P0
    // A request rises in the second cycle after the gap, Low and Idle taking one cycle each.
    fit = reset_table[boot].fcode <= reset_table[0].fcode ? boot : 0;
    first_rise = int'(reset_value("DVFS_REQ_GAP")) + 2;
    for (int f = 0; f < NF; f++) begin
      pll = NV + f;
      check_eq($sformatf("PLL %0d requests after reset", f), recorder.count[pll],
               fit == boot ? 1 : 2);
      check_eq($sformatf("PLL %0d boot request code", f), recorder.code[pll][0],
               reset_table[fit].fcode);
      check_eq($sformatf("PLL %0d boot request cycle", f), recorder.rise[pll][0], first_rise);
      if (fit != boot && recorder.count[pll] > 1)
        check_eq($sformatf("PLL %0d raise request code", f), recorder.code[pll][1],
                 reset_table[boot].fcode);
    end

    // Check that each regulator asks for the boot voltage once its PLLs have locked
    for (int d = 0; d < NV; d++) begin
      last_lock = -1;
      for (int f = d * F_PER_V; f < (d + 1) * F_PER_V; f++)
      if (recorder.ack[NV+f][0] > last_lock) last_lock = int'(recorder.ack[NV+f][0]);
      check_eq($sformatf("regulator %0d requests after reset", d), recorder.count[d], 1);
      check_eq($sformatf("regulator %0d boot request code", d), recorder.code[d][0],
               reset_table[boot].vcode);
      if (last_lock < 0) error($sformatf("a PLL of regulator %0d never locked", d));
      else
        check_eq($sformatf("regulator %0d boot request cycle, PLLs locked at %0d", d, last_lock),
                 recorder.rise[d][0], last_lock + 4);

      // Check that a PLL that booted at P0 rises once the boot voltage is acknowledged
      if (fit == boot) continue;
      if (recorder.ack[d][0] < 0) begin
        error($sformatf("regulator %0d did not acknowledge the boot voltage", d));
        continue;
      end
      for (int f = d * F_PER_V; f < (d + 1) * F_PER_V; f++)
        check_eq($sformatf("PLL %0d raise cycle, regulator acknowledged at %0d", f,
                           recorder.ack[d][0]), recorder.rise[NV+f][1], recorder.ack[d][0] + 4);
    end
    note($sformatf("boot requests checked on %0d PLLs and %0d regulators", NF, NV));

    // Check every domain at the boot P-state of the reset table before the first targets
    for (int f = 0; f < NF; f++)
      check_eq($sformatf("PLL %0d frequency code", f), env.pll.freq_code[f],
               reset_table[boot].fcode);
    for (int d = 0; d < NV; d++)
      check_eq($sformatf("regulator %0d voltage code", d), env.vreg.volt_low(d),
               reset_table[boot].vcode);
    for (int c = 0; c < NCORE; c++)
      check_eq($sformatf("core %0d P-state", c), env.vif.core_pstate[c], boot);
    check_indices(boot, boot, "after the boot:");
    if (env.cycle >= 1024 + 640)
      error("the boot state was read after the first targets could arrive");
    check_eq("safety monitor violations after the reset", env.safety.violations,
             violations_before);
    note($sformatf("%0d PLL cycles between reset and a first lock, %0d safety checks",
                   env.safety.unlocked_cycles, env.safety.checks));
  endtask

endclass
