// One-cycle resets after a taken DVFS_VF write, with the sequencer enabled
class test_reset_vf_table extends test_reset_write_base;

  // Entry 15 one frequency code lower, so the table still rises and no domain holds it
  localparam logic [31:0] VF15_WRITTEN = 32'hC8F0;
  localparam int TIMEOUT = 400;

  // Long enough to place a reset inside a regulator request
  localparam int VREG_LATENCY = 40;

  virtual function void configure();
    super.configure();
    env.vreg.ack_latency = VREG_LATENCY;
  endfunction

  // The writes of the case from cycle 310, returning the tick the PLL requests rise in
  task program_case(string what, output longint unsigned pll_rise_tick);
    longint unsigned enable_tick;
    write_cycle("DVFS_VF", VF15_WRITTEN, 310, 15);
    write("DVFS_VREG_TIMEOUT", TIMEOUT);
    write("DVFS_PLL_TIMEOUT", TIMEOUT);
    write("DVFS_REQ_GAP", GAP);
    write_now("DVFS_CTRL", 1, enable_tick);
    pll_rise_tick = enable_tick + 2;
    expect_at({what, ", taken"}, env.tick + 2, '{"DVFS_VF", "DVFS_CTRL"}, '{15, 0}, '{VF15_WRITTEN, 1});
  endtask

  // Place one reset, and return the tick of cycle 0
  task place_reset(string place, output longint unsigned c0);
    longint unsigned pll_rise_tick;
    longint unsigned last;
    longint unsigned at;
    logic [31:0] status;
    bit missing;
    string what;
    what = $sformatf("segment %0d (%s)", resets + 1, place);
    note($sformatf("%s: DVFS_VF(15) and the DVFS settings written from cycle 310", what));
    program_case(what, pll_rise_tick);
    case (place)
      // Every PLL boot request high
      "pll_req": begin
        env.wait_tick(pll_rise_tick + 1);
        expect_pll_boot(what, pll_rise_tick);
        at = pll_rise_tick + 10;
        c0 = reset_in(at, "ten cycles into the PLL boot requests");
        env.wait_tick(at);
        expect_requests_in_reset(what, 0, 1);
      end

      // Every PLL locked, its P-state command to land
      "pll_lock": begin
        env.wait_tick(pll_rise_tick + 1);
        expect_pll_boot(what, pll_rise_tick);
        while (watch.pll_ack_rise[0].size() == 0 && env.tick < pll_rise_tick + 100) env.wait_cycles(1);
        if (watch.pll_ack_rise[0].size() == 0) error($sformatf("%s: PLL 0 did not lock", what));
        at = watch.pll_ack_rise[0][0] + 3;
        c0 = reset_in(at, "three cycles after PLL 0 locked at the port");
      end

      // Every regulator boot request high
      "vreg_req": begin
        do begin
          env.wait_cycles(1);
          last = 0;
          missing = 0;
          for (int d = 0; d < NV; d++)
            if (watch.vreg_rise[d].size() == 0) missing = 1;
            else if (watch.vreg_rise[d][0] > last) last = watch.vreg_rise[d][0];
        end while (missing && env.tick < pll_rise_tick + 200);
        expect_pll_boot(what, pll_rise_tick);
        expect_vreg_boot(what);
        at = last + 10;
        if (at <= env.tick) begin
          error($sformatf("%s: the regulator requests rose too early to place the reset", what));
          at = env.tick + 2;
        end
        c0 = reset_in(at, "ten cycles into the last regulator boot request");
        env.wait_tick(at);
        expect_requests_in_reset(what, 1, 0);
      end

      // The boot done and every engine idle
      "idle": begin
        expect_boot(what, pll_rise_tick);
        wait_boot_done();
        do begin
          read("DVFS_STATUS", status);
          if (status[0]) env.wait_cycles(8);
        end while (status[0] && env.cycle < EPOCH);
        if (status[0]) error($sformatf("%s: the sequencer was still busy in cycle %0d", what, env.cycle));
        c0 = reset_in(env.tick + 4, "with every engine idle and the sequencer enabled");
      end
      default: begin
        error($sformatf("unknown placement %s", place));
        c0 = reset_in(env.tick + 4, "after an unknown placement");
      end
    endcase
  endtask

  // What the reset gives at once, and the settings in the start-up gap
  task after_reset(longint unsigned c0);
    string what;
    what = $sformatf("after reset %0d", resets);
    expect_at({what, ", cycle 0"}, c0, '{"DVFS_VF", "DVFS_STATUS", "DVFS_CTRL", "DVFS_REQ_GAP"}, '{15, 0, 0, 0},
              '{VF15_RESET, 1, 0, GAP_RESET});
    if (env.reset_release_tick != c0)
      error($sformatf("reset released in tick %0d, planned for %0d", env.reset_release_tick, c0));

    // The start-up gap refuses the table again
    write_cycle("DVFS_VF", VF15_WRITTEN, 12, 15, 1);
    expect_dvfs_reset(what);
  endtask

  virtual task run();
    string list;
    string places[$];
    int start;
    longint unsigned c0;
    if (!$value$plusargs("PLACE=%s", list)) list = "pll_req,vreg_req,idle";
    start = 0;
    for (int i = 0; i <= list.len(); i++)
      if (i == list.len() || list[i] == ",") begin
        places.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    foreach (places[i]) begin
      place_reset(places[i], c0);
      after_reset(c0);
    end

    // The boot from the reset table, enabled in the start-up gap so that it starts at G + 2
    note("last segment: the sequencer enabled in the start-up gap");
    write_cycle("DVFS_CTRL", 1, GAP - 10);
    expect_boot("last segment", tick_of(GAP + 2));
    wait_boot_done();
    expect_reg("last segment", "DVFS_VF", 15, VF15_RESET);
    write("DVFS_CTRL", 0);
    env.wait_cycles(50);
    note($sformatf("%0d resets, %0d cycle 0 checks", resets, watch.cycle_zero_checks));
  endtask

endclass
