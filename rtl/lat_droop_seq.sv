// Droop response sequencer
module lat_droop_seq
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings of this cycle, with the fields of other units waived
    /* verilator lint_off UNUSEDSIGNAL */
    input drp_cfg_t  i_drp_cfg,
    input ct_cfg_t   i_ct_cfg,
    input warn_cfg_t i_warn_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Front end, two cycles after the sample
    input logic       [NCLUSTER-1:0] i_cross,
    input logic       [NCLUSTER-1:0] i_tripped,
    input thr_level_t [NCLUSTER-1:0] i_severity,

    // Rail-current limiter
    input logic [NRAIL-1:0] i_cur_trip,
    input logic [NRAIL-1:0] i_cur_hold,

    // Early warning flags, three cycles after the sample
    input logic [NCLUSTER-1:0] i_warn,

    // Group levels to the throttle tree
    output thr_lane_t o_level
);

  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;
  localparam int DWELL_W = $bits(dwell_t);
  localparam int LEVEL_MAX = (1 << $bits(thr_level_t)) - 1;

  typedef logic [LEVEL_MAX:1] level_therm_t;

  // Scope of the sample now at the sequencer inputs
  logic                      scope_d1_r;
  logic                      scope_d2_r;

  // Settings used in this cycle
  dwell_t                    dwell_eff;
  level_therm_t              cur_therm;
  level_therm_t              warn_therm;

  // Channel state
  thr_level_t   [NGROUP-1:0] level_r;
  thr_level_t   [NGROUP-1:0] level_nxt;
  dwell_t       [NGROUP-1:0] count_r;
  dwell_t       [NGROUP-1:0] count_nxt;

  // Channel decisions
  logic         [NGROUP-1:0] trip;
  logic         [NGROUP-1:0] escalate;
  logic         [NGROUP-1:0] hold;
  logic         [NGROUP-1:0] step_down;
  logic         [NGROUP-1:0] floor_raise;
  logic         [NGROUP-1:0] at_floor;
  level_therm_t [NGROUP-1:0] floor_therm;
  thr_level_t   [NGROUP-1:0] target;

  // Expand a level to a thermometer code, bit j set when the level is at least j
  function automatic level_therm_t to_therm(thr_level_t level);
    level_therm_t therm;
    for (int j = 1; j <= LEVEL_MAX; j++) begin
      therm[j] = level >= thr_level_t'(j);
    end
    return therm;
  endfunction

  // Find the level of a thermometer code
  function automatic thr_level_t from_therm(level_therm_t therm);
    thr_level_t level;
    level = '0;
    for (int j = 1; j <= LEVEL_MAX; j++) begin
      if (therm[j]) begin
        level = thr_level_t'(j);
      end
    end
    return level;
  endfunction

  // Delay the scope to stay with its sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scope_d1_r <= 1'b0;
      scope_d2_r <= 1'b0;
    end else begin
      scope_d1_r <= i_drp_cfg.scope_group;
      scope_d2_r <= scope_d1_r;
    end
  end

  // Take a zero dwell as one cycle
  assign dwell_eff = (i_drp_cfg.release_dwell == '0) ? dwell_t'(1) : i_drp_cfg.release_dwell;
  assign cur_therm = to_therm(i_ct_cfg.cur_level);
  assign warn_therm = to_therm(i_warn_cfg.level);

  for (genvar g = 0; g < NGROUP; g++) begin : g_channel
    logic         [NCLUSTER-1:0] in_scope;
    logic         [NCLUSTER-1:0] warn_scope;
    level_therm_t                sev_therm;
    level_therm_t                level_therm;
    logic         [   DWELL_W:0] count_inc;

    // Select the clusters of this group
    always_comb begin
      for (int k = 0; k < NCLUSTER; k++) begin
        in_scope[k] = !scope_d2_r || (k >= g * CLUSTERS_PER_GROUP &&
            k < (g + 1) * CLUSTERS_PER_GROUP);
      end
    end

    // Select the warning clusters with the scope of this cycle, which is not delayed
    always_comb begin
      for (int k = 0; k < NCLUSTER; k++) begin
        warn_scope[k] = !i_warn_cfg.scope_group || (k >= g * CLUSTERS_PER_GROUP &&
            k < (g + 1) * CLUSTERS_PER_GROUP);
      end
    end

    // Form the warning floor
    assign floor_therm[g] = |(i_warn & warn_scope) ? warn_therm : '0;
    assign floor_raise[g] = (floor_therm[g] & ~level_therm) != '0;
    assign at_floor[g] = (level_therm & ~floor_therm[g]) == '0;

    // Merge the severities of in-scope tripped clusters
    always_comb begin
      sev_therm = '0;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (in_scope[k] && i_tripped[k]) begin
          sev_therm = sev_therm | to_therm(i_severity[k]);
        end
      end
    end

    // Form trip, escalation and hold
    assign level_therm = to_therm(level_r[g]);
    assign trip[g] = |(i_cross & in_scope) || i_cur_trip[g];
    assign escalate[g] = (sev_therm & ~level_therm) != '0;
    assign hold[g] = |(i_tripped & in_scope) || i_cur_hold[g];
    assign target[g] = from_therm(level_therm | sev_therm | floor_therm[g] |
        (i_cur_trip[g] ? cur_therm : '0));

    // Count release cycles at the current level, restarting on a trip or hold
    assign count_inc = {1'b0, count_r[g]} + 1'b1;
    assign step_down[g] = count_inc >= {1'b0, dwell_eff};

    always_comb begin
      level_nxt[g] = level_r[g];
      count_nxt[g] = '0;
      if (trip[g] || escalate[g] || floor_raise[g]) begin
        level_nxt[g] = target[g];
      end else if (!hold[g] && !at_floor[g]) begin
        if (step_down[g]) begin
          level_nxt[g] = level_r[g] - 1'b1;
        end else begin
          count_nxt[g] = count_inc[DWELL_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
      count_r <= '0;
    end else begin
      level_r <= level_nxt;
      count_r <= count_nxt;
    end
  end

  assign o_level = level_r;

`ifndef SYNTHESIS
  // Ramp checks against a history of each output
  for (genvar g = 0; g < NGROUP; g++) begin : g_ramp_check
    logic                      history_r;
    thr_level_t                prev_r;
    logic       [   DWELL_W:0] run_r;
    dwell_t                    dwell_prev_r;
    logic                      raise_prev_r;
    thr_level_t                bound_prev_r;
    thr_level_t                floor_prev_r;
    logic                      release_prev_r;
    dwell_t                    count_prev_r;
    logic       [NCLUSTER-1:0] scope_mask;
    thr_level_t                sev_max;
    thr_level_t                floor;
    thr_level_t                bound;
    logic                      raise;
    logic                      held;

    // Restate what may raise the level and how far
    always_comb begin
      sev_max = '0;
      floor   = '0;
      raise   = i_cur_trip[g];
      held    = i_cur_hold[g];
      for (int k = 0; k < NCLUSTER; k++) begin
        scope_mask[k] = !scope_d2_r || (k / CLUSTERS_PER_GROUP == g);
        if (scope_mask[k] && i_cross[k]) begin
          raise = 1'b1;
        end
        if (scope_mask[k] && i_tripped[k]) begin
          held = 1'b1;
        end
        if (scope_mask[k] && i_tripped[k] && i_severity[k] > sev_max) begin
          sev_max = i_severity[k];
        end
        if (i_warn[k] && (!i_warn_cfg.scope_group || k / CLUSTERS_PER_GROUP == g)) begin
          floor = i_warn_cfg.level;
        end
      end
      if (sev_max > o_level[g] || floor > o_level[g]) begin
        raise = 1'b1;
      end
      bound = (floor > sev_max) ? floor : sev_max;
      if (i_cur_trip[g] && i_ct_cfg.cur_level > bound) begin
        bound = i_ct_cfg.cur_level;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        history_r    <= 1'b0;
        prev_r       <= '0;
        run_r        <= '0;
        dwell_prev_r <= '0;
        raise_prev_r <= 1'b0;
        bound_prev_r <= '0;
        floor_prev_r <= '0;
        release_prev_r <= 1'b0;
        count_prev_r <= '0;
      end else begin
        history_r    <= 1'b1;
        prev_r       <= o_level[g];
        dwell_prev_r <= dwell_eff;
        raise_prev_r <= raise;
        bound_prev_r <= bound;
        floor_prev_r <= floor;
        release_prev_r <= o_level[g] > floor && !raise && !held;
        count_prev_r <= count_r[g];
        if (o_level[g] != prev_r || !history_r) begin
          run_r <= (DWELL_W + 1)'(1);
        end else if (run_r != '1) begin
          run_r <= run_r + 1'b1;
        end
      end
    end

    a_no_skip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      history_r |-> ({1'b0, o_level[g]} + 4'd1 >= {1'b0, prev_r}));

    a_drop_after_dwell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (history_r && o_level[g] < prev_r) |-> (run_r >= {1'b0, dwell_prev_r}));

    a_rise_on_trip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (history_r && o_level[g] > prev_r) |-> raise_prev_r);

    a_rise_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (history_r && o_level[g] > prev_r) |-> (o_level[g] <= bound_prev_r));

    a_floor_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      history_r |-> (o_level[g] >= floor_prev_r));

    // A release cycle above the floor either counts on or steps down
    a_floor_keeps_dwell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_prev_r |-> ({1'b0, o_level[g]} + 4'd1 == {1'b0, prev_r}) ||
        (count_r[g] == count_prev_r + 1'b1));
  end
`endif

endmodule
