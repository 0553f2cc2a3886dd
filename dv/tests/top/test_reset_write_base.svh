// One-cycle reset test helpers

// Request rises, acknowledge rises and the outputs of every cycle 0
class lat_reset_port_watch extends lat_hook;
  longint unsigned pll_rise[NF][$];
  int pll_rise_code[NF][$];
  longint unsigned vreg_rise[NV][$];
  int vreg_rise_code[NV][$];
  longint unsigned pll_ack_rise[NF][$];
  longint unsigned vreg_ack_rise[NV][$];
  logic [NF-1:0] last_pll_req;
  logic [NV-1:0] last_vreg_req;
  bit last_pll_ack[NF];
  bit last_vreg_ack[NV];
  int cycle_zero_checks;

  // Forget everything seen before a reset
  function void clear();
    for (int f = 0; f < NF; f++) begin
      pll_rise[f] = {};
      pll_rise_code[f] = {};
      pll_ack_rise[f] = {};
    end
    for (int d = 0; d < NV; d++) begin
      vreg_rise[d] = {};
      vreg_rise_code[d] = {};
      vreg_ack_rise[d] = {};
    end
  endfunction

  // Outputs that reset to 0, in cycle 0
  function void check_cycle_zero(lat_env env);
    string bad;
    bad = "";
    if (env.vif.vreg_req !== '0) bad = {bad, " o_vreg_req"};
    if (env.vif.pll_req !== '0) bad = {bad, " o_pll_req"};
    if (env.vif.core_thr_level !== '0) bad = {bad, " o_core_thr_level"};
    if (env.vif.core_thr_update !== '0) bad = {bad, " o_core_thr_update"};
    if (env.vif.core_pstate !== '0) bad = {bad, " o_core_pstate"};
    if (env.vif.core_pstate_update !== '0) bad = {bad, " o_core_pstate_update"};
    if (env.vif.core_epoch !== '0) bad = {bad, " o_core_epoch"};
    if (env.vif.irq !== 1'b0) bad = {bad, " o_irq"};
    if (bad != "") env.log.error(env.tick, $sformatf("cycle 0 after reset: not at the reset value:%s", bad));
    cycle_zero_checks++;
  endfunction

  // The hooks run before the plant drives this tick, so a model acknowledge is the one of the tick before
  virtual function void cycle(lat_env env);
    if (env.in_reset) begin
      last_pll_req = '0;
      last_vreg_req = '0;
      for (int f = 0; f < NF; f++) last_pll_ack[f] = env.pll.ack[f];
      for (int d = 0; d < NV; d++) last_vreg_ack[d] = env.vreg.ack[d];
      return;
    end
    if (env.first_cycle) begin
      clear();
      check_cycle_zero(env);
    end
    for (int f = 0; f < NF; f++) begin
      if (env.vif.pll_req[f] === 1'b1 && !last_pll_req[f]) begin
        pll_rise[f].push_back(env.tick);
        pll_rise_code[f].push_back(int'(env.vif.pll_code[f]));
      end
      if (env.pll.ack[f] && !last_pll_ack[f]) pll_ack_rise[f].push_back(env.tick - 1);
      last_pll_ack[f] = env.pll.ack[f];
    end
    for (int d = 0; d < NV; d++) begin
      if (env.vif.vreg_req[d] === 1'b1 && !last_vreg_req[d]) begin
        vreg_rise[d].push_back(env.tick);
        vreg_rise_code[d].push_back(int'(env.vif.vreg_code[d]));
      end
      if (env.vreg.ack[d] && !last_vreg_ack[d]) vreg_ack_rise[d].push_back(env.tick - 1);
      last_vreg_ack[d] = env.vreg.ack[d];
    end
    last_pll_req = env.vif.pll_req;
    last_vreg_req = env.vif.vreg_req;
  endfunction
endclass

virtual class test_reset_write_base extends test_gb_base;

  // Reset values of the written settings, from the register map
  localparam logic [31:0] VF15_RESET = 32'hC8F4;
  localparam logic [31:0] TIMEOUT_RESET = 2000;
  localparam logic [31:0] GAP_RESET = 300;

  // DVFS_STATUS reads busy up to cycle G after reset
  localparam int GAP = 300;

  // VF entry 0 of the reset table
  localparam int VCODE0 = 'h50;
  localparam int FCODE0 = 'h40;

  // Regulator boot request, four cycles after the last lock of its PLLs at the port
  localparam int VREG_AFTER_LOCK = 4;

  lat_reset_port_watch watch;
  int resets;

  virtual function void configure();
    super.configure();
    watch = new();
    env.hooks.push_back(watch);

    // Start every regulator at the P0 voltage so that a boot move takes only its latency
    for (int d = 0; d < NV; d++) begin
      env.vreg.volt_code[d] = real'(env.vreg.boot_vcode);
      env.vreg.target[d] = env.vreg.boot_vcode;
    end
  endfunction

  // Write with the access phase in a cycle after the last reset
  task write_cycle(string reg_name, logic [31:0] value, longint unsigned access_cycle, int element = 0,
                   bit expect_error = 0);
    write_in(reg_name, int'(value), tick_of(access_cycle), element, expect_error);
  endtask

  // Write right after the transfer before, and return its access-phase tick
  task write_now(string reg_name, logic [31:0] value, output longint unsigned access_tick, input int element = 0,
                 input bit expect_error = 0);
    write(reg_name, value, element, expect_error);
    access_tick = env.apb.last_tick;
  endtask

  // One reset cycle in a tick, returning the tick of cycle 0
  function longint unsigned reset_in(longint unsigned at_tick, string why);
    resets++;
    note($sformatf("reset %0d: one cycle in tick %0d, %s", resets, at_tick, why));
    env.reset_at(at_tick, 1);
    return at_tick + 1;
  endfunction

  // Wait for cycle 0 of a reset placed in a tick
  task wait_cycle_zero(longint unsigned c0);
    env.wait_tick(c0);
    if (env.reset_release_tick != c0)
      error($sformatf("reset released in tick %0d, planned for %0d", env.reset_release_tick, c0));
  endtask

  // Every request high in the first reset cycle, as normal operation loaded it
  function void expect_requests_in_reset(string what, bit vreg, bit pll);
    if (!env.in_reset) error($sformatf("%s: tick %0d is not a reset cycle", what, env.tick));
    if (vreg && env.vif.vreg_req !== '1)
      error($sformatf("%s: o_vreg_req 0x%0x in the first reset cycle, expected every request high", what,
                      env.vif.vreg_req));
    if (pll && env.vif.pll_req !== '1)
      error($sformatf("%s: o_pll_req 0x%0x in the first reset cycle, expected every request high", what,
                      env.vif.pll_req));
  endfunction

  // DVFS settings, tables, indices and errors against their reset values
  task expect_dvfs_reset(string what);
    string names[$];
    int elements[$];
    logic [31:0] expected[$];
    int picks[$];
    names = '{"DVFS_CTRL", "DVFS_BOOT_PSTATE", "DVFS_VREG_TIMEOUT", "DVFS_PLL_TIMEOUT", "DVFS_REQ_GAP",
              "DVFS_VREG_ERR_LO", "DVFS_VREG_ERR_HI", "DVFS_PLL_ERR_LO", "DVFS_PLL_ERR_HI", "GB_STEP",
              "GB_CTRL", "GB_MAX", "GB_LEVELS", "GB_VLEVELS", "LOCK", "LIM_PENDING"};
    elements = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    expected = '{0, 0, TIMEOUT_RESET, TIMEOUT_RESET, GAP_RESET, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    for (int q = 0; q < NPSTATE; q++) begin
      names.push_back("DVFS_VF");
      elements.push_back(q);
      expected.push_back(q == 15 ? VF15_RESET : reset_value("DVFS_VF", q));
    end
    picks = '{0, NV / 2, NV - 1};
    foreach (picks[i]) begin
      names.push_back("DVFS_VIDX");
      elements.push_back(picks[i]);
      expected.push_back(0);
    end
    picks = '{0, NF / 2, NF - 1};
    foreach (picks[i]) begin
      names.push_back("DVFS_FIDX");
      elements.push_back(picks[i]);
      expected.push_back(0);
    end
    expect_at(what, env.tick + 2, names, elements, expected);
  endtask

  // PLL boot requests, all at vf[0].fcode in one cycle
  function void expect_pll_boot(string what, longint unsigned pll_rise_tick);
    for (int f = 0; f < NF; f++) begin
      if (watch.pll_rise[f].size() == 0) begin
        error($sformatf("%s: PLL %0d raised no request after the reset", what, f));
        continue;
      end
      if (watch.pll_rise[f][0] != pll_rise_tick || watch.pll_rise_code[f][0] != FCODE0)
        error($sformatf("%s: PLL %0d first request in cycle %0d with code 0x%02x, expected cycle %0d and 0x%02x",
                        what, f, watch.pll_rise[f][0] - env.reset_release_tick, watch.pll_rise_code[f][0],
                        pll_rise_tick - env.reset_release_tick, FCODE0));
    end
  endfunction

  // Regulator boot requests at vf[0].vcode, each four cycles after the last lock of its PLLs
  function void expect_vreg_boot(string what);
    longint unsigned last_lock;
    for (int d = 0; d < NV; d++) begin
      last_lock = 0;
      for (int f = d * F_PER_V; f < (d + 1) * F_PER_V; f++) begin
        if (watch.pll_ack_rise[f].size() == 0) error($sformatf("%s: PLL %0d did not lock", what, f));
        else if (watch.pll_ack_rise[f][0] > last_lock) last_lock = watch.pll_ack_rise[f][0];
      end
      if (last_lock == 0) continue;
      if (watch.vreg_rise[d].size() == 0) begin
        error($sformatf("%s: regulator %0d raised no boot request", what, d));
        continue;
      end
      if (watch.vreg_rise[d][0] != last_lock + VREG_AFTER_LOCK || watch.vreg_rise_code[d][0] != VCODE0)
        error($sformatf("%s: regulator %0d first request in cycle %0d with code 0x%02x, expected cycle %0d and 0x%02x",
                        what, d, watch.vreg_rise[d][0] - env.reset_release_tick, watch.vreg_rise_code[d][0],
                        last_lock + VREG_AFTER_LOCK - env.reset_release_tick, VCODE0));
    end
  endfunction

  // Boot after an enable: the PLLs first, then each regulator
  task expect_boot(string what, longint unsigned pll_rise_tick);
    env.wait_tick(pll_rise_tick + 200);
    expect_pll_boot(what, pll_rise_tick);
    expect_vreg_boot(what);
    note($sformatf("%s: boot checked, PLL requests rose in cycle %0d", what, pll_rise_tick - env.reset_release_tick));
  endtask

  // Wait until every regulator has acknowledged its boot request
  task wait_boot_done(int limit = 2000);
    int waited;
    bit done;
    do begin
      done = 1;
      for (int d = 0; d < NV; d++) if (watch.vreg_ack_rise[d].size() == 0) done = 0;
      if (!done) env.wait_cycles(1);
      waited++;
    end while (!done && waited < limit);
    if (!done) error("a regulator did not acknowledge its boot request");
  endtask

  virtual task run();
    error("test_reset_write_base is a helper class and has no test of its own");
  endtask

endclass
