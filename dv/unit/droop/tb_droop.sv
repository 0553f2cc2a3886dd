// Droop path unit testbench
`include "lat_unit_tb.svh"

module tb_droop;
  import lat_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;

  typedef struct {
    logic [NCLUSTER-1:0] crossing;
    logic [NCLUSTER-1:0] tripped;
    thr_level_t [NCLUSTER-1:0] severity;
    drp_code_t [NCLUSTER-1:0] code;
    timebase_t time_of;
  } fe_expect_t;

  // Clock, reset and stimulus
  logic                       clk;
  logic                       rst_n;
  drp_code_t   [NCLUSTER-1:0] drp_code;
  drp_cfg_t                   drp_cfg;
  ct_cfg_t                    ct_cfg;
  warn_cfg_t                  warn_cfg;
  logic        [NCLUSTER-1:0] warn;
  timebase_t                  timebase;
  logic        [   NRAIL-1:0] cur_valid;
  cur_code_t   [   NRAIL-1:0] cur_sample;
  logic        [NCLUSTER-1:0] therm_valid;
  therm_code_t [NCLUSTER-1:0] therm_code;

  // Design outputs
  logic        [NCLUSTER-1:0] drp_cross;
  logic        [NCLUSTER-1:0] tripped;
  thr_level_t  [NCLUSTER-1:0] severity;
  drp_code_t   [NCLUSTER-1:0] evt_code;
  timebase_t                  evt_time;
  thr_lane_t                  level;
  logic        [   NRAIL-1:0] cur_trip;
  logic        [   NRAIL-1:0] cur_hold;
  cur_code_t   [   NRAIL-1:0] cur_latest;
  therm_code_t [NCLUSTER-1:0] therm_latest;
  logic        [NCLUSTER-1:0] therm_over;

  // Reference state
  logic        [NCLUSTER-1:0] ref_tripped;
  logic        [NCLUSTER-1:0] ref_below_1;
  logic        [NCLUSTER-1:0] ref_below_2;
  fe_expect_t                 ref_fe_next;
  fe_expect_t                 ref_fe;
  logic                       ref_scope_1;
  logic                       ref_scope_2;
  thr_level_t  [  NGROUP-1:0] ref_level;
  int unsigned                ref_dwell_count  [NGROUP];
  logic        [   NRAIL-1:0] ref_hold;
  int unsigned                ref_over_count   [ NRAIL];
  int unsigned                ref_under_count  [ NRAIL];
  cur_code_t   [   NRAIL-1:0] ref_cur_latest;
  therm_code_t [NCLUSTER-1:0] ref_therm_latest;

  // Bookkeeping
  longint                     cycle;
  int                         errors;
  int                         checks;
  int                         crossings_seen;
  int                         level_rises_seen;
  int                         level_drops_seen;
  int                         cur_trips_seen;
  int                         floor_raises_seen;
  string                      test_name;
  int unsigned                seed;

  lat_droop_fe u_droop_fe (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_drp_code(drp_code),
      .i_cfg     (drp_cfg),
      .i_timebase(timebase),
      .o_cross   (drp_cross),
      .o_tripped (tripped),
      .o_severity(severity),
      .o_evt_code(evt_code),
      .o_evt_time(evt_time)
  );

  lat_droop_seq u_droop_seq (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_drp_cfg (drp_cfg),
      .i_ct_cfg  (ct_cfg),
      .i_warn_cfg(warn_cfg),
      .i_cross   (drp_cross),
      .i_tripped (tripped),
      .i_severity(severity),
      .i_cur_trip(cur_trip),
      .i_cur_hold(cur_hold),
      .i_warn    (warn),
      .o_level   (level)
  );

  lat_cur_therm u_cur_therm (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (ct_cfg),
      .i_cur_valid   (cur_valid),
      .i_cur_sample  (cur_sample),
      .i_therm_valid (therm_valid),
      .i_therm_code  (therm_code),
      .o_cur_trip    (cur_trip),
      .o_cur_hold    (cur_hold),
      .o_cur_latest  (cur_latest),
      .o_therm_latest(therm_latest),
      .o_therm_over  (therm_over)
  );

  lat_unit_clock #(.HALF_PERIOD_PS(HALF_PERIOD)) u_clock (.o_clk(clk));

  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(WATCHDOG_CYCLES),
      .o_cycle()
  );

  // Count cycles from reset as the timebase does
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  assign timebase = timebase_t'(cycle);

  // Reference model of the specification

  function automatic thr_level_t ref_grade(drp_code_t code, drp_code_t trip, drp_cfg_t cfg);
    int depth;
    thr_level_t graded;
    depth  = (code <= trip) ? int'(trip) - int'(code) : 0;
    graded = 3'd1;
    for (int j = 2; j <= 7; j++) begin
      if (depth >= int'(cfg.sev_depth[j])) graded = thr_level_t'(j);
    end
    return graded;
  endfunction

  function automatic int ref_rearm_code(drp_code_t trip, drp_code_t rearm);
    return (int'(rearm) > int'(trip) + 1) ? int'(rearm) : int'(trip) + 1;
  endfunction

  function automatic logic ref_in_scope(int k, int g, logic scope_group);
    return !scope_group || (k / CLUSTERS_PER_GROUP == g);
  endfunction

  // Warning floor of a group with the flags and settings of this cycle
  function automatic thr_level_t ref_floor(int g);
    for (int k = 0; k < NCLUSTER; k++) begin
      if (warn[k] && ref_in_scope(k, g, warn_cfg.scope_group)) return warn_cfg.level;
    end
    return '0;
  endfunction

  function automatic int unsigned ref_at_least_one(int unsigned value);
    return (value == 0) ? 1 : value;
  endfunction

  // Expected current trip of this cycle, formed from the sample port
  function automatic logic ref_cur_trip(int r);
    if (!rst_n || !cur_valid[r] || ref_hold[r]) return 1'b0;
    if (cur_sample[r] <= ct_cfg.cur_limit[r]) return 1'b0;
    return ref_over_count[r] + 1 >= ref_at_least_one(ct_cfg.trip_count);
  endfunction

  task automatic ref_reset();
    ref_tripped = '0;
    ref_below_1 = '0;
    ref_below_2 = '0;
    ref_fe_next = '{default: '0};
    ref_fe = '{default: '0};
    ref_scope_1 = 1'b0;
    ref_scope_2 = 1'b0;
    ref_level = '0;
    ref_hold = '0;
    ref_cur_latest = '0;
    ref_therm_latest = '0;
    for (int g = 0; g < NGROUP; g++) ref_dwell_count[g] = 0;
    for (int r = 0; r < NRAIL; r++) begin
      ref_over_count[r]  = 0;
      ref_under_count[r] = 0;
    end
  endtask

  // Advance the model over one clock edge with the inputs of the ending cycle
  task automatic ref_step();
    fe_expect_t sample;
    logic below;
    logic trip_now;
    logic [NRAIL-1:0] cur_trip_now;
    int target;
    logic any_trip;
    logic any_escalation;
    logic any_hold;
    thr_level_t floor;

    // Sequencer, on the front-end results visible in this cycle
    for (int r = 0; r < NRAIL; r++) cur_trip_now[r] = ref_cur_trip(r);
    for (int g = 0; g < NGROUP; g++) begin
      any_trip = cur_trip_now[g];
      any_escalation = 1'b0;
      any_hold = ref_hold[g];
      target = ref_level[g];
      if (cur_trip_now[g] && ct_cfg.cur_level > target) target = ct_cfg.cur_level;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (ref_in_scope(k, g, ref_scope_2)) begin
          if (ref_fe.crossing[k]) any_trip = 1'b1;
          if (ref_fe.tripped[k]) begin
            any_hold = 1'b1;
            if (ref_fe.severity[k] > ref_level[g]) any_escalation = 1'b1;
            if (ref_fe.severity[k] > target) target = ref_fe.severity[k];
          end
        end
      end
      floor = ref_floor(g);
      if (any_trip || any_escalation) begin
        ref_level[g] = thr_level_t'((floor > target) ? floor : target);
        ref_dwell_count[g] = 0;
      end else if (floor > ref_level[g]) begin
        ref_level[g] = floor;
        ref_dwell_count[g] = 0;
      end else if (any_hold || ref_level[g] <= floor) begin
        ref_dwell_count[g] = 0;
      end else if (ref_dwell_count[g] + 1 >= ref_at_least_one(drp_cfg.release_dwell)) begin
        ref_level[g] = ref_level[g] - 1;
        ref_dwell_count[g] = 0;
      end else begin
        ref_dwell_count[g]++;
      end
    end
    ref_scope_2 = ref_scope_1;
    ref_scope_1 = drp_cfg.scope_group;

    // Front end, on the sample of this cycle
    sample.time_of = timebase;
    for (int k = 0; k < NCLUSTER; k++) begin
      below = drp_code[k] <= drp_cfg.trip[k];
      trip_now = !ref_tripped[k] && below &&
          (!drp_cfg.filter_en || ref_below_1[k] || ref_below_2[k]);
      if (trip_now) begin
        ref_tripped[k] = 1'b1;
      end else if (ref_tripped[k] && int'(drp_code[k]) >= ref_rearm_code(
              drp_cfg.trip[k], drp_cfg.rearm[k]
          )) begin
        ref_tripped[k] = 1'b0;
      end
      sample.crossing[k] = trip_now;
      sample.tripped[k] = ref_tripped[k];
      sample.severity[k] = ref_tripped[k] ? ref_grade(drp_code[k], drp_cfg.trip[k], drp_cfg) : '0;
      sample.code[k] = drp_code[k];
      ref_below_2[k] = ref_below_1[k];
      ref_below_1[k] = below;
    end
    ref_fe = ref_fe_next;
    ref_fe_next = sample;

    // Limiter
    for (int r = 0; r < NRAIL; r++) begin
      if (cur_valid[r]) begin
        ref_cur_latest[r] = cur_sample[r];
        if (!ref_hold[r]) begin
          if (cur_trip_now[r]) begin
            ref_hold[r] = 1'b1;
            ref_over_count[r] = 0;
            ref_under_count[r] = 0;
          end else if (cur_sample[r] > ct_cfg.cur_limit[r]) begin
            ref_over_count[r]++;
          end else begin
            ref_over_count[r] = 0;
          end
        end else if (cur_sample[r] > ct_cfg.cur_limit[r]) begin
          ref_under_count[r] = 0;
        end else if (ref_under_count[r] + 1 >= ref_at_least_one(ct_cfg.release_count)) begin
          ref_hold[r] = 1'b0;
          ref_under_count[r] = 0;
        end else begin
          ref_under_count[r]++;
        end
      end
    end
    for (int k = 0; k < NCLUSTER; k++) begin
      if (therm_valid[k]) ref_therm_latest[k] = therm_code[k];
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) ref_reset();
    else ref_step();
  end

  // Compare the design with the model in the middle of every cycle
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
    if (rst_n) begin
      for (int k = 0; k < NCLUSTER; k++) begin
        expect_equal("o_cross", k, drp_cross[k], ref_fe.crossing[k]);
        expect_equal("o_tripped", k, tripped[k], ref_fe.tripped[k]);
        expect_equal("o_severity", k, severity[k], ref_fe.severity[k]);
        expect_equal("o_therm_latest", k, therm_latest[k], ref_therm_latest[k]);
        expect_equal("o_therm_over", k, therm_over[k], ref_therm_latest[k] > ct_cfg.therm_limit[k]);
        if (ref_fe.crossing[k]) begin
          expect_equal("o_evt_code", k, evt_code[k], ref_fe.code[k]);
          expect_equal("o_evt_time", k, evt_time, ref_fe.time_of);
        end
      end
      for (int g = 0; g < NGROUP; g++) begin
        expect_equal("o_level", g, level[g], ref_level[g]);
      end
      for (int r = 0; r < NRAIL; r++) begin
        expect_equal("o_cur_trip", r, cur_trip[r], ref_cur_trip(r));
        expect_equal("o_cur_hold", r, cur_hold[r], ref_hold[r]);
        expect_equal("o_cur_latest", r, cur_latest[r], ref_cur_latest[r]);
      end
    end
  end

  // Count events for the progress report
  always @(posedge clk) begin
    if (rst_n) begin
      crossings_seen <= crossings_seen + $countones(drp_cross);
      cur_trips_seen <= cur_trips_seen + $countones(cur_trip);
      for (int g = 0; g < NGROUP; g++) begin
        if (ref_floor(g) > level[g]) floor_raises_seen++;
      end
    end
  end

  thr_lane_t level_prev;
  always @(posedge clk) begin
    level_prev <= level;
    if (rst_n) begin
      for (int g = 0; g < NGROUP; g++) begin
        if (level[g] > level_prev[g]) level_rises_seen++;
        if (level[g] < level_prev[g]) level_drops_seen++;
      end
    end
  end

  // Stimulus helpers

  task automatic next_cycle(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic set_defaults();
    for (int k = 0; k < NCLUSTER; k++) begin
      drp_cfg.trip[k]  = 6'h20;
      drp_cfg.rearm[k] = 6'h24;
    end
    drp_cfg.filter_en = 1'b0;
    for (int j = 2; j <= 7; j++) drp_cfg.sev_depth[j] = drp_code_t'(4 * (j - 1));
    drp_cfg.scope_group   = 1'b0;
    drp_cfg.release_dwell = 16'd16;
    for (int r = 0; r < NRAIL; r++) ct_cfg.cur_limit[r] = 12'hFFF;
    ct_cfg.trip_count = 4'd3;
    ct_cfg.release_count = 4'd2;
    ct_cfg.cur_level = 3'd4;
    for (int k = 0; k < NCLUSTER; k++) ct_cfg.therm_limit[k] = 10'h3FF;
    warn_cfg = '0;
    warn_cfg.enable = 1'b1;
    warn_cfg.level = 3'd2;
  endtask

  task automatic quiet_inputs();
    for (int k = 0; k < NCLUSTER; k++) drp_code[k] = 6'd48;
    cur_valid   = '0;
    cur_sample  = '0;
    therm_valid = '0;
    therm_code  = '0;
    warn        = '0;
  endtask

  // Hold reset for a few cycles, then start at cycle 0
  task automatic apply_reset(int cycles = 3);
    rst_n = 1'b0;
    next_cycle(cycles);
    rst_n = 1'b1;
  endtask

  task automatic require(logic condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("TEST FAILED: cycle %0d %s", cycle, what);
    end
  endtask

  // Wait until the given cycle has started
  task automatic until_cycle(longint target);
    while (cycle < target) next_cycle();
  endtask

  // Directed tests

  task automatic test_latency();
    longint t0;
    $display("latency: single crossing of cluster 5, scope all groups");
    next_cycle(10);
    t0 = cycle;
    drp_code[5] = 6'h20;
    next_cycle();
    drp_code[5] = 6'h17;
    until_cycle(t0 + 1);
    require(drp_cross == '0 && level == '0, "nothing may move at t0+1");
    until_cycle(t0 + 2);
    require(drp_cross == 16'h0020, "o_cross[5] alone at t0+2");
    require(tripped[5] && severity[5] == 3'd1, "tripped at severity 1 at t0+2");
    require(evt_code[5] == 6'h20 && evt_time == timebase_t'(t0), "event code and time of t0");
    require(level == '0, "o_level still 0 at t0+2");
    until_cycle(t0 + 3);
    require(drp_cross == '0, "o_cross is a single pulse");
    require(severity[5] == 3'd3, "depth 9 grades severity 3 at t0+3");
    for (int g = 0; g < NGROUP; g++) require(level[g] == 3'd1, "every group at level 1 at t0+3");
    until_cycle(t0 + 4);
    for (int g = 0; g < NGROUP; g++) require(level[g] == 3'd3, "escalation to 3 at t0+4");

    // Re-arm at the re-arm code, then release at dwell 16
    drp_code[5] = 6'h24;
    until_cycle(t0 + 6);
    require(tripped[5] == 1'b0, "re-armed at t0+6");
    until_cycle(t0 + 6 + 16 - 1);
    require(level[0] == 3'd3, "level 3 held for the dwell");
    until_cycle(t0 + 6 + 16);
    require(level[0] == 3'd2, "first step down after the dwell");
    next_cycle(60);
    require(level == '0, "ramp reached 0");

    // Scope by group
    $display("latency: cluster 9 with scope_group set");
    drp_cfg.scope_group = 1'b1;
    next_cycle();
    t0 = cycle;
    drp_code[9] = 6'h10;
    until_cycle(t0 + 3);
    require(level[2] == 3'd5 && level[0] == 0 && level[1] == 0 && level[3] == 0,
            "only group 2 rises, to severity 5");
    drp_code[9] = 6'd48;
    next_cycle(80);

    // A trip code written in the crossing cycle applies to that sample
    $display("latency: trip code written in the crossing cycle");
    drp_code[3] = 6'h25;
    next_cycle(3);
    t0 = cycle;
    drp_cfg.trip[3] = 6'h25;
    next_cycle();
    drp_cfg.trip[3] = 6'h20;
    until_cycle(t0 + 2);
    require(drp_cross[3], "crossing with the trip code of its own cycle");
    until_cycle(t0 + 3);
    require(level[0] == 3'd1, "group 0 at t0+3");
    drp_code[3] = 6'd48;
    next_cycle(40);
  endtask

  task automatic test_filter();
    longint t0;
    $display("filter: two of three below samples");
    drp_cfg.filter_en = 1'b1;
    next_cycle(4);
    t0 = cycle;
    drp_code[0] = 6'h1F;
    next_cycle();
    drp_code[0] = 6'd48;
    next_cycle(2);
    drp_code[0] = 6'h1F;
    next_cycle();
    drp_code[0] = 6'h1E;
    next_cycle();
    drp_code[0] = 6'd48;
    until_cycle(t0 + 5);
    require(!drp_cross[0] && !tripped[0], "isolated below samples do not cross");
    until_cycle(t0 + 6);
    require(drp_cross[0], "second below sample in a row crosses at t0+4+2");
    next_cycle(40);

    // Below, above, below crosses on the third sample
    t0 = cycle;
    drp_code[1] = 6'h10;
    next_cycle();
    drp_code[1] = 6'd48;
    next_cycle();
    drp_code[1] = 6'h10;
    next_cycle();
    drp_code[1] = 6'd48;
    until_cycle(t0 + 3);
    require(!drp_cross[1], "no crossing before the completing sample");
    until_cycle(t0 + 4);
    require(drp_cross[1], "crossing on the sample that completes two of three");
    next_cycle(60);

    // History is clear after reset
    $display("filter: history after reset");
    for (int k = 0; k < NCLUSTER; k++) drp_code[k] = 6'h10;
    apply_reset();
    until_cycle(2);
    require(drp_cross == '0, "first sample after reset never crosses with the filter on");
    until_cycle(3);
    require(drp_cross == '1, "second below sample crosses");
    quiet_inputs();
    next_cycle(80);
    drp_cfg.filter_en = 1'b0;
  endtask

  task automatic test_rearm();
    longint t0;
    $display("rearm: re-arm code at or below the trip code");
    drp_cfg.trip[5]  = 6'h2A;
    drp_cfg.rearm[5] = 6'h00;
    next_cycle();
    t0 = cycle;
    drp_code[5] = 6'h2A;
    until_cycle(t0 + 2);
    require(drp_cross[5], "crossing at the trip code");
    next_cycle();
    for (int i = 0; i < 6; i++) begin
      require(!drp_cross[5] && tripped[5], "no chatter while at the trip code");
      next_cycle();
    end
    until_cycle(t0 + 9);
    drp_code[5] = 6'h2B;
    next_cycle();
    drp_code[5] = 6'h2A;
    next_cycle();
    drp_code[5] = 6'd48;
    require(!tripped[5], "re-armed by trip plus one");
    next_cycle();
    require(drp_cross[5], "crosses again after the re-arm");
    next_cycle(60);

    $display("rearm: trip code 63 never re-arms");
    drp_cfg.trip[6] = 6'd63;
    drp_code[6] = 6'd63;
    next_cycle(30);
    require(tripped[6], "tripped at code 63");
    t0 = cycle;
    drp_cfg.trip[6] = 6'h20;
    until_cycle(t0 + 1);
    require(tripped[6], "still tripped at t0+1");
    until_cycle(t0 + 2);
    require(!tripped[6], "re-armed once the trip code is lowered");
    drp_code[6] = 6'd48;
    drp_cfg.trip[5] = 6'h20;
    drp_cfg.rearm[5] = 6'h24;
    next_cycle(200);
  endtask

  task automatic test_ramp();
    longint t0;
    longint release_start;
    $display("ramp: level 5 released at dwell 3");
    drp_cfg.release_dwell = 16'd3;
    next_cycle();
    t0 = cycle;
    drp_code[2] = 6'h0F;
    next_cycle();
    drp_code[2] = 6'd48;
    until_cycle(t0 + 3);
    require(level[0] == 3'd5, "level 5 at t0+3");

    // Re-arm at t0+1 is seen at t0+3, which is the first dwell cycle
    release_start = t0 + 3;
    for (int step = 1; step <= 5; step++) begin
      until_cycle(release_start + 3 * step - 1);
      require(level[0] == thr_level_t'(6 - step), "level held through its dwell");
      until_cycle(release_start + 3 * step);
      require(level[0] == thr_level_t'(5 - step), "one step down after each dwell");
    end

    $display("ramp: trip during release, dwell rewrite");
    drp_cfg.release_dwell = 16'd10;
    t0 = cycle;
    drp_code[4] = 6'h0F;
    next_cycle();
    drp_code[4] = 6'd48;
    until_cycle(t0 + 3 + 10);
    require(level[1] == 3'd4, "level 5 released to 4 after 10 cycles");

    // A shallow trip restarts the dwell and changes no port
    until_cycle(t0 + 16);
    drp_code[7] = 6'h1D;
    next_cycle();
    drp_code[7] = 6'd48;
    for (int i = 0; i < 12; i++) begin
      require(level[1] == 3'd4, "a trip that raises nothing changes no port");
      next_cycle();
    end
    until_cycle(t0 + 16 + 3 + 10);
    require(level[1] == 3'd3, "step down one dwell after the restart");

    // Lowering the dwell below the cycles spent steps down at once
    next_cycle();
    drp_cfg.release_dwell = 16'd2;
    next_cycle();
    drp_cfg.release_dwell = 16'd10;
    require(level[1] == 3'd2, "lowered dwell steps down at once");
    drp_cfg.release_dwell = 16'd0;
    next_cycle(5);
    require(level[1] == 3'd0, "zero dwell releases one level a cycle");
    drp_cfg.release_dwell = 16'd16;
    next_cycle(10);
  endtask

  task automatic test_current();
    longint s;
    $display("current: trip after three over samples on rail 2");
    ct_cfg.cur_limit[2]   = 12'h800;
    drp_cfg.release_dwell = 16'd4;
    next_cycle();
    for (int i = 0; i < 3; i++) begin
      cur_valid[2]  = 1'b1;
      cur_sample[2] = 12'h801;
      #1;
      require(cur_trip[2] == (i == 2), "trip only on the third over sample");
      s = cycle;
      next_cycle();
      cur_valid[2]  = 1'b0;
      cur_sample[2] = 12'hABC;
      next_cycle(9);
    end
    require(cur_hold[2], "rail 2 holds");
    require(level[2] == 3'd4 && level[0] == 0 && level[1] == 0 && level[3] == 0,
            "group 2 alone at cur_level");

    // Over during hold, then two under samples release
    cur_valid[2]  = 1'b1;
    cur_sample[2] = 12'h900;
    #1;
    require(!cur_trip[2], "no trip during hold");
    next_cycle();
    cur_sample[2] = 12'h800;
    next_cycle();
    cur_sample[2] = 12'h900;
    next_cycle();
    cur_sample[2] = 12'h100;
    next_cycle();
    require(cur_hold[2], "over sample restarted the under count");
    cur_sample[2] = 12'h100;
    s = cycle;
    next_cycle();
    cur_valid[2] = 1'b0;
    require(!cur_hold[2], "released after two under samples");
    until_cycle(s + 4);
    require(level[2] == 3'd4, "held through the dwell");
    until_cycle(s + 5);
    require(level[2] == 3'd3, "ramp after the current release");

    $display("current: trip count 0 trips on one sample, thermal limits");
    ct_cfg.trip_count = 4'd0;
    ct_cfg.cur_level = 3'd6;
    cur_valid[1] = 1'b1;
    cur_sample[1] = 12'hFFF;
    ct_cfg.cur_limit[1] = 12'hFFE;
    #1;
    require(cur_trip[1], "trip count 0 taken as 1");
    next_cycle();
    cur_valid[1] = 1'b0;
    require(level[1] == 3'd6, "level at s+1");
    therm_valid[3] = 1'b1;
    therm_code[3] = 10'h200;
    ct_cfg.therm_limit[3] = 10'h1FF;
    next_cycle();
    therm_valid[3] = 1'b0;
    require(therm_over[3] && therm_latest[3] == 10'h200, "thermal over its limit");
    ct_cfg.therm_limit[3] = 10'h200;
    #1;
    require(!therm_over[3], "at the limit is not over");
    ct_cfg.trip_count = 4'd3;
    ct_cfg.cur_level  = 3'd4;
    for (int i = 0; i < 2; i++) begin
      cur_valid[1]  = 1'b1;
      cur_sample[1] = 12'h000;
      next_cycle();
    end
    cur_valid[1] = 1'b0;
    next_cycle(60);
  endtask

  task automatic require_levels(thr_lane_t expected, string what);
    for (int g = 0; g < NGROUP; g++) begin
      require(level[g] == expected[g], $sformatf("%s, group %0d at %0d", what, g, expected[g]));
    end
  endtask

  // Expect one level on every group
  function automatic thr_lane_t all_at(int value);
    thr_lane_t lane;
    for (int g = 0; g < NGROUP; g++) lane[g] = thr_level_t'(value);
    return lane;
  endfunction

  task automatic test_warn();
    longint u;
    longint t0;
    $display("warn: floor raise from a flag of cluster 5, scope all groups, level 2");
    drp_cfg.release_dwell = 16'd3;
    drp_cfg.scope_group = 1'b0;
    warn_cfg.level = 3'd2;
    warn_cfg.scope_group = 1'b0;
    next_cycle(4);
    u = cycle;
    warn[5] = 1'b1;
    require_levels(all_at(0), "no floor before the flag is seen");
    until_cycle(u + 1);
    require_levels(all_at(2), "every group at the floor one cycle after the flag");

    $display("warn: hold at the floor while the flag stays high");
    for (int i = 0; i < 40; i++) begin
      require_levels(all_at(2), "held at the floor");
      next_cycle();
    end

    $display("warn: release from the floor when the flag drops");
    u = cycle;
    warn[5] = 1'b0;
    for (int step = 1; step <= 2; step++) begin
      until_cycle(u + 3 * step - 1);
      require_levels(all_at(3 - step), "level held through its dwell after the flag drops");
      until_cycle(u + 3 * step);
      require_levels(all_at(2 - step), "one step down per dwell below the old floor");
    end
    next_cycle(5);

    $display("warn: ramp from 6 down to the floor with a flag held");
    warn[0] = 1'b1;
    next_cycle();
    require_levels(all_at(2), "at the floor before the droop");
    t0 = cycle;
    drp_code[2] = 6'd12;
    next_cycle();
    drp_code[2] = 6'd48;
    until_cycle(t0 + 2);
    require_levels(all_at(2), "droop not yet at o_level");
    until_cycle(t0 + 3);
    require_levels(all_at(6), "depth 20 raises to 6 at t0+3 above the floor");

    // Drop and raise the flag above the floor, which must not restart the dwell
    for (int step = 1; step <= 4; step++) begin
      until_cycle(t0 + 3 + 3 * step - 2);
      warn[0] = 1'b0;
      next_cycle();
      warn[0] = 1'b1;
      require_levels(all_at(7 - step), "level held through its dwell");
      until_cycle(t0 + 3 + 3 * step);
      require_levels(all_at(6 - step), "one step per dwell toward the floor");
    end
    for (int i = 0; i < 30; i++) begin
      require_levels(all_at(2), "ramp stops at the floor");
      next_cycle();
    end

    $display("warn: droop during a warning");
    t0 = cycle;
    drp_code[7] = 6'h20;
    until_cycle(t0 + 3);
    require_levels(all_at(2), "a severity 1 crossing below the floor changes nothing");
    drp_code[7] = 6'd48;
    next_cycle(4);
    t0 = cycle;
    drp_code[7] = 6'h0F;
    next_cycle();
    drp_code[7] = 6'd48;
    until_cycle(t0 + 2);
    require_levels(all_at(2), "droop not yet at o_level");
    until_cycle(t0 + 3);
    require_levels(all_at(5), "droop escalates above the floor at t0+3");
    until_cycle(t0 + 3 + 3 * 3);
    require_levels(all_at(2), "ramp back to the floor");
    warn[0] = 1'b0;
    next_cycle(10);
    require_levels(all_at(0), "released after the flag drops");

    $display("warn: scope group against scope all");
    warn_cfg.scope_group = 1'b1;
    u = cycle;
    warn[9] = 1'b1;
    until_cycle(u + 1);
    require_levels({3'd0, 3'd2, 3'd0, 3'd0}, "group 2 alone takes the floor of cluster 9");
    next_cycle(10);
    require_levels({3'd0, 3'd2, 3'd0, 3'd0}, "group 2 held alone");

    $display("warn: level and scope written while a flag is high");
    u = cycle;
    warn_cfg.level = 3'd4;
    until_cycle(u + 1);
    require_levels({3'd0, 3'd4, 3'd0, 3'd0}, "a higher floor raises the channel in the next cycle");
    next_cycle(5);
    u = cycle;
    warn_cfg.level = 3'd1;
    for (int step = 1; step <= 3; step++) begin
      until_cycle(u + 3 * step - 1);
      require_levels({3'd0, 3'(5 - step), 3'd0, 3'd0}, "a lower floor holds through the dwell");
      until_cycle(u + 3 * step);
      require_levels({3'd0, 3'(4 - step), 3'd0, 3'd0}, "a lower floor ramps one step per dwell");
    end
    next_cycle(10);
    require_levels({3'd0, 3'd1, 3'd0, 3'd0}, "held at the new floor");
    u = cycle;
    warn_cfg.scope_group = 1'b0;
    until_cycle(u + 1);
    require_levels(all_at(1), "scope all reaches every group in the next cycle");
    u = cycle;
    warn_cfg.scope_group = 1'b1;
    until_cycle(u + 3 - 1);
    require_levels(all_at(1), "groups out of scope hold through the dwell");
    until_cycle(u + 3);
    require_levels({3'd0, 3'd1, 3'd0, 3'd0}, "groups out of scope release after the dwell");

    $display("warn: level 0 throttles nothing");
    warn[9] = 1'b0;
    next_cycle(5);
    warn_cfg.level = 3'd0;
    warn_cfg.scope_group = 1'b0;
    warn = '1;
    for (int i = 0; i < 20; i++) begin
      require_levels(all_at(0), "no floor at level 0");
      next_cycle();
    end
    warn = '0;
    warn_cfg.level = 3'd2;
    drp_cfg.release_dwell = 16'd16;
    next_cycle(10);
  endtask

  // Random droops, settings writes, samples and resets against the model
  task automatic test_random(int cycles);
    int unsigned depth[NCLUSTER];
    int unsigned remain[NCLUSTER];
    int unsigned warn_remain[NCLUSTER];
    int reset_gap;
    $display("random: %0d cycles with seed %0d", cycles, seed);
    reset_gap = 3000 + $urandom_range(2000);
    for (int k = 0; k < NCLUSTER; k++) begin
      depth[k]  = 0;
      remain[k] = 0;
      warn_remain[k] = 0;
    end
    for (int n = 0; n < cycles; n++) begin
      // Detector codes with noise and droop events
      for (int k = 0; k < NCLUSTER; k++) begin
        if (remain[k] == 0 && $urandom_range(400) == 0) begin
          depth[k]  = 4 + $urandom_range(40);
          remain[k] = 1 + $urandom_range(12);
        end
        if (remain[k] != 0) begin
          remain[k]--;
          drp_code[k] = drp_code_t'((48 > depth[k]) ? 48 - depth[k] + $urandom_range(3) : 0);
        end else begin
          drp_code[k] = drp_code_t'(44 + $urandom_range(8));
        end
      end

      // Warning flags held for a while, as the hold count keeps them
      for (int k = 0; k < NCLUSTER; k++) begin
        if (warn_remain[k] == 0 && $urandom_range(1500) == 0) begin
          warn_remain[k] = 1 + $urandom_range(60);
        end
        warn[k] = warn_remain[k] != 0;
        if (warn_remain[k] != 0) warn_remain[k]--;
      end

      // Settings writes
      if ($urandom_range(400) == 0) warn_cfg.level = thr_level_t'($urandom_range(7));
      if ($urandom_range(400) == 0) warn_cfg.scope_group = !warn_cfg.scope_group;
      if ($urandom_range(60) == 0) begin
        int k;
        k = $urandom_range(NCLUSTER - 1);
        drp_cfg.trip[k] = drp_code_t'(24 + $urandom_range(20));
        drp_cfg.rearm[k] = drp_code_t'($urandom_range(63));
      end
      if ($urandom_range(300) == 0) drp_cfg.filter_en = !drp_cfg.filter_en;
      if ($urandom_range(300) == 0) drp_cfg.scope_group = !drp_cfg.scope_group;
      if ($urandom_range(200) == 0) drp_cfg.release_dwell = dwell_t'($urandom_range(12));
      if ($urandom_range(500) == 0) begin
        drp_cfg.sev_depth[2+$urandom_range(5)] = drp_code_t'($urandom_range(30));
      end
      if ($urandom_range(200) == 0) begin
        ct_cfg.trip_count = 4'($urandom_range(5));
        ct_cfg.release_count = 4'($urandom_range(5));
        ct_cfg.cur_level = 3'($urandom_range(7));
      end

      // Current and thermal samples
      for (int r = 0; r < NRAIL; r++) begin
        cur_valid[r]  = $urandom_range(7) == 0;
        cur_sample[r] = cur_code_t'(12'h780 + $urandom_range(12'h100));
        if ($urandom_range(2000) == 0)
          ct_cfg.cur_limit[r] = cur_code_t'(12'h7C0 + $urandom_range(12'h80));
      end
      for (int k = 0; k < NCLUSTER; k++) begin
        therm_valid[k] = $urandom_range(20) == 0;
        therm_code[k]  = therm_code_t'($urandom_range(1023));
        if ($urandom_range(3000) == 0) ct_cfg.therm_limit[k] = therm_code_t'($urandom_range(1023));
      end

      // Occasional reset in mid-traffic
      if (--reset_gap == 0) begin
        $display("random: reset at cycle %0d", cycle);
        rst_n = 1'b0;
        next_cycle(1 + $urandom_range(2));
        rst_n = 1'b1;
        reset_gap = 3000 + $urandom_range(2000);
      end else begin
        next_cycle();
      end
      if (n % 5000 == 4999) begin
        $display(
            {"random: %0d cycles, %0d crossings, %0d rises, %0d drops, %0d current trips, ",
             "%0d floor raises, %0d errors"},
            n + 1, crossings_seen, level_rises_seen, level_drops_seen, cur_trips_seen,
            floor_raises_seen, errors);
      end
    end
  endtask

  initial begin
    int cycles;
    logic floor_needed;
    errors = 0;
    checks = 0;
    cycle = 0;
    crossings_seen = 0;
    level_rises_seen = 0;
    level_drops_seen = 0;
    cur_trips_seen = 0;
    floor_raises_seen = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    $display("tb_droop: test %s seed %0d", test_name, seed);

    rst_n = 1'b0;
    set_defaults();
    quiet_inputs();
    apply_reset();

    if (test_name == "latency" || test_name == "all") test_latency();
    if (test_name == "filter" || test_name == "all") test_filter();
    if (test_name == "rearm" || test_name == "all") test_rearm();
    if (test_name == "ramp" || test_name == "all") test_ramp();
    if (test_name == "current" || test_name == "all") test_current();
    if (test_name == "warn" || test_name == "all") test_warn();
    if (test_name == "random" || test_name == "all") test_random(cycles);

    next_cycle(5);
    $display({"tb_droop: %0d checks, %0d crossings, %0d level rises, %0d drops, ",
              "%0d current trips, %0d floor raises"},
             checks, crossings_seen, level_rises_seen, level_drops_seen, cur_trips_seen,
             floor_raises_seen);
    floor_needed = test_name inside {"warn", "random", "all"};
    lat_unit_pkg::finish_test(errors, "", checks > 0 && crossings_seen + cur_trips_seen > 0 &&
                              (floor_raises_seen > 0 || !floor_needed));
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
