// Guardband unit testbench
`include "lat_unit_tb.svh"

module tb_guardband;
  import lat_cfg_pkg::*;
  import lat_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int CLUSTER_CORES = NCORE / NCLUSTER;

  // Clock, reset and stimulus
  logic                                     clk;
  logic                                     rst_n;
  gb_cfg_t                                  cfg;
  logic                                     epoch_start;
  logic                      [NCLUSTER-1:0] drp_cross;
  logic                      [NCLUSTER-1:0] tripped;
  thr_level_t                [NCLUSTER-1:0] severity;

  // Design outputs
  gb_level_t                 [NCLUSTER-1:0] level;
  gb_level_t                 [      NV-1:0] dom_level;
  gb_count_t                 [NCLUSTER-1:0] count;
  gb_calm_t                  [NCLUSTER-1:0] calm;
  logic                      [NCLUSTER-1:0] severe;
  logic                      [         8:0] period_left;
  logic                      [NCLUSTER-1:0] raise_evt;
  logic                      [NCLUSTER-1:0] lower_evt;
  logic                                     max_evt;

  // Epoch boundaries from the bench's own phase count, which restarts at reset like the timebase
  int                                       epoch_len;
  int                                       phase_r;

  // Reference state, as visible in the current cycle
  bit                                       m_live;
  int                                       m_level                [NCLUSTER];
  int                                       m_count                [NCLUSTER];
  int                                       m_calm                 [NCLUSTER];
  bit                                       m_severe               [NCLUSTER];
  bit                                       m_raised               [NCLUSTER];
  int                                       m_period_left;
  bit                                       m_raise_evt            [NCLUSTER];
  bit                                       m_lower_evt            [NCLUSTER];
  bit                                       m_max_evt;
  bit                                       m_enable;
  int                                       m_severe_set;

  // Bookkeeping
  longint                                   cycle;
  int                                       errors;
  int                                       checks;
  string                                    test_name;
  int unsigned                              seed;

  // Cases the model met
  int                                       boundaries_seen;
  int                                       count_raises_seen;
  int                                       severe_raises_seen;
  int                                       max_raises_seen;
  int                                       lowers_seen;
  int                                       calm_steps_seen;
  int                                       calm_clears_seen;
  int                                       period_ends_seen;
  int                                       period_end_raises_seen;
  int                                       disabled_seen;
  int                                       disables_seen;
  int                                       clamped_up_seen;
  int                                       clamped_down_seen;
  int                                       inverted_limits_seen;
  int                                       saturated_seen;
  int                                       boundary_flags_seen;
  int                                       dropped_flags_seen;
  int                                       resets_seen;

  lat_unit_pkg::keyed_stream                stimulus = new();

  lat_guardband u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_epoch_start(epoch_start),
      .i_cross      (drp_cross),
      .i_tripped    (tripped),
      .i_severity   (severity),
      .o_level      (level),
      .o_dom_level  (dom_level),
      .o_count      (count),
      .o_calm       (calm),
      .o_severe     (severe),
      .o_period_left(period_left),
      .o_raise_evt  (raise_evt),
      .o_lower_evt  (lower_evt),
      .o_max_evt    (max_evt)
  );

  lat_unit_clock #(.HALF_PERIOD_PS(HALF_PERIOD)) u_clock (.o_clk(clk));

  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(WATCHDOG_CYCLES),
      .o_cycle()
  );

  // Count cycles from reset, cycle 0 is the first with reset high
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Step the phase, boundary at phase 0
  always @(posedge clk) begin
    if (!rst_n || phase_r + 1 >= epoch_len) phase_r <= 0;
    else phase_r <= phase_r + 1;
  end

  assign epoch_start = phase_r == 0;

  // Reference model

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  task automatic model_reset();
    m_live = 1'b1;
    m_period_left = 0;
    m_max_evt = 1'b0;
    m_enable = 1'b0;
    m_severe_set = 0;
    for (int k = 0; k < NCLUSTER; k++) begin
      m_level[k] = 0;
      m_count[k] = 0;
      m_calm[k] = 0;
      m_severe[k] = 1'b0;
      m_raised[k] = 1'b0;
      m_raise_evt[k] = 1'b0;
      m_lower_evt[k] = 1'b0;
    end
  endtask

  // Add this cycle's crossings and severe trips, with the enable and severity rule in force
  task automatic model_flags(bit enable, int severe_set);
    for (int k = 0; k < NCLUSTER; k++) begin
      if (!enable) begin
        m_count[k]  = 0;
        m_severe[k] = 1'b0;
      end else begin
        if (drp_cross[k]) m_count[k] = min2(255, m_count[k] + 1);
        if (severe_set != 0 && tripped[k] && int'(severity[k]) >= severe_set) m_severe[k] = 1'b1;
        if (m_count[k] == 255) saturated_seen++;
      end
    end
  endtask

  // Decide every cluster at a boundary with the settings written in its cycle
  task automatic model_boundary();
    int period;
    int lo;
    int hi;
    int old;
    int want;
    int next_calm;
    bit period_end;
    bit raise;
    bit lower;
    bit any_raise;

    boundaries_seen++;
    hi = int'(cfg.max_level);
    lo = min2(int'(cfg.min_level), hi);
    if (cfg.min_level > cfg.max_level) inverted_limits_seen++;
    if (!cfg.enable) begin
      if (m_enable) disables_seen++;
      disabled_seen++;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (drp_cross[k] || tripped[k]) dropped_flags_seen++;
        m_level[k]  = hi;
        m_count[k]  = 0;
        m_severe[k] = 1'b0;
        m_calm[k]   = 0;
        m_raised[k] = 1'b0;
      end
      m_period_left = 0;
      return;
    end

    period = (cfg.period == 0) ? 256 : int'(cfg.period);
    period_end = m_period_left == 1;
    m_period_left = (m_period_left <= 1) ? period : m_period_left - 1;
    if (period_end) period_ends_seen++;
    any_raise = 1'b0;

    for (int k = 0; k < NCLUSTER; k++) begin
      old   = m_level[k];
      want  = old;
      lower = 1'b0;
      raise = m_severe[k] || m_count[k] >= int'(cfg.high);
      if (raise) begin
        any_raise = 1'b1;
        if (m_severe[k]) severe_raises_seen++;
        else count_raises_seen++;
        if (old >= hi) begin
          m_max_evt = 1'b1;
          max_raises_seen++;
        end
        want = m_severe[k] ? hi : ((old >= hi) ? old : old + 1);
        m_count[k] = 0;
        m_severe[k] = 1'b0;
        m_calm[k] = 0;
        m_raised[k] = !period_end;
      end else if (period_end) begin
        if (!m_raised[k] && m_count[k] <= int'(cfg.low)) begin
          next_calm = min2(15, m_calm[k] + 1);
          calm_steps_seen++;
          if (next_calm >= int'(cfg.calm)) begin
            want = max2(old - 1, 0);
            m_calm[k] = 0;
            lower = 1'b1;
          end else begin
            m_calm[k] = next_calm;
          end
        end else begin
          if (m_calm[k] != 0) calm_clears_seen++;
          m_calm[k] = 0;
        end
        m_count[k]  = 0;
        m_severe[k] = 1'b0;
        m_raised[k] = 1'b0;
      end
      m_level[k] = min2(max2(want, lo), hi);
      if (m_level[k] > want) clamped_up_seen++;
      if (m_level[k] < want) clamped_down_seen++;
      m_raise_evt[k] = raise && m_level[k] > old;
      m_lower_evt[k] = lower && m_level[k] < old;
      if (m_lower_evt[k]) lowers_seen++;
      if (drp_cross[k] || tripped[k]) boundary_flags_seen++;
    end
    if (period_end && any_raise) period_end_raises_seen++;
    model_flags(1'b1, int'(cfg.severe));
  endtask

  // Advance the model over one clock edge with the inputs of the ending cycle
  task automatic model_step();
    m_max_evt = 1'b0;
    for (int k = 0; k < NCLUSTER; k++) begin
      m_raise_evt[k] = 1'b0;
      m_lower_evt[k] = 1'b0;
    end
    if (epoch_start) begin
      model_boundary();
      m_enable = cfg.enable;
      m_severe_set = int'(cfg.severe);
    end else begin
      model_flags(m_enable, m_severe_set);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else if (m_live) model_step();
  end

  // Compare every output with the model in the middle of every cycle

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

  function automatic int domain_level(int d);
    int result;
    result = 0;
    for (int k = 0; k < NCLUSTER; k++) begin
      for (int c = CLUSTER_CORES * k; c < CLUSTER_CORES * (k + 1); c++) begin
        if (c / CORES_PER_V == d) result = max2(result, m_level[k]);
      end
    end
    return result;
  endfunction

  always @(negedge clk) begin
    if (m_live) begin
      expect_equal("o_period_left", 0, period_left, m_period_left);
      expect_equal("o_max_evt", 0, max_evt, m_max_evt);
      for (int k = 0; k < NCLUSTER; k++) begin
        expect_equal("o_level", k, level[k], m_level[k]);
        expect_equal("o_count", k, count[k], m_count[k]);
        expect_equal("o_calm", k, calm[k], m_calm[k]);
        expect_equal("o_severe", k, severe[k], m_severe[k]);
        expect_equal("o_raise_evt", k, raise_evt[k], m_raise_evt[k]);
        expect_equal("o_lower_evt", k, lower_evt[k], m_lower_evt[k]);
      end
      for (int d = 0; d < NV; d++) expect_equal("o_dom_level", d, dom_level[d], domain_level(d));
    end
  end

  // Stimulus helpers

  task automatic next_cycle(int count_cycles = 1);
    repeat (count_cycles) @(posedge clk);
    #1;
  endtask

  task automatic require(logic condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("TEST FAILED: cycle %0d %s", cycle, what);
    end
  endtask

  task automatic quiet_inputs();
    drp_cross = '0;
    tripped   = '0;
    severity  = '0;
  endtask

  // Register reset values
  task automatic set_reset_cfg();
    cfg.enable = 1'b0;
    cfg.period = 8'd16;
    cfg.high = 8'd4;
    cfg.low = 8'd0;
    cfg.calm = 4'd4;
    cfg.severe = 3'd0;
    cfg.min_level = 2'd0;
    cfg.max_level = 2'd0;
  endtask

  // Adaptation on, full range, short periods
  task automatic set_active_cfg(int period = 2);
    set_reset_cfg();
    cfg.enable = 1'b1;
    cfg.period = 8'(period);
    cfg.high = 8'd3;
    cfg.low = 8'd0;
    cfg.calm = 4'd2;
    cfg.severe = 3'd5;
    cfg.max_level = 2'd3;
  endtask

  task automatic apply_reset(int cycles = 3);
    rst_n = 1'b0;
    next_cycle(cycles);
    rst_n = 1'b1;
    resets_seen++;
  endtask

  // Run to the next boundary cycle, or stay in this one
  task automatic to_boundary();
    while (!epoch_start) next_cycle();
  endtask

  // Run past this boundary to the next one
  task automatic next_boundary();
    next_cycle();
    to_boundary();
  endtask

  // Run to the next boundary whose period count stands at a value
  task automatic to_left(int value);
    next_boundary();
    while (period_left != 9'(value)) next_boundary();
  endtask

  // Run to the next boundary that ends a period
  task automatic to_period_end();
    next_boundary();
    while (period_left != 9'd1) next_boundary();
  endtask

  // Drive n crossings of cluster k in the cycles after this one, none on a boundary
  task automatic crossings(int k, int n);
    while (n > 0) begin
      next_cycle();
      if (!epoch_start) begin
        drp_cross[k] = 1'b1;
        n--;
      end
      next_cycle();
      drp_cross[k] = 1'b0;
    end
  endtask

  // Drive one tripped cycle of cluster k at a severity
  task automatic trip_once(int k, int level_code);
    tripped[k]  = 1'b1;
    severity[k] = thr_level_t'(level_code);
    next_cycle();
    tripped[k]  = 1'b0;
    severity[k] = '0;
  endtask

  task automatic expect_level(int k, int expected, string what);
    require(int'(level[k]) == expected, $sformatf(
            "%s: cluster %0d level %0d, expected %0d", what, k, level[k], expected));
  endtask

  // Directed tests, each from a reset with a bench epoch of 8 cycles

  task automatic start_directed(string what, int period = 2);
    $display("%s", what);
    epoch_len = 8;
    quiet_inputs();
    set_reset_cfg();
    apply_reset();
    set_active_cfg(period);
    next_boundary();
  endtask

  // Count rule: a count at GB_HIGH raises by one up to GB_MAX, then the max event
  task automatic test_raise();
    start_directed(
        "raise: counts at GB_HIGH step cluster 2 from 0 to 3, then a raise at the maximum", 200);
    for (int step = 1; step <= 4; step++) begin
      crossings(2, 3);
      to_boundary();
      next_cycle();
      expect_level(2, (step > 3) ? 3 : step, "raise");
      require(raise_evt[2] == (step <= 3) && max_evt == (step > 3), $sformatf(
              "raise: step %0d pulses raise %0b max %0b", step, raise_evt[2], max_evt));
      require(count[2] == '0, "raise: a raise clears the count");
    end
    crossings(2, 2);
    next_boundary();
    next_cycle();
    expect_level(2, 3, "raise: two crossings stay below GB_HIGH");
    require(count[2] == 8'd2, "raise: the count carries on without a period end");
  endtask

  // Severe rule: any tripped cycle at or above GB_SEVERE takes the cluster to GB_MAX
  task automatic test_severe();
    start_directed("severe: deepening trip, threshold edge, rule off", 200);
    next_cycle();
    trip_once(4, 4);
    trip_once(4, 6);
    next_boundary();
    next_cycle();
    expect_level(4, 3, "severe: a severity past GB_SEVERE after a shallow one");
    require(raise_evt[4] && !max_evt, "severe: raise pulse without the max event");

    trip_once(5, 4);
    next_boundary();
    next_cycle();
    expect_level(5, 0, "severe: a severity one below GB_SEVERE");
    trip_once(5, 5);
    next_boundary();
    next_cycle();
    expect_level(5, 3, "severe: a severity equal to GB_SEVERE");

    trip_once(4, 7);
    next_boundary();
    next_cycle();
    require(max_evt, "severe: a severe raise at GB_MAX sets the max event");

    cfg.severe = 3'd0;
    next_boundary();
    next_cycle();
    trip_once(6, 7);
    next_boundary();
    next_cycle();
    expect_level(6, 0, "severe: GB_SEVERE 0 turns the rule off");
    severity[6] = 3'd7;
    next_cycle();
    require(!severe[6], "severe: an untripped severity sets no flag");
    severity[6] = '0;
  endtask

  // Lower rule: GB_CALM calm periods lower by one, a busy period or a raise clears the calm count
  task automatic test_lower();
    start_directed("lower: calm periods, a busy period, a raise in the period, GB_MIN", 2);
    cfg.high = 8'd200;
    cfg.low = 8'd1;
    cfg.calm = 4'd3;
    cfg.severe = 3'd1;
    trip_once(7, 1);
    next_boundary();
    next_cycle();
    expect_level(7, 3, "lower: start at 3");

    // A busy period clears the calm count whatever the raise left
    crossings(7, 2);
    to_period_end();
    next_cycle();
    require(calm[7] == '0, "lower: a busy period leaves no calm count");

    // One crossing per period is at GB_LOW, so it is calm
    for (int period = 0; period < 3; period++) begin
      crossings(7, 1);
      to_period_end();
    end
    next_cycle();
    expect_level(7, 2, "lower: three calm periods lower by one");
    require(calm[7] == '0 && lower_evt[7], "lower: the calm count clears at the lowering");

    // Two calm periods, a busy one, then two calm ones keep the level
    for (int period = 0; period < 5; period++) begin
      if (period == 2) crossings(7, 2);
      to_period_end();
    end
    next_cycle();
    expect_level(7, 2, "lower: a busy period restarts the calm count");
    require(calm[7] == 4'd2, "lower: two calm periods after the busy one");

    // A raise at a boundary inside the period makes it not calm
    cfg.high = 8'd3;
    crossings(7, 2);
    to_period_end();
    crossings(7, 3);
    next_boundary();
    next_cycle();
    expect_level(7, 3, "lower: raise inside the period");
    to_period_end();
    next_cycle();
    require(calm[7] == '0 && level[7] == 2'd3, "lower: the raised period is not calm");

    // GB_MIN holds the level
    cfg.min_level = 2'd2;
    cfg.calm = 4'd1;
    repeat (6) next_boundary();
    next_cycle();
    expect_level(7, 2, "lower: not below GB_MIN");
    cfg.calm = 4'd0;
    cfg.min_level = 2'd0;
    to_period_end();
    next_cycle();
    expect_level(7, 1, "lower: GB_CALM 0 lowers at each calm period end");
  endtask

  // Limits and the enable rule
  task automatic test_limits();
    start_directed("limits: GB_MIN above GB_MAX, raised minimum, lowered maximum, enable off", 200);
    cfg.min_level = 2'd2;
    next_boundary();
    next_cycle();
    for (int k = 0; k < NCLUSTER; k++) expect_level(k, 2, "limits: GB_MIN moves every level up");
    require(raise_evt == '0, "limits: a limit move is no raise");
    cfg.max_level = 2'd1;
    next_boundary();
    next_cycle();
    for (int k = 0; k < NCLUSTER; k++)
      expect_level(k, 1, "limits: GB_MIN above GB_MAX gives GB_MAX");
    require(lower_evt == '0, "limits: a limit move is no lowering");
    crossings(3, 3);
    next_boundary();
    next_cycle();
    expect_level(3, 1, "limits: a count raise at GB_MAX holds");
    require(max_evt && !raise_evt[3], "limits: max event without a raise pulse");

    // Enable off takes every level to GB_MAX at the next boundary and holds the counts clear
    cfg.max_level = 2'd3;
    cfg.min_level = 2'd0;
    next_boundary();
    next_cycle();
    cfg.enable = 1'b0;
    crossings(3, 2);
    require(count[3] == 8'd2 && period_left != '0, "limits: counting before the boundary");
    to_boundary();
    drp_cross[3] = 1'b1;
    tripped[3]   = 1'b1;
    severity[3]  = 3'd7;
    next_cycle();
    quiet_inputs();
    for (int k = 0; k < NCLUSTER; k++) expect_level(k, 3, "limits: enable off gives GB_MAX");
    require(count[3] == '0 && !severe[3] && period_left == '0,
            "limits: a crossing in the disabling boundary is not counted");
    crossings(3, 4);
    require(count[3] == '0, "limits: no counting while disabled");
    cfg.max_level = 2'd1;
    next_boundary();
    next_cycle();
    expect_level(3, 1, "limits: GB_MAX with the adaptation off is a fixed guardband");
  endtask

  // A crossing in the boundary cycle counts toward the next decision
  task automatic test_boundary_flags();
    start_directed("boundary_flags: crossings and trips in the boundary cycle", 200);
    crossings(8, 2);
    to_boundary();
    drp_cross[8] = 1'b1;
    next_cycle();
    drp_cross[8] = 1'b0;
    expect_level(8, 0, "boundary_flags: the boundary crossing is not in this decision");
    require(count[8] == 8'd3, "boundary_flags: it counts after the decision");
    next_boundary();
    next_cycle();
    expect_level(8, 1, "boundary_flags: the next decision takes it");

    // A raise clears the count, and the boundary crossing starts the next one
    crossings(8, 3);
    to_boundary();
    drp_cross[8] = 1'b1;
    tripped[9]   = 1'b1;
    severity[9]  = 3'd7;
    next_cycle();
    quiet_inputs();
    expect_level(8, 2, "boundary_flags: raise from the count before the boundary");
    require(count[8] == 8'd1, "boundary_flags: the count restarts at the boundary crossing");
    require(severe[9] && level[9] == 2'd0,
            "boundary_flags: a boundary trip waits for the next decision");
    next_boundary();
    next_cycle();
    expect_level(9, 3, "boundary_flags: severe trip of the boundary cycle");
  endtask

  // A period end and a raise at the same boundary start the next period clean
  task automatic test_period_raise();
    start_directed("period_raise: raise at a period end, period 1 and 256", 3);
    cfg.calm = 4'd1;
    to_period_end();
    to_left(2);
    crossings(10, 3);
    next_boundary();
    require(period_left == 9'd1, "period_raise: the raise boundary is a period end");
    next_cycle();
    expect_level(10, 1, "period_raise: raise at the period end");
    require(period_left == 9'd3 && calm[10] == '0, "period_raise: period reloaded");
    next_boundary();
    next_cycle();
    expect_level(10, 1, "period_raise: not yet at the period end");
    to_period_end();
    next_cycle();
    expect_level(10, 0, "period_raise: the period after the raise is calm");

    // A raise inside a period leaves its end not calm
    to_left(3);
    crossings(10, 3);
    next_boundary();
    next_cycle();
    expect_level(10, 1, "period_raise: raise at the first boundary of a period");
    to_period_end();
    next_cycle();
    expect_level(10, 1, "period_raise: the raised period is not calm");
    to_period_end();
    next_cycle();
    expect_level(10, 0, "period_raise: the next period is calm");

    // Period 1 makes every boundary a period end
    cfg.period = 8'd1;
    to_period_end();
    next_cycle();
    require(period_left == 9'd1, "period_raise: period 1");
    crossings(11, 3);
    next_boundary();
    next_cycle();
    expect_level(11, 1, "period_raise: raise with period 1");
    next_boundary();
    next_cycle();
    expect_level(11, 0, "period_raise: lowered at the next boundary with period 1");

    // Written 0 is 256 epochs
    cfg.period = 8'd0;
    next_boundary();
    next_cycle();
    require(period_left == 9'd256, $sformatf(
            "period_raise: period 0 loads 256, seen %0d", period_left));
    epoch_len = 2;
    for (int n = 0; n < 255; n++) next_boundary();
    next_cycle();
    require(period_left == 9'd1, "period_raise: 255 boundaries later the period is at its end");
    next_boundary();
    next_cycle();
    require(period_left == 9'd256,
            "period_raise: the 256th boundary ends the period and reloads it");
    epoch_len = 8;
  endtask

  // Writes of every setting in the boundary cycle and in the cycle before it
  task automatic test_setting_writes();
    gb_cfg_t written;
    start_directed(
        "setting_writes: each setting written in the boundary cycle and the cycle before", 2);
    for (int field = 0; field < 8; field++) begin
      for (int place = 0; place < 2; place++) begin
        crossings(field % NCLUSTER, 3);
        tripped[12]  = 1'b1;
        severity[12] = 3'd4;
        if (place == 0) to_boundary();
        else while (phase_r != epoch_len - 1) next_cycle();
        written = cfg;
        case (field)
          0: written.enable = !cfg.enable;
          1: written.period = cfg.period == 8'd2 ? 8'd1 : 8'd2;
          2: written.high = cfg.high == 8'd3 ? 8'd1 : 8'd3;
          3: written.low = cfg.low == 8'd0 ? 8'd5 : 8'd0;
          4: written.calm = cfg.calm == 4'd2 ? 4'd1 : 4'd2;
          5: written.severe = cfg.severe == 3'd5 ? 3'd4 : 3'd5;
          6: written.min_level = cfg.min_level == 2'd0 ? 2'd1 : 2'd0;
          default: written.max_level = cfg.max_level == 2'd3 ? 2'd2 : 2'd3;
        endcase
        cfg = written;
        next_cycle();
        quiet_inputs();
        next_boundary();
        next_cycle();
        if (!cfg.enable) begin
          cfg.enable = 1'b1;
          next_boundary();
          next_cycle();
        end
      end
    end
  endtask

  // Counts saturate at 255, and the severe flag stays set
  task automatic test_saturate();
    start_directed("saturate: 300 crossings in one epoch", 200);
    cfg.high  = 8'd255;
    epoch_len = 700;
    next_boundary();
    next_cycle();
    drp_cross[13] = 1'b1;
    repeat (300) next_cycle();
    drp_cross[13] = 1'b0;
    require(count[13] == 8'd255, "saturate: the count holds at 255");
    next_boundary();
    next_cycle();
    expect_level(13, 1, "saturate: a saturated count at GB_HIGH 255 raises");
    epoch_len = 8;
  endtask

  // Reset in mid-period and in a boundary cycle
  task automatic test_reset();
    start_directed("reset: in mid-period and in the boundary cycle", 4);
    crossings(14, 3);
    next_boundary();
    crossings(14, 2);
    require(period_left > 9'd1, "reset: in mid-period");
    apply_reset(2);
    require(level == '0 && count == '0 && period_left == '0, "reset: every state clear");
    next_cycle();
    require(period_left == 9'd4, "reset: cycle 0 is the first boundary and loads the period");
    crossings(14, 3);
    to_boundary();
    drp_cross[14] = 1'b1;
    apply_reset(1);
    quiet_inputs();
    require(level[14] == 2'd0 && count[14] == '0,
            "reset: a reset in the boundary cycle drops its decision");
    next_cycle();
    require(count[14] == '0 && period_left == 9'd4,
            "reset: the boundary crossing is dropped with it");
  endtask

  // Random settings, flags, epoch lengths and resets against the model

  int cross_rate[NCLUSTER];
  int trip_rate [NCLUSTER];

  task automatic random_cfg_field();
    int pick;
    pick = stimulus.draw_range(0, 11);
    case (pick)
      0: cfg.enable = stimulus.draw_range(0, 5) != 0;
      1:
      cfg.period = 8'(stimulus.draw_range(0, 7) == 0 ? stimulus.draw_range(0, 255) :
                      stimulus.draw_range(0, 4));
      2:
      cfg.high = 8'(stimulus.draw_range(0, 9) == 0 ? stimulus.draw_range(0, 255) :
                    stimulus.draw_range(0, 8));
      3: cfg.low = 8'(stimulus.draw_range(0, 3));
      4: cfg.calm = 4'(stimulus.draw_range(0, 15));
      5: cfg.severe = 3'(stimulus.draw_range(0, 7));
      6: cfg.min_level = 2'(stimulus.draw_range(0, 3));
      7: cfg.max_level = 2'(stimulus.draw_range(0, 3));
      8:
      epoch_len = stimulus.draw_range(0, 9) == 0 ? stimulus.draw_range(1, 3) :
          stimulus.draw_range(4, 24);
      9: begin
        // Let one cluster saturate its count over a long period
        cfg.high = 8'd255;
        cfg.period = 8'd0;
        cross_rate[stimulus.draw_range(0, NCLUSTER-1)] = 90;
      end
      default: begin
        for (int k = 0; k < NCLUSTER; k++) begin
          cross_rate[k] = stimulus.draw_range(0, 3) == 0 ? stimulus.draw_range(0, 40) :
              stimulus.draw_range(0, 4);
          trip_rate[k] = stimulus.draw_range(0, 2) == 0 ? stimulus.draw_range(0, 20) : 0;
        end
      end
    endcase
  endtask

  task automatic random_cycle();
    for (int k = 0; k < NCLUSTER; k++) begin
      drp_cross[k] = stimulus.draw_range(0, 99) < cross_rate[k];
      tripped[k] = stimulus.draw_range(0, 99) < trip_rate[k];
      severity[k] = tripped[k] ? thr_level_t'(stimulus.draw_range(1, 7)) :
          thr_level_t'(stimulus.draw_range(0, 1));
    end
    if (stimulus.draw_range(0, 29) == 0) random_cfg_field();
  endtask

  task automatic test_random(int cycles);
    int reset_gap;
    int run;
    $display("random: %0d cycles with seed %0d", cycles, seed);
    run = 0;
    stimulus.start(int'(seed), "random", run);
    epoch_len = 8;
    set_active_cfg(stimulus.draw_range(1, 4));
    for (int k = 0; k < NCLUSTER; k++) begin
      cross_rate[k] = stimulus.draw_range(0, 8);
      trip_rate[k]  = stimulus.draw_range(0, 3);
    end
    reset_gap = stimulus.draw_range(5000, 20000);
    for (int n = 0; n < cycles; n++) begin
      random_cycle();
      if (--reset_gap == 0) begin
        run++;
        stimulus.start(int'(seed), "random", run);
        rst_n = 1'b0;
        repeat (stimulus.draw_range(
            1, 3
        )) begin
          next_cycle();
          random_cycle();
        end
        rst_n = 1'b1;
        resets_seen++;
        reset_gap = stimulus.draw_range(5000, 20000);
      end
      next_cycle();
      if (n % 100000 == 99999) begin
        $display(
            "random: %0d cycles, %0d boundaries, %0d count raises, %0d severe raises, %0d lowers, %0d errors",
            n + 1, boundaries_seen, count_raises_seen, severe_raises_seen, lowers_seen, errors);
      end
    end
  endtask

  initial begin
    int cycles;
    bit reached;
    errors = 0;
    checks = 0;
    m_live = 1'b0;
    epoch_len = 8;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    $display("tb_guardband: test %s seed %0d", test_name, seed);

    rst_n = 1'b0;
    set_reset_cfg();
    quiet_inputs();
    apply_reset();

    if (test_name == "raise" || test_name == "all") test_raise();
    if (test_name == "severe" || test_name == "all") test_severe();
    if (test_name == "lower" || test_name == "all") test_lower();
    if (test_name == "limits" || test_name == "all") test_limits();
    if (test_name == "boundary_flags" || test_name == "all") test_boundary_flags();
    if (test_name == "period_raise" || test_name == "all") test_period_raise();
    if (test_name == "setting_writes" || test_name == "all") test_setting_writes();
    if (test_name == "saturate" || test_name == "all") test_saturate();
    if (test_name == "reset" || test_name == "all") test_reset();
    if (test_name == "random" || test_name == "all") test_random(cycles);

    next_cycle(5);
    $display(
        "tb_guardband: %0d checks, %0d boundaries, %0d count raises, %0d severe raises, %0d raises at the maximum, %0d lowers",
        checks, boundaries_seen, count_raises_seen, severe_raises_seen, max_raises_seen,
        lowers_seen);
    $display(
        "tb_guardband: %0d period ends, %0d with a raise, %0d calm steps, %0d calm clears, %0d clamped up, %0d clamped down, %0d with GB_MIN above GB_MAX",
        period_ends_seen, period_end_raises_seen, calm_steps_seen, calm_clears_seen,
        clamped_up_seen, clamped_down_seen, inverted_limits_seen);
    $display(
        "tb_guardband: %0d disabled boundaries, %0d disables, %0d saturated counts, %0d boundary flags, %0d dropped flags, %0d resets",
        disabled_seen, disables_seen, saturated_seen, boundary_flags_seen, dropped_flags_seen,
        resets_seen);

    // Each test must meet the cases it is written for
    reached = checks > 0 && boundaries_seen > 0;
    case (test_name)
      "raise": reached = reached && count_raises_seen >= 4 && max_raises_seen > 0;
      "severe": reached = reached && severe_raises_seen >= 3 && max_raises_seen > 0;
      "lower": reached = reached && lowers_seen >= 2 && calm_clears_seen > 0 && clamped_up_seen > 0;
      "limits":
      reached = reached && inverted_limits_seen > 0 && disables_seen > 0 && dropped_flags_seen > 0;
      "boundary_flags": reached = reached && boundary_flags_seen > 0 && severe_raises_seen > 0;
      "period_raise": reached = reached && period_end_raises_seen > 0 && lowers_seen >= 2;
      "setting_writes": reached = reached && disables_seen >= 2;
      "saturate": reached = reached && saturated_seen > 0;
      "reset": reached = reached && resets_seen >= 3;
      default: begin
        reached = reached && count_raises_seen > 0 && severe_raises_seen > 0 && max_raises_seen > 0
            && lowers_seen > 0 && calm_clears_seen > 0 && period_end_raises_seen > 0
            && disables_seen > 0 && clamped_up_seen > 0 && clamped_down_seen > 0
            && inverted_limits_seen > 0 && saturated_seen > 0 && boundary_flags_seen > 0
            && dropped_flags_seen > 0 && resets_seen > 1;
      end
    endcase
    lat_unit_pkg::finish_test(errors, $sformatf("%0d checks", checks), reached);
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
