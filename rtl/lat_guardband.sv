// Voltage-guardband adaptation
module lat_guardband
  import lat_cfg_pkg::*;
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings as written, and the epoch boundary
    input gb_cfg_t i_cfg,
    input logic    i_epoch_start,

    // Front-end crossings, tripped state and severities
    input logic       [NCLUSTER-1:0] i_cross,
    input logic       [NCLUSTER-1:0] i_tripped,
    input thr_level_t [NCLUSTER-1:0] i_severity,

    // Levels, period state and statistics pulses
    output gb_level_t [NCLUSTER-1:0] o_level,
    output gb_level_t [      NV-1:0] o_dom_level,
    output gb_count_t [NCLUSTER-1:0] o_count,
    output gb_calm_t  [NCLUSTER-1:0] o_calm,
    output logic      [NCLUSTER-1:0] o_severe,
    output logic      [         8:0] o_period_left,
    output logic      [NCLUSTER-1:0] o_raise_evt,
    output logic      [NCLUSTER-1:0] o_lower_evt,
    output logic                     o_max_evt
);

  localparam int CLUSTER_CORES = NCORE / NCLUSTER;
  localparam int PERIOD_W = 9;
  localparam gb_count_t COUNT_MAX = '1;

  // Register reset values, in force until the first boundary
  localparam gb_cfg_t CFG_RESET = '{
      enable: 1'b0,
      period: 8'd16,
      high: 8'd4,
      low: 8'd0,
      calm: 4'd4,
      severe: 3'd0,
      min_level: 2'd0,
      max_level: 2'd0
  };

  typedef logic [PERIOD_W-1:0] period_t;

  // Settings in force and boundary decision
  logic                           cfg_enable_r;
  thr_level_t                     cfg_severe_r;
  logic                           enable_now;
  thr_level_t                     severe_now;
  gb_level_t                      level_lo;
  gb_level_t                      level_hi;
  period_t                        period_len;
  logic                           period_end;
  period_t                        period_left_nxt;
  logic       [NCLUSTER-1:0]      severe_hit;
  logic       [NCLUSTER-1:0]      raise;
  logic       [NCLUSTER-1:0]      raise_at_max;
  logic       [NCLUSTER-1:0]      lower_rule;
  logic       [NCLUSTER-1:0]      count_clear;
  logic       [NCLUSTER-1:0][4:0] calm_step;
  gb_level_t  [NCLUSTER-1:0]      level_want;
  gb_level_t  [NCLUSTER-1:0]      level_nxt;
  gb_level_t  [      NV-1:0]      dom_level_nxt;
  gb_count_t  [NCLUSTER-1:0]      count_nxt;
  gb_calm_t   [NCLUSTER-1:0]      calm_nxt;
  logic       [NCLUSTER-1:0]      severe_nxt;
  logic       [NCLUSTER-1:0]      raised_nxt;
  logic       [NCLUSTER-1:0]      raise_evt_nxt;
  logic       [NCLUSTER-1:0]      lower_evt_nxt;

  // Cluster state
  gb_level_t  [NCLUSTER-1:0]      level_r;
  gb_level_t  [      NV-1:0]      dom_level_r;
  gb_count_t  [NCLUSTER-1:0]      count_r;
  gb_calm_t   [NCLUSTER-1:0]      calm_r;
  logic       [NCLUSTER-1:0]      severe_r;
  logic       [NCLUSTER-1:0]      raised_r;
  period_t                        period_left_r;
  logic       [NCLUSTER-1:0]      raise_evt_r;
  logic       [NCLUSTER-1:0]      lower_evt_r;
  logic                           max_evt_r;

  // Take the written settings at a boundary and the copy elsewhere
  // Only enable and the severity rule act between boundaries, so only they are kept.
  assign enable_now = i_epoch_start ? i_cfg.enable : cfg_enable_r;
  assign severe_now = i_epoch_start ? i_cfg.severe : cfg_severe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_enable_r <= CFG_RESET.enable;
      cfg_severe_r <= CFG_RESET.severe;
    end else if (i_epoch_start) begin
      cfg_enable_r <= i_cfg.enable;
      cfg_severe_r <= i_cfg.severe;
    end
  end

  // Derive the limits and the period
  assign level_hi   = i_cfg.max_level;
  assign level_lo   = (i_cfg.min_level < i_cfg.max_level) ? i_cfg.min_level : i_cfg.max_level;
  assign period_len = (i_cfg.period == '0) ? period_t'(256) : period_t'(i_cfg.period);
  assign period_end = i_epoch_start && i_cfg.enable && period_left_r == period_t'(1);

  // Count the period down at every enabled boundary
  always_comb begin
    period_left_nxt = period_left_r;
    if (i_epoch_start) begin
      if (!i_cfg.enable) begin
        period_left_nxt = '0;
      end else if (period_left_r <= period_t'(1)) begin
        period_left_nxt = period_len;
      end else begin
        period_left_nxt = period_left_r - period_t'(1);
      end
    end
  end

  // Decide raise and lower from the state flagged up to the cycle before
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      severe_hit[k] = severe_now != '0 && i_tripped[k] && i_severity[k] >= severe_now;
      raise[k] = i_epoch_start && i_cfg.enable && (severe_r[k] || count_r[k] >= i_cfg.high);
      raise_at_max[k] = raise[k] && level_r[k] >= level_hi;
      // A calm count of 14 steps to 15, which meets any GB_CALM, so the count never saturates
      calm_step[k] = {1'b0, calm_r[k]} + 5'd1;
      lower_rule[k] = period_end && !raise[k] && !raised_r[k] && count_r[k] <= i_cfg.low
          && calm_step[k] >= {1'b0, i_cfg.calm};
      count_clear[k] = !enable_now || raise[k] || period_end;
    end
  end

  // Step and clamp each level
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      level_want[k] = level_r[k];
      if (severe_r[k]) begin
        level_want[k] = level_hi;
      end else if (raise[k]) begin
        level_want[k] = (level_r[k] >= level_hi) ? level_r[k] : level_r[k] + gb_level_t'(1);
      end else if (lower_rule[k] && level_r[k] != '0) begin
        level_want[k] = level_r[k] - gb_level_t'(1);
      end

      level_nxt[k] = level_r[k];
      if (i_epoch_start) begin
        if (!i_cfg.enable || level_want[k] > level_hi) begin
          level_nxt[k] = level_hi;
        end else if (level_want[k] < level_lo) begin
          level_nxt[k] = level_lo;
        end else begin
          level_nxt[k] = level_want[k];
        end
      end

      raise_evt_nxt[k] = raise[k] && level_nxt[k] > level_r[k];
      lower_evt_nxt[k] = lower_rule[k] && level_nxt[k] < level_r[k];
    end
  end

  // Count crossings and severe trips toward the next decision
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      if (count_clear[k]) begin
        count_nxt[k]  = gb_count_t'(enable_now && i_cross[k]);
        severe_nxt[k] = enable_now && severe_hit[k];
      end else begin
        count_nxt[k] = (count_r[k] == COUNT_MAX) ? COUNT_MAX : count_r[k] + gb_count_t'(i_cross[k]);
        severe_nxt[k] = severe_r[k] || severe_hit[k];
      end
    end
  end

  // Advance the calm counts and the raised-in-period flags
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      calm_nxt[k]   = calm_r[k];
      raised_nxt[k] = raised_r[k];
      if (!enable_now || raise[k]) begin
        calm_nxt[k]   = '0;
        raised_nxt[k] = raise[k] && !period_end;
      end else if (period_end) begin
        calm_nxt[k] = (raised_r[k] || count_r[k] > i_cfg.low || lower_rule[k]) ? '0 : calm_step[k][3:0];
        raised_nxt[k] = 1'b0;
      end
    end
  end

  // Take each voltage domain at the highest level of its clusters
  always_comb begin
    for (int d = 0; d < NV; d++) begin
      dom_level_nxt[d] = '0;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (k * CLUSTER_CORES < (d + 1) * CORES_PER_V && (k + 1) * CLUSTER_CORES > d * CORES_PER_V
            && level_nxt[k] > dom_level_nxt[d]) begin
          dom_level_nxt[d] = level_nxt[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r       <= '0;
      dom_level_r   <= '0;
      count_r       <= '0;
      calm_r        <= '0;
      severe_r      <= '0;
      raised_r      <= '0;
      period_left_r <= '0;
      raise_evt_r   <= '0;
      lower_evt_r   <= '0;
      max_evt_r     <= 1'b0;
    end else begin
      level_r       <= level_nxt;
      dom_level_r   <= dom_level_nxt;
      count_r       <= count_nxt;
      calm_r        <= calm_nxt;
      severe_r      <= severe_nxt;
      raised_r      <= raised_nxt;
      period_left_r <= period_left_nxt;
      raise_evt_r   <= raise_evt_nxt;
      lower_evt_r   <= lower_evt_nxt;
      max_evt_r     <= |raise_at_max;
    end
  end

  assign o_level       = level_r;
  assign o_dom_level   = dom_level_r;
  assign o_count       = count_r;
  assign o_calm        = calm_r;
  assign o_severe      = severe_r;
  assign o_period_left = period_left_r;
  assign o_raise_evt   = raise_evt_r;
  assign o_lower_evt   = lower_evt_r;
  assign o_max_evt     = max_evt_r;

`ifndef SYNTHESIS
  // Keep the cycle before: inputs, settings and outputs
  logic                     valid_d1_r;
  logic                     boundary_d1_r;
  /* verilator lint_off UNUSEDSIGNAL */
  gb_cfg_t                  cfg_d1_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     period_end_d1_r;
  gb_level_t [NCLUSTER-1:0] level_d1_r;
  gb_count_t [NCLUSTER-1:0] count_d1_r;
  gb_calm_t  [NCLUSTER-1:0] calm_d1_r;
  logic      [NCLUSTER-1:0] severe_d1_r;
  logic      [NCLUSTER-1:0] raised_d1_r;
  gb_level_t                lo_d1;
  gb_level_t                min_in_force_r;
  gb_level_t                max_in_force_r;

  // Keep the limits in force
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_in_force_r <= CFG_RESET.min_level;
      max_in_force_r <= CFG_RESET.max_level;
    end else if (i_epoch_start) begin
      min_in_force_r <= i_cfg.min_level;
      max_in_force_r <= i_cfg.max_level;
    end
  end

  // Record the cycle before
  always_ff @(posedge i_clk) begin
    valid_d1_r      <= i_rst_n;
    boundary_d1_r   <= i_epoch_start;
    cfg_d1_r        <= i_cfg;
    period_end_d1_r <= i_epoch_start && i_cfg.enable && o_period_left == period_t'(1);
    level_d1_r      <= o_level;
    count_d1_r      <= o_count;
    calm_d1_r       <= o_calm;
    severe_d1_r     <= o_severe;
    raised_d1_r     <= raised_r;
  end

  assign lo_d1 = (cfg_d1_r.min_level < cfg_d1_r.max_level) ? cfg_d1_r.min_level : cfg_d1_r.max_level;

  a_period_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_period_left <= period_t'(256));

  a_pulses_after_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_raise_evt != '0 || o_lower_evt != '0 || o_max_evt) |-> valid_d1_r && boundary_d1_r);

  // Flops of the cycle before stand in for |=> in the generate loops, because Verilator 5.052 was
  // seen to apply an antecedent met in one iteration of a loop to another one.
  for (genvar k = 0; k < NCLUSTER; k++) begin : g_cluster_check
    logic level_rose;
    logic level_fell;
    logic count_rule;

    assign level_rose = o_level[k] > level_d1_r[k];
    assign level_fell = o_level[k] < level_d1_r[k];
    assign count_rule = count_d1_r[k] >= cfg_d1_r.high;

    a_level_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_level[k] <= max_in_force_r
      && (o_level[k] >= min_in_force_r || o_level[k] == max_in_force_r));

    a_level_at_boundary :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_d1_r && o_level[k] != level_d1_r[k] |-> boundary_d1_r);

    a_level_fall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_d1_r && level_fell |-> o_level[k] == cfg_d1_r.max_level
      || (o_level[k] + gb_level_t'(1) == level_d1_r[k] && period_end_d1_r && !severe_d1_r[k]
          && !count_rule && !raised_d1_r[k] && count_d1_r[k] <= cfg_d1_r.low
          && {1'b0, calm_d1_r[k]} + 5'd1 >= {1'b0, cfg_d1_r.calm}));

    a_level_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_d1_r && level_rose |-> (cfg_d1_r.enable && severe_d1_r[k]
          && o_level[k] == cfg_d1_r.max_level)
      || (cfg_d1_r.enable && count_rule && o_level[k] == level_d1_r[k] + gb_level_t'(1))
      || o_level[k] == lo_d1 || (!cfg_d1_r.enable && o_level[k] == cfg_d1_r.max_level));

    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_d1_r && !boundary_d1_r |-> (o_count[k] == count_d1_r[k]
          || (count_d1_r[k] != COUNT_MAX && o_count[k] == count_d1_r[k] + gb_count_t'(1))));

    a_count_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !cfg_enable_r |-> o_count[k] == '0 && !o_severe[k] && o_calm[k] == '0);
  end

  for (genvar d = 0; d < NV; d++) begin : g_domain_check
    logic above;
    logic matched;

    // Compare the domain level with each cluster it covers
    always_comb begin
      above   = 1'b0;
      matched = 1'b0;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (k * CLUSTER_CORES < (d + 1) * CORES_PER_V && (k + 1) * CLUSTER_CORES > d * CORES_PER_V) begin
          if (o_level[k] > o_dom_level[d]) above = 1'b1;
          if (o_level[k] == o_dom_level[d]) matched = 1'b1;
        end
      end
    end

    a_dom_level :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !above && matched);
  end
`endif

endmodule
