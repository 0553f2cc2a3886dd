// Droop latency proof wrapper
module lat_droop_latency_fv
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free inputs of the droop path
    input drp_code_t [NCLUSTER-1:0] i_drp_code,
    input drp_cfg_t                 i_drp_cfg,
    input ct_cfg_t                  i_ct_cfg,
    input warn_cfg_t                i_warn_cfg,
    input timebase_t                i_timebase,
    input logic      [   NRAIL-1:0] i_cur_trip,
    input logic      [   NRAIL-1:0] i_cur_hold,
    input logic      [NCLUSTER-1:0] i_warn,

    // Free inputs of the other tree lanes
    input logic                            i_epoch,
    input logic      [lat_cfg_pkg::NF-1:0] i_ps_req,
    input ps_cmd_t   [lat_cfg_pkg::NF-1:0] i_ps_cmd
);

  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;
  localparam int CORES_PER_GROUP = NCORE / NGROUP;
  localparam int SEV_FIRST = 2;
  localparam int SEV_LAST = 7;
  localparam int TREE_STAGES = 3;
  localparam int RESPONSE_DELAY = 4;

  // Bits of the written vector, DRP_THRESH(k) at bit k and DRP_SEV_DEPTH(j-2) at REG_SEV + j
  localparam int REG_FILTER = NCLUSTER;
  localparam int REG_SCOPE = NCLUSTER + 1;
  localparam int REG_DWELL = NCLUSTER + 2;
  localparam int REG_SEV = NCLUSTER + 3 - SEV_FIRST;
  localparam int REG_CUR_LEVEL = NCLUSTER + 3 + SEV_LAST - SEV_FIRST + 1;
  localparam int REG_WARN_SCOPE = REG_CUR_LEVEL + 1;
  localparam int REG_WARN_LEVEL = REG_CUR_LEVEL + 2;
  localparam int NREG = REG_WARN_LEVEL + 1;

  // Front-end results of one sample as the specification defines them
  typedef struct packed {
    logic [NCLUSTER-1:0]       crossing;
    logic [NCLUSTER-1:0]       tripped;
    thr_level_t [NCLUSTER-1:0] severity;
    logic [NCLUSTER-1:0]       filtered;
    logic                      filter;
    logic                      scope;
  } fe_result_t;

  // What the channel of one group did with one sample
  typedef struct packed {
    logic       accept;
    logic       accept_filtered;
    logic       rejected;
    logic       quiet;
    logic       warned;
    logic       scope;
    thr_level_t severity;
    thr_level_t prior_level;
  } response_t;

  // Droop path as lat_pmc wires it
  logic       [NCLUSTER-1:0] fe_cross;
  logic       [NCLUSTER-1:0] fe_tripped;
  thr_level_t [NCLUSTER-1:0] fe_severity;
  drp_code_t  [NCLUSTER-1:0] fe_evt_code;
  timebase_t                 fe_evt_time;
  thr_lane_t                 group_level;
  logic       [  lat_cfg_pkg::NF-1:0] ps_gnt;
  thr_level_t [   NCORE-1:0] core_level;
  logic       [   NCORE-1:0] core_update;
  pstate_t    [   NCORE-1:0] core_pstate;
  logic       [   NCORE-1:0] core_pstate_update;
  logic       [   NCORE-1:0] core_epoch;

  lat_droop_fe u_fe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_drp_code(i_drp_code),
      .i_cfg     (i_drp_cfg),
      .i_timebase(i_timebase),
      .o_cross   (fe_cross),
      .o_tripped (fe_tripped),
      .o_severity(fe_severity),
      .o_evt_code(fe_evt_code),
      .o_evt_time(fe_evt_time)
  );

  lat_droop_seq u_seq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_drp_cfg (i_drp_cfg),
      .i_ct_cfg  (i_ct_cfg),
      .i_warn_cfg(i_warn_cfg),
      .i_cross   (fe_cross),
      .i_tripped (fe_tripped),
      .i_severity(fe_severity),
      .i_cur_trip(i_cur_trip),
      .i_cur_hold(i_cur_hold),
      .i_warn    (i_warn),
      .o_level   (group_level)
  );

  lat_thr_tree #(
      .NREQ(lat_cfg_pkg::NF)
  ) u_tree (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_thr_level         (group_level),
      .i_epoch             (i_epoch),
      .i_ps_req            (i_ps_req),
      .i_ps_cmd            (i_ps_cmd),
      .o_ps_gnt            (ps_gnt),
      .o_core_thr_level    (core_level),
      .o_core_thr_update   (core_update),
      .o_core_pstate       (core_pstate),
      .o_core_pstate_update(core_pstate_update),
      .o_core_epoch        (core_epoch)
  );

  // Start with reset, the only use of initial values here
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Find the settings registers that changed since the last cycle
  logic     [NREG-1:0] written;
  logic                written_q;
  logic                rst_q;
  drp_cfg_t            drp_cfg_q;
  thr_level_t          cur_level_q;
  warn_cfg_t           warn_cfg_q;

  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      written[k] = i_drp_cfg.trip[k] != drp_cfg_q.trip[k] || i_drp_cfg.rearm[k] != drp_cfg_q.rearm[k];
    end
    written[REG_FILTER] = i_drp_cfg.filter_en != drp_cfg_q.filter_en;
    written[REG_SCOPE] = i_drp_cfg.scope_group != drp_cfg_q.scope_group;
    written[REG_DWELL] = i_drp_cfg.release_dwell != drp_cfg_q.release_dwell;
    for (int j = SEV_FIRST; j <= SEV_LAST; j++) begin
      written[REG_SEV+j] = i_drp_cfg.sev_depth[j] != drp_cfg_q.sev_depth[j];
    end
    written[REG_CUR_LEVEL] = i_ct_cfg.cur_level != cur_level_q;
    written[REG_WARN_SCOPE] = i_warn_cfg.scope_group != warn_cfg_q.scope_group;
    written[REG_WARN_LEVEL] = i_warn_cfg.level != warn_cfg_q.level;
  end

  always_ff @(posedge i_clk) begin
    rst_q       <= i_rst_n;
    drp_cfg_q   <= i_drp_cfg;
    cur_level_q <= i_ct_cfg.cur_level;
    warn_cfg_q  <= i_warn_cfg;
    written_q   <= rst_q && written != '0;
  end

  // Change one register per APB write, and writes at least two cycles apart.
  // Settings are free in the cycle after reset, which covers their reset values.
  always_comb begin
    if (!first_r && rst_q) begin
      assume ((written & (written - 1'b1)) == '0);
      assume (!(written_q && written != '0));
    end
  end

  // Grade a depth by the severity table, the highest matching level wins
  function automatic thr_level_t grade(drp_code_t depth, drp_code_t [SEV_LAST:SEV_FIRST] table_depth);
    grade = thr_level_t'(1);
    for (int j = SEV_LAST; j >= SEV_FIRST; j--) begin
      if (grade == thr_level_t'(1) && depth >= table_depth[j]) begin
        grade = thr_level_t'(j);
      end
    end
  endfunction

  function automatic thr_level_t larger(thr_level_t a, thr_level_t b);
    larger = (a > b) ? a : b;
  endfunction

  // Model the front end on the sample of this cycle
  logic       [NCLUSTER-1:0] model_tripped_r;
  logic       [NCLUSTER-1:0] model_below1_r;
  logic       [NCLUSTER-1:0] model_below2_r;
  logic       [NCLUSTER-1:0] model_below;
  logic       [NCLUSTER-1:0] model_rearm;
  fe_result_t                result_now;

  always_comb begin
    result_now = '0;
    result_now.filter = i_drp_cfg.filter_en;
    result_now.scope = i_drp_cfg.scope_group;
    for (int k = 0; k < NCLUSTER; k++) begin
      drp_code_t code;
      drp_code_t trip;
      drp_code_t depth;
      logic      armed;
      code = i_drp_code[k];
      trip = i_drp_cfg.trip[k];
      armed = !model_tripped_r[k];
      model_below[k] = code <= trip;
      model_rearm[k] = code > trip && code >= i_drp_cfg.rearm[k];
      depth = model_below[k] ? trip - code : '0;
      result_now.crossing[k] = armed && model_below[k]
          && (!i_drp_cfg.filter_en || model_below1_r[k] || model_below2_r[k]);
      result_now.filtered[k] = armed && model_below[k] && !result_now.crossing[k];
      result_now.tripped[k] = result_now.crossing[k] || (!armed && !model_rearm[k]);
      result_now.severity[k] = result_now.tripped[k] ? grade(depth, i_drp_cfg.sev_depth) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_tripped_r <= '0;
      model_below1_r  <= '0;
      model_below2_r  <= '0;
    end else begin
      model_tripped_r <= result_now.tripped;
      model_below1_r  <= model_below;
      model_below2_r  <= model_below1_r;
    end
  end

  // Carry the results to the sequencer, two cycles after the sample
  fe_result_t [1:0] result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
    end else begin
      result_r <= {result_r[0], result_now};
    end
  end

  // Model the group channels on the results of sample u-2 in cycle u
  thr_level_t [NGROUP-1:0] channel_level_r;
  thr_level_t [NGROUP-1:0] channel_level_nxt;
  dwell_t     [NGROUP-1:0] channel_count_r;
  dwell_t     [NGROUP-1:0] channel_count_nxt;
  response_t  [NGROUP-1:0] response_now;
  fe_result_t              seen;
  dwell_t                  dwell_in_force;

  assign seen = result_r[1];
  assign dwell_in_force = (i_drp_cfg.release_dwell == '0) ? dwell_t'(1) : i_drp_cfg.release_dwell;

  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      thr_level_t level;
      thr_level_t tripped_max;
      thr_level_t target;
      thr_level_t floor;
      logic       hold;
      logic       escalate;
      logic       trip;

      level = channel_level_r[g];
      response_now[g] = '0;
      response_now[g].scope = seen.scope;
      response_now[g].prior_level = level;
      tripped_max = '0;
      floor = '0;
      hold = i_cur_hold[g];
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!seen.scope || k / CLUSTERS_PER_GROUP == g) begin
          if (seen.crossing[k]) begin
            response_now[g].accept = 1'b1;
            response_now[g].severity = larger(response_now[g].severity, seen.severity[k]);
            response_now[g].accept_filtered |= seen.filter;
          end
          if (seen.filtered[k]) begin
            response_now[g].rejected = 1'b1;
          end
          if (seen.tripped[k]) begin
            hold = 1'b1;
            tripped_max = larger(tripped_max, seen.severity[k]);
          end
        end

        // Warning floor with the scope and level of this cycle
        if (i_warn[k] && (!i_warn_cfg.scope_group || k / CLUSTERS_PER_GROUP == g)) begin
          floor = i_warn_cfg.level;
        end
      end

      trip = response_now[g].accept || i_cur_trip[g];
      escalate = tripped_max > level;
      target = larger(level, tripped_max);
      if (i_cur_trip[g]) begin
        target = larger(target, i_ct_cfg.cur_level);
      end
      response_now[g].warned = floor != '0;
      response_now[g].quiet = !trip && !escalate && !(floor > level);

      // Apply the first matching row of the channel update with the warning floor
      channel_level_nxt[g] = level;
      channel_count_nxt[g] = '0;
      if (trip || escalate) begin
        channel_level_nxt[g] = larger(target, floor);
      end else if (floor > level) begin
        channel_level_nxt[g] = floor;
      end else if (hold || level <= floor) begin
        channel_level_nxt[g] = level;
      end else if ({1'b0, channel_count_r[g]} + 17'd1 >= {1'b0, dwell_in_force}) begin
        channel_level_nxt[g] = level - 1'b1;
      end else begin
        channel_count_nxt[g] = channel_count_r[g] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_level_r <= '0;
      channel_count_r <= '0;
    end else begin
      channel_level_r <= channel_level_nxt;
      channel_count_r <= channel_count_nxt;
    end
  end

  // Pass the level through the three tree stages, keeping the port's last value
  thr_lane_t [TREE_STAGES:0] tree_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_level_r <= '0;
    end else begin
      tree_level_r <= {tree_level_r[TREE_STAGES-1:0], channel_level_r};
    end
  end

  // Keep each response until its sample is six cycles old
  response_t [RESPONSE_DELAY-1:0][NGROUP-1:0] response_r;
  thr_level_t [NCORE-1:0] core_level_q;

  always_ff @(posedge i_clk) begin
    core_level_q <= core_level;
    if (!i_rst_n) begin
      response_r <= '0;
    end else begin
      response_r <= {response_r[RESPONSE_DELAY-2:0], response_now};
    end
  end

  // Tie the design's state to the model, the invariants of the induction
  always_comb begin
    if (!first_r) begin
      assert (u_fe.below_r1 == model_below1_r);
      assert (u_fe.below_h1_r == model_below2_r);
      assert (u_fe.cross_nxt == result_r[0].crossing);
      assert (u_fe.tripped_nxt == result_r[0].tripped);
      assert (u_fe.severity_nxt == result_r[0].severity);
      assert (u_fe.tripped_r == result_r[1].tripped);
      assert (fe_cross == result_r[1].crossing);
      assert (fe_severity == result_r[1].severity);
      assert (u_seq.scope_d1_r == result_r[0].scope);
      assert (u_seq.scope_d2_r == result_r[1].scope);
      assert (u_seq.count_r == channel_count_r);
      assert (group_level == channel_level_r);
      assert (u_tree.s1_level_r == tree_level_r[0]);
      for (int k = 0; k < NCLUSTER; k++) begin
        assert (u_tree.s2_level_r[k] == tree_level_r[1][k/CLUSTERS_PER_GROUP]);
      end
    end
  end

  // Every port shows the level of its group's channel after sample t at t+6
  for (genvar c = 0; c < NCORE; c++) begin : g_port
    localparam int GROUP = c / CORES_PER_GROUP;
    response_t response;

    assign response = response_r[RESPONSE_DELAY-1][GROUP];

    always_comb begin
      if (!first_r) begin
        assert (core_level[c] == tree_level_r[2][GROUP]);
        assert (core_update[c] == (tree_level_r[2][GROUP] != tree_level_r[3][GROUP]));

        // An accepted in-scope crossing of sample t throttles at t+6, not before
        if (response.accept) begin
          assert (response.severity != '0);
          assert (core_level[c] >= response.severity);
          assert (core_level_q[c] == response.prior_level);
          assert (core_update[c] || response.severity <= response.prior_level);
        end

        // A sample with no accepted crossing, escalation or current trip raises nothing
        if (response.quiet) begin
          assert (core_level[c] <= core_level_q[c]);
        end
      end
    end
  end

  // Show the crossing-to-throttle traces the proof is about
  logic [NGROUP-1:0] group_raised;

  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      group_raised[g] = response_r[RESPONSE_DELAY-1][g].accept
          && response_r[RESPONSE_DELAY-1][g].severity > response_r[RESPONSE_DELAY-1][g].prior_level
          && core_update[g*CORES_PER_GROUP+:CORES_PER_GROUP] == '1;
    end
  end

  always_comb begin
    if (!first_r) begin
      cover (group_raised == '1);
      cover (group_raised[2] && response_r[RESPONSE_DELAY-1][2].scope
          && response_r[RESPONSE_DELAY-1][2].accept_filtered && core_update[31:0] == '0);
      cover (response_r[RESPONSE_DELAY-1][1].rejected && response_r[RESPONSE_DELAY-1][1].quiet
          && core_update == '0);
      cover (group_raised[3] && response_r[RESPONSE_DELAY-1][3].warned
          && response_r[RESPONSE_DELAY-1][3].prior_level != '0);
    end
  end

endmodule
