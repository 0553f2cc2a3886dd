// Early droop warning unit testbench
`include "lat_unit_tb.svh"

module tb_droop_warn;
  import lat_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int CLUSTER_CORES = NCORE / NCLUSTER;
  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;
  localparam int AVG_MAX = 256 * 60;

  // Clock, reset and stimulus
  logic                       clk;
  logic                       rst_n;
  warn_cfg_t                  cfg;
  issue_rate_t [   NCORE-1:0] issue_rate;
  logic        [   NCORE-1:0] core_pg;
  logic        [NCLUSTER-1:0] drp_cross;
  thr_lane_t                  grp_level;

  // Design outputs
  logic        [NCLUSTER-1:0] warn;
  warn_avg_t   [NCLUSTER-1:0] fast;
  warn_avg_t   [NCLUSTER-1:0] slow;
  logic        [NCLUSTER-1:0] trip_evt;
  logic        [NCLUSTER-1:0] hit_evt;
  logic        [NCLUSTER-1:0] unwarned_evt;

  // Reference state, as visible in the current cycle
  bit                         m_live;
  int                         m_rate           [NCLUSTER];
  bit                         m_rate_valid;
  bit                         m_loaded;
  int                         m_fast           [NCLUSTER];
  int                         m_slow           [NCLUSTER];
  bit                         m_warn           [NCLUSTER];
  int                         m_hold           [NCLUSTER];
  int                         m_blank          [  NGROUP];
  int                         m_level_prev     [  NGROUP];
  bit                         m_trip           [NCLUSTER];
  bit                         m_cross          [NCLUSTER];
  int                         m_window         [NCLUSTER];
  bit                         m_credit         [NCLUSTER];
  bit                         m_trip_evt       [NCLUSTER];
  bit                         m_hit_evt        [NCLUSTER];
  bit                         m_unwarned_evt   [NCLUSTER];

  // Bookkeeping
  longint                     cycle;
  int                         errors;
  int                         checks;
  string                      test_name;
  int unsigned                seed;
  int                         seen_trip        [NCLUSTER];
  int                         seen_hit         [NCLUSTER];
  int                         seen_unwarned    [NCLUSTER];

  // Cases the model met, for the progress lines and the goal of the random test
  int                         trips_seen;
  int                         hits_seen;
  int                         unwarned_seen;
  int                         rearms_seen;
  int                         blanked_seen;
  int                         rise_releases_seen;
  int                         enable_releases_seen;
  int                         same_sample_seen;
  int                         credit_taken_seen;
  int                         full_seen;
  int                         shift_changes_seen;
  int                         resets_seen;
  logic        [         1:0] fast_shift_prev;
  logic        [         2:0] slow_shift_prev;

  lat_unit_pkg::keyed_stream  stimulus = new();

  lat_droop_warn u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_issue_rate  (issue_rate),
      .i_core_pg     (core_pg),
      .i_cross       (drp_cross),
      .i_grp_level   (grp_level),
      .o_warn        (warn),
      .o_fast        (fast),
      .o_slow        (slow),
      .o_trip_evt    (trip_evt),
      .o_hit_evt     (hit_evt),
      .o_unwarned_evt(unwarned_evt)
  );

  lat_unit_clock #(.HALF_PERIOD_PS(HALF_PERIOD)) u_clock (.o_clk(clk));

  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(WATCHDOG_CYCLES),
      .o_cycle()
  );

  // Count cycles from reset, cycle 0 is the first with reset high
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Reference model

  function automatic int at_least(int value, int low);
    return (value < low) ? low : value;
  endfunction

  function automatic int rearm_code(int rise, int rearm);
    return at_least((rearm < rise) ? rearm : rise, 1);
  endfunction

  function automatic int slow_shift_in_force();
    return at_least(int'(cfg.slow_shift), int'(cfg.fast_shift) + 1);
  endfunction

  function automatic int cluster_rate(int k);
    int sum;
    sum = 0;
    for (int c = CLUSTER_CORES * k; c < CLUSTER_CORES * (k + 1); c++) begin
      if (!core_pg[c]) sum += int'(issue_rate[c]);
    end
    return sum;
  endfunction

  function automatic int average_step(int average, int rate, int shift);
    return average - (average >> shift) + (rate << (8 - shift));
  endfunction

  task automatic model_reset();
    m_live = 1'b1;
    m_rate_valid = 1'b0;
    m_loaded = 1'b0;
    for (int k = 0; k < NCLUSTER; k++) begin
      m_rate[k] = 0;
      m_fast[k] = 0;
      m_slow[k] = 0;
      m_warn[k] = 1'b0;
      m_hold[k] = 0;
      m_trip[k] = 1'b0;
      m_cross[k] = 1'b0;
      m_window[k] = 0;
      m_credit[k] = 1'b0;
      m_trip_evt[k] = 1'b0;
      m_hit_evt[k] = 1'b0;
      m_unwarned_evt[k] = 1'b0;
    end
    for (int g = 0; g < NGROUP; g++) begin
      m_blank[g] = 0;
      m_level_prev[g] = 0;
    end
  endtask

  // Advance the model over one clock edge with the inputs of the ending cycle
  task automatic model_step();
    bit warned;
    bit hit;
    int rise;
    int diff;
    int group;

    // Statistics of the sample whose trip and crossing are in the stage now
    for (int k = 0; k < NCLUSTER; k++) begin
      warned = m_window[k] != 0;
      hit = m_cross[k] && warned && m_credit[k];
      m_trip_evt[k] = m_trip[k];
      m_hit_evt[k] = hit;
      m_unwarned_evt[k] = m_cross[k] && !warned;
      if (m_trip[k] && m_credit[k] && !hit) credit_taken_seen++;
      if (m_trip[k] && m_cross[k]) same_sample_seen++;
      if (m_trip[k]) m_window[k] = int'(cfg.window);
      else if (warned) m_window[k]--;
      if (m_trip[k]) m_credit[k] = 1'b1;
      else if (hit) m_credit[k] = 1'b0;
      m_cross[k] = drp_cross[k];
    end

    // Flag decisions on the averages in W2
    for (int k = 0; k < NCLUSTER; k++) begin
      diff = m_fast[k] - m_slow[k];
      rise = int'(cfg.rise[k]);
      group = k / CLUSTERS_PER_GROUP;
      m_trip[k] = 1'b0;
      if (!cfg.enable || rise == 0) begin
        if (m_warn[k] && !cfg.enable) enable_releases_seen++;
        else if (m_warn[k]) rise_releases_seen++;
        m_warn[k] = 1'b0;
        m_hold[k] = 0;
      end else if (!m_warn[k] && m_blank[group] == 0 && diff >= 256 * rise) begin
        m_trip[k] = 1'b1;
        m_warn[k] = 1'b1;
        m_hold[k] = int'(cfg.hold);
      end else if (!m_warn[k]) begin
        if (diff >= 256 * rise) blanked_seen++;
        m_hold[k] = 0;
      end else if (m_hold[k] == 0 && diff < 256 * rearm_code(rise, int'(cfg.rearm[k]))) begin
        rearms_seen++;
        m_warn[k] = 1'b0;
      end else if (m_hold[k] != 0) begin
        m_hold[k]--;
      end
    end

    // Blanking after a level decrease
    for (int g = 0; g < NGROUP; g++) begin
      if (int'(grp_level[g]) < m_level_prev[g]) m_blank[g] = int'(cfg.blank);
      else if (m_blank[g] != 0) m_blank[g]--;
      m_level_prev[g] = int'(grp_level[g]);
    end

    // Averages on the W1 rate
    if (m_rate_valid) begin
      if (m_loaded && (cfg.fast_shift != fast_shift_prev || cfg.slow_shift != slow_shift_prev)) begin
        shift_changes_seen++;
      end
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!m_loaded) begin
          m_fast[k] = 256 * m_rate[k];
          m_slow[k] = 256 * m_rate[k];
        end else begin
          m_fast[k] = average_step(m_fast[k], m_rate[k], int'(cfg.fast_shift));
          m_slow[k] = average_step(m_slow[k], m_rate[k], slow_shift_in_force());
        end
        if (m_fast[k] == AVG_MAX || m_slow[k] == AVG_MAX) full_seen++;
      end
      m_loaded = 1'b1;
    end
    fast_shift_prev = cfg.fast_shift;
    slow_shift_prev = cfg.slow_shift;

    // W1
    for (int k = 0; k < NCLUSTER; k++) m_rate[k] = cluster_rate(k);
    m_rate_valid = 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else if (m_live) model_step();
  end

  // Compare every register stage with the model in the middle of every cycle

  task automatic expect_equal(string what, int index, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      if (errors <= 20) begin
        $display("TEST FAILED: cycle %0d %s[%0d] expected %0d seen %0d", cycle, what, index,
                 expected, seen);
      end
    end
  endtask

  always @(negedge clk) begin
    if (m_live) begin
      expect_equal("rate_valid_r", 0, u_dut.rate_valid_r, m_rate_valid);
      for (int k = 0; k < NCLUSTER; k++) begin
        expect_equal("rate_r", k, u_dut.rate_r[k], m_rate[k]);
        expect_equal("o_fast", k, fast[k], m_fast[k]);
        expect_equal("o_slow", k, slow[k], m_slow[k]);
        expect_equal("o_warn", k, warn[k], m_warn[k]);
        expect_equal("hold_r", k, u_dut.hold_r[k], m_hold[k]);
        expect_equal("trip_r", k, u_dut.trip_r[k], m_trip[k]);
        expect_equal("cross_r", k, u_dut.cross_r[k], m_cross[k]);
        expect_equal("window_r", k, u_dut.window_r[k], m_window[k]);
        expect_equal("credit_r", k, u_dut.credit_r[k], m_credit[k]);
        expect_equal("o_trip_evt", k, trip_evt[k], m_trip_evt[k]);
        expect_equal("o_hit_evt", k, hit_evt[k], m_hit_evt[k]);
        expect_equal("o_unwarned_evt", k, unwarned_evt[k], m_unwarned_evt[k]);
      end
      for (int g = 0; g < NGROUP; g++) begin
        expect_equal("blank_r", g, u_dut.blank_r[g], m_blank[g]);
        expect_equal("level_prev_r", g, u_dut.level_prev_r[g], m_level_prev[g]);
      end
    end
    if (rst_n) begin
      for (int k = 0; k < NCLUSTER; k++) begin
        seen_trip[k] += int'(trip_evt[k]);
        seen_hit[k] += int'(hit_evt[k]);
        seen_unwarned[k] += int'(unwarned_evt[k]);
      end
    end
  end

  // Stimulus helpers

  task automatic next_cycle(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic require(logic condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("TEST FAILED: cycle %0d %s", cycle, what);
    end
  endtask

  task automatic until_cycle(longint target);
    while (cycle < target) next_cycle();
  endtask

  // Reset values of the warning registers, with warnings on
  task automatic set_defaults();
    cfg.enable = 1'b1;
    cfg.scope_group = 1'b0;
    cfg.level = 3'd2;
    cfg.fast_shift = 2'd2;
    cfg.slow_shift = 3'd5;
    cfg.hold = 12'd64;
    cfg.blank = 12'd256;
    cfg.window = 12'd128;
    for (int k = 0; k < NCLUSTER; k++) begin
      cfg.rise[k]  = 6'd8;
      cfg.rearm[k] = 6'd4;
    end
  endtask

  // Settings that make a one-sample full-rate burst trip in its own sample
  task automatic set_sharp(int hold, int blank, int window);
    set_defaults();
    cfg.fast_shift = 2'd0;
    cfg.slow_shift = 3'd7;
    cfg.hold = warn_count_t'(hold);
    cfg.blank = warn_count_t'(blank);
    cfg.window = warn_count_t'(window);
    for (int k = 0; k < NCLUSTER; k++) cfg.rise[k] = 6'd20;
  endtask

  task automatic quiet_inputs();
    issue_rate = '0;
    core_pg = '0;
    drp_cross = '0;
    grp_level = '0;
  endtask

  task automatic set_cluster_rate(int k, int rate);
    for (int c = CLUSTER_CORES * k; c < CLUSTER_CORES * (k + 1); c++) begin
      issue_rate[c] = issue_rate_t'(rate);
    end
  endtask

  task automatic clear_counts();
    for (int k = 0; k < NCLUSTER; k++) begin
      seen_trip[k] = 0;
      seen_hit[k] = 0;
      seen_unwarned[k] = 0;
    end
  endtask

  // Hold reset for a few cycles, then start at cycle 0
  task automatic apply_reset(int cycles = 3);
    rst_n = 1'b0;
    next_cycle(cycles);
    rst_n = 1'b1;
    resets_seen++;
  endtask

  // Run from cycle t0 with full-rate bursts of cluster k at the given samples and its crossings at
  // the given samples, until cycle t0 + length
  task automatic run_plan(int k, longint t0, int length, int bursts[$], int crossings[$]);
    for (int n = 0; n < length; n++) begin
      until_cycle(t0 + n);
      set_cluster_rate(k, 0);
      drp_cross[k] = 1'b0;
      foreach (bursts[i]) if (bursts[i] == n) set_cluster_rate(k, 15);
      foreach (crossings[i]) if (crossings[i] + 2 == n) drp_cross[k] = 1'b1;
    end
    until_cycle(t0 + length);
    set_cluster_rate(k, 0);
    drp_cross[k] = 1'b0;
  endtask

  task automatic expect_counts(int k, int trips, int hits, int unwarned, string what);
    require(seen_trip[k] == trips && seen_hit[k] == hits && seen_unwarned[k] == unwarned,
            $sformatf("%s: cluster %0d counted %0d trips, %0d hits, %0d unwarned, expected %0d, %0d, %0d",
                      what, k, seen_trip[k], seen_hit[k], seen_unwarned[k], trips, hits, unwarned));
  endtask

  // Directed tests

  // Trips at samples 0 and 40, a crossing at sample 60 and a window of 100
  task automatic test_example();
    longint t0;
    $display("example: trips at samples 0 and 40, crossing at 60, window 100");
    set_sharp(0, 0, 100);
    next_cycle(300);
    clear_counts();
    t0 = cycle;
    fork
      run_plan(3, t0, 200, '{0, 40}, '{60});
      begin
        until_cycle(t0 + 2);
        require(!warn[3], "example: no flag before its decision");
        until_cycle(t0 + 3);
        require(warn[3], "example: flag of sample 0 in cycle t0+3");
        until_cycle(t0 + 4);
        require(trip_evt[3] && !warn[3], "example: trip pulse at t0+4, re-armed with hold 0");
        until_cycle(t0 + 44);
        require(trip_evt[3], "example: trip pulse of sample 40 at t0+44");
        until_cycle(t0 + 64);
        require(hit_evt[3] && !unwarned_evt[3], "example: hit pulse of sample 60 at t0+64");
      end
    join
    next_cycle(10);
    expect_counts(3, 2, 1, 0, "example");
  endtask

  // A trip and a crossing of one cluster in one sample
  task automatic test_same_sample();
    longint t0;
    $display("same_sample: trip and crossing of one sample, alone and after an earlier trip");
    set_sharp(0, 0, 100);
    next_cycle(300);
    clear_counts();
    t0 = cycle;
    fork
      run_plan(5, t0, 100, '{0}, '{0, 10, 12});
      begin
        until_cycle(t0 + 4);
        require(trip_evt[5] && unwarned_evt[5] && !hit_evt[5],
                "same_sample: the crossing is unwarned by the trip of its own sample");
        until_cycle(t0 + 14);
        require(hit_evt[5], "same_sample: the new trip keeps its credit for a later crossing");
        until_cycle(t0 + 16);
        require(!hit_evt[5] && !unwarned_evt[5], "same_sample: a second warned crossing has no credit");
      end
    join
    expect_counts(5, 1, 1, 1, "same_sample alone");

    next_cycle(300);
    clear_counts();
    t0 = cycle;
    fork
      run_plan(6, t0, 100, '{0, 20}, '{20, 30, 31});
      begin
        until_cycle(t0 + 24);
        require(trip_evt[6] && hit_evt[6] && !unwarned_evt[6],
                "same_sample: the earlier trip warns the crossing and earns the hit");
        until_cycle(t0 + 34);
        require(hit_evt[6], "same_sample: the new trip earns the next hit");
      end
    join
    expect_counts(6, 2, 2, 0, "same_sample after a trip");
  endtask

  // Blanking start and end edges, and a decrease while the count runs
  task automatic test_blanking();
    longint t0;
    $display("blanking: decrease in the decision cycle, end of the count, reload");
    set_sharp(0, 5, 100);
    cfg.rise[7] = 6'd0;
    grp_level[1] = 3'd3;
    next_cycle(300);
    t0 = cycle;

    // Step clusters 6 and 7 to full rate in sample t0, lower group 1 in cycle t0+2
    set_cluster_rate(6, 15);
    set_cluster_rate(7, 15);
    until_cycle(t0 + 2);
    grp_level[1] = 3'd2;
    until_cycle(t0 + 3);
    require(warn[6], "blanking: the decision in the decrease cycle is not blanked");
    require(u_dut.blank_r[1] == 12'd5, "blanking: count loaded for the cycle after the decrease");
    cfg.rise[7] = 6'd20;
    until_cycle(t0 + 7);
    require(u_dut.blank_r[1] == 12'd1, "blanking: count at 1 in its last blanked cycle");
    until_cycle(t0 + 8);
    require(!warn[7], "blanking: cycles t0+3 to t0+7 are blanked");
    until_cycle(t0 + 9);
    require(warn[7], "blanking: the first cycle after the count trips");

    // A second decrease while the count runs loads it again
    set_cluster_rate(6, 0);
    set_cluster_rate(7, 0);
    cfg.rise[7] = 6'd0;
    next_cycle(300);
    t0 = cycle;
    set_cluster_rate(7, 15);
    until_cycle(t0 + 2);
    grp_level[1] = 3'd1;
    until_cycle(t0 + 3);
    grp_level[1] = 3'd3;
    cfg.rise[7] = 6'd20;
    until_cycle(t0 + 5);
    grp_level[1] = 3'd2;
    until_cycle(t0 + 6);
    require(u_dut.blank_r[1] == 12'd5, "blanking: a decrease while counting reloads the count");
    until_cycle(t0 + 11);
    require(!warn[7], "blanking: still blanked until the reloaded count ends");
    until_cycle(t0 + 12);
    require(warn[7], "blanking: trip one cycle after the reloaded count ends");

    // Blank 0 turns blanking off
    set_cluster_rate(7, 0);
    cfg.blank = 12'd0;
    next_cycle(300);
    t0 = cycle;
    set_cluster_rate(7, 15);
    until_cycle(t0 + 2);
    grp_level[1] = 3'd0;
    until_cycle(t0 + 3);
    require(warn[7] && u_dut.blank_r[1] == '0, "blanking: blank 0 blanks nothing");
    set_cluster_rate(7, 0);
    next_cycle(300);
  endtask

  // Hold 0, a hold count, and releases by rise code 0 and enable off
  task automatic test_hold();
    longint t0;
    int high;
    $display("hold: flag lengths with hold 0 and 10, releases during the hold");
    set_sharp(0, 0, 100);
    next_cycle(300);
    t0 = cycle;
    set_cluster_rate(9, 15);
    next_cycle();
    set_cluster_rate(9, 0);
    until_cycle(t0 + 3);
    require(warn[9], "hold: flag at t0+3");
    until_cycle(t0 + 4);
    require(!warn[9], "hold: hold 0 and a falling rate give a one-cycle flag");

    cfg.hold = 12'd10;
    next_cycle(300);
    t0 = cycle;
    set_cluster_rate(9, 15);
    next_cycle();
    set_cluster_rate(9, 0);
    high = 0;
    for (int n = 0; n < 30; n++) begin
      until_cycle(t0 + 3 + n);
      high += int'(warn[9]);
    end
    require(high == 11, $sformatf("hold: hold 10 keeps the flag 11 cycles, seen %0d", high));

    // Hold 0 under a sustained rise keeps the flag until the rise falls below the re-arm code
    cfg.hold = 12'd0;
    next_cycle(300);
    t0 = cycle;
    set_cluster_rate(9, 15);
    until_cycle(t0 + 10);
    require(warn[9], "hold: flag kept by the rise with hold 0");
    set_cluster_rate(9, 0);
    next_cycle(300);

    // Rise code 0 and enable off drop the flag in the cycle after they are in force
    cfg.hold = 12'd4095;
    t0 = cycle;
    set_cluster_rate(9, 15);
    set_cluster_rate(10, 15);
    next_cycle();
    set_cluster_rate(9, 0);
    set_cluster_rate(10, 0);
    until_cycle(t0 + 20);
    require(warn[9] && warn[10] && u_dut.hold_r[9] != '0, "hold: both flags holding");
    cfg.rise[9] = 6'd0;
    next_cycle();
    require(!warn[9] && warn[10], "hold: rise code 0 drops its flag only");
    cfg.rise[9] = 6'd20;
    next_cycle(5);
    require(!warn[9], "hold: no new trip without a rise");
    cfg.enable = 1'b0;
    next_cycle();
    require(!warn[10], "hold: enable off drops the flag");
    set_cluster_rate(10, 15);
    next_cycle(4);
    require(warn == '0, "hold: no trip while disabled");
    cfg.enable = 1'b1;
    next_cycle();
    require(warn[10], "hold: a trip decided in the enable cycle shows in the next");
    set_cluster_rate(10, 0);
    cfg.hold = 12'd64;
    next_cycle(400);
  endtask

  // Window 0 and the window edges
  task automatic test_window();
    longint t0;
    int no_bursts[$];
    $display("window: window 0, crossings at j = window and window + 1");
    set_sharp(0, 0, 0);
    next_cycle(300);
    clear_counts();
    t0 = cycle;
    run_plan(11, t0, 40, '{0}, '{1, 5});
    next_cycle(10);
    expect_counts(11, 1, 0, 2, "window 0");

    cfg.window = 12'd10;
    next_cycle(300);
    clear_counts();
    t0 = cycle;
    fork
      run_plan(12, t0, 100, '{0, 40}, '{10, 51});
      begin
        until_cycle(t0 + 14);
        require(hit_evt[12], "window: a crossing 10 samples after the trip is its hit");
        until_cycle(t0 + 55);
        require(unwarned_evt[12], "window: a crossing 11 samples after the trip is unwarned");
      end
    join
    next_cycle(10);
    expect_counts(12, 2, 1, 1, "window 10");

    // A crossing with no trip, and the pulse of each kind lasting one cycle
    clear_counts();
    t0 = cycle;
    run_plan(13, t0, 20, no_bursts, '{0});
    require(seen_unwarned[13] == 1 && seen_trip[13] == 0, "window: a lone crossing is unwarned");
  endtask

  // Reset under full-rate traffic with warnings enabled from cycle 0
  task automatic test_reset_full();
    $display("reset_full: reset under full-rate traffic, enabled at once");
    set_defaults();
    for (int k = 0; k < NCLUSTER; k++) cfg.rise[k] = 6'd1;
    cfg.blank = 12'd0;
    issue_rate = '1;
    next_cycle(500);
    for (int round = 0; round < 3; round++) begin
      cfg.enable = round != 1;
      apply_reset(1 + round);
      cfg.enable = 1'b1;
      clear_counts();
      for (int n = 0; n < 600; n++) begin
        require(warn == '0 && trip_evt == '0, "reset_full: no flag after the reset");
        if (n == 2) begin
          for (int k = 0; k < NCLUSTER; k++) begin
            require(fast[k] == warn_avg_t'(AVG_MAX) && slow[k] == warn_avg_t'(AVG_MAX),
                    "reset_full: both averages load 15360 in cycle 1");
          end
        end
        next_cycle();
      end
    end
    issue_rate = '0;
    next_cycle(400);
  endtask

  // Random traffic, settings writes, level changes, crossings and resets against the model

  int load       [NCLUSTER];
  int cross_due  [NCLUSTER];
  int restore_due[NCLUSTER];

  task automatic random_settings();
    int pick;
    int k;
    pick = stimulus.draw_range(0, 11);
    k = stimulus.draw_range(0, NCLUSTER - 1);
    case (pick)
      0: cfg.enable = cfg.enable ? stimulus.draw_range(0, 3) != 0 : 1'b1;
      1: cfg.fast_shift = 2'(stimulus.draw_range(0, 3));
      2: cfg.slow_shift = 3'(stimulus.draw_range(0, 7));
      3: cfg.hold = warn_count_t'(stimulus.draw_range(0, 7) == 0 ? stimulus.draw() : stimulus.draw_range(0, 80));
      4: cfg.blank = warn_count_t'(stimulus.draw_range(0, 7) == 0 ? stimulus.draw() : stimulus.draw_range(0, 40));
      5: cfg.window = warn_count_t'(stimulus.draw_range(0, 7) == 0 ? stimulus.draw() : stimulus.draw_range(0, 120));
      6, 7: cfg.rise[k] = warn_code_t'(stimulus.draw_range(0, 7) == 0 ? stimulus.draw_range(0, 63) : stimulus.draw_range(1, 16));
      8: cfg.rearm[k] = warn_code_t'(stimulus.draw_range(0, 63));
      9: begin
        cfg.level = thr_level_t'(stimulus.draw_range(0, 7));
        cfg.scope_group = 1'(stimulus.draw_range(0, 1));
      end
      default: begin
        // Rise code 0 on a cluster whose flag is holding, restored a few cycles later
        for (int j = 0; j < NCLUSTER; j++) begin
          if (m_warn[j] && m_hold[j] != 0 && restore_due[j] == 0) begin
            cfg.rise[j] = '0;
            restore_due[j] = stimulus.draw_range(1, 12);
            break;
          end
        end
      end
    endcase
  endtask

  task automatic random_cycle();
    int rate;
    for (int k = 0; k < NCLUSTER; k++) begin
      // Load steps, with every fourth a jump to full rate
      if (stimulus.draw_range(0, 149) == 0) begin
        load[k] = stimulus.draw_range(0, 3) == 0 ? 15 : stimulus.draw_range(0, 15);
      end
      // Noise on every load but the full rate, and short gated stretches
      for (int c = CLUSTER_CORES * k; c < CLUSTER_CORES * (k + 1); c++) begin
        rate = (load[k] == 15) ? 15 : load[k] + stimulus.draw_range(0, 4) - 2;
        issue_rate[c] = issue_rate_t'(rate < 0 ? 0 : (rate > 15 ? 15 : rate));
        if (stimulus.draw_range(0, core_pg[c] ? 99 : 1999) == 0) core_pg[c] = !core_pg[c];
      end

      // Crossings, some placed after a trip
      if (m_trip_evt[k] && cross_due[k] == 0 && stimulus.draw_range(0, 1) == 0) begin
        cross_due[k] = stimulus.draw_range(1, int'(cfg.window) + 30);
      end
      drp_cross[k] = stimulus.draw_range(0, 599) == 0;
      if (cross_due[k] != 0 && --cross_due[k] == 0) drp_cross[k] = 1'b1;

      if (restore_due[k] != 0 && --restore_due[k] == 0) cfg.rise[k] = warn_code_t'(stimulus.draw_range(1, 16));
    end

    // Level steps of the groups
    for (int g = 0; g < NGROUP; g++) begin
      if (stimulus.draw_range(0, 199) == 0) grp_level[g] = thr_level_t'(stimulus.draw_range(0, 7));
    end

    if (stimulus.draw_range(0, 59) == 0) random_settings();
  endtask

  task automatic test_random(int cycles);
    int reset_gap;
    int run;
    $display("random: %0d cycles with seed %0d", cycles, seed);
    run = 0;
    stimulus.start(int'(seed), "random", run);
    set_defaults();
    for (int k = 0; k < NCLUSTER; k++) begin
      load[k] = stimulus.draw_range(0, 15);
      cross_due[k] = 0;
      restore_due[k] = 0;
      cfg.rise[k] = warn_code_t'(stimulus.draw_range(1, 16));
    end
    reset_gap = stimulus.draw_range(3000, 8000);
    for (int n = 0; n < cycles; n++) begin
      random_cycle();
      if (--reset_gap == 0) begin
        // Reset under the running traffic, which keeps changing through it
        run++;
        stimulus.start(int'(seed), "random", run);
        rst_n = 1'b0;
        repeat (stimulus.draw_range(1, 3)) begin
          next_cycle();
          random_cycle();
        end
        rst_n = 1'b1;
        resets_seen++;
        for (int k = 0; k < NCLUSTER; k++) cross_due[k] = 0;
        reset_gap = stimulus.draw_range(3000, 8000);
      end
      next_cycle();
      if (n % 50000 == 49999) begin
        $display("random: %0d cycles, %0d trips, %0d hits, %0d unwarned, %0d re-arms, %0d blanked, %0d errors",
                 n + 1, trips_seen, hits_seen, unwarned_seen, rearms_seen, blanked_seen, errors);
      end
    end
  endtask

  // Count the pulses the model expects over the whole run
  always @(negedge clk) begin
    if (m_live && rst_n) begin
      for (int k = 0; k < NCLUSTER; k++) begin
        trips_seen += int'(m_trip_evt[k]);
        hits_seen += int'(m_hit_evt[k]);
        unwarned_seen += int'(m_unwarned_evt[k]);
      end
    end
  end

  initial begin
    int cycles;
    bit reached;
    errors = 0;
    checks = 0;
    m_live = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    $display("tb_droop_warn: test %s seed %0d", test_name, seed);

    rst_n = 1'b0;
    set_defaults();
    quiet_inputs();
    clear_counts();
    apply_reset();

    if (test_name == "example" || test_name == "all") test_example();
    if (test_name == "same_sample" || test_name == "all") test_same_sample();
    if (test_name == "blanking" || test_name == "all") test_blanking();
    if (test_name == "hold" || test_name == "all") test_hold();
    if (test_name == "window" || test_name == "all") test_window();
    if (test_name == "reset_full" || test_name == "all") test_reset_full();
    if (test_name == "random" || test_name == "all") test_random(cycles);

    next_cycle(5);
    $display("tb_droop_warn: %0d checks, %0d trips, %0d hits, %0d unwarned, %0d re-arms, %0d blanked rises",
             checks, trips_seen, hits_seen, unwarned_seen, rearms_seen, blanked_seen);
    $display("tb_droop_warn: %0d rise-code releases, %0d enable releases, %0d same-sample, %0d credits taken, %0d full averages, %0d shift changes, %0d resets",
             rise_releases_seen, enable_releases_seen, same_sample_seen, credit_taken_seen, full_seen,
             shift_changes_seen, resets_seen);

    // Each test must meet the cases it is written for
    reached = checks > 0 && (test_name == "reset_full" ? full_seen > 0 && resets_seen > 3 : trips_seen > 0);
    if (test_name == "random" || test_name == "all") begin
      reached = reached && hits_seen > 0 && unwarned_seen > 0 && rearms_seen > 0 && blanked_seen > 0
          && rise_releases_seen > 0 && enable_releases_seen > 0 && same_sample_seen > 0
          && credit_taken_seen > 0 && full_seen > 0 && shift_changes_seen > 0 && resets_seen > 1;
    end
    lat_unit_pkg::finish_test(errors, "", reached);
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
