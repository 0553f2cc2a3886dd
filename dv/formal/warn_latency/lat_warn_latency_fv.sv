// Warning latency proof wrapper
module lat_warn_latency_fv
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free inputs of the warning unit
    input issue_rate_t [NCORE-1:0] i_issue_rate,
    input logic        [NCORE-1:0] i_core_pg,
    input warn_cfg_t               i_warn_cfg,

    // Free droop and current sources of the sequencer
    input drp_cfg_t                  i_drp_cfg,
    input ct_cfg_t                   i_ct_cfg,
    input logic       [NCLUSTER-1:0] i_cross,
    input logic       [NCLUSTER-1:0] i_tripped,
    input thr_level_t [NCLUSTER-1:0] i_severity,
    input logic       [   NRAIL-1:0] i_cur_trip,
    input logic       [   NRAIL-1:0] i_cur_hold,

    // Free inputs of the other tree lanes
    input logic                                 i_epoch,
    input logic         [lat_cfg_pkg::NF-1:0] i_ps_req,
    input ps_cmd_t      [lat_cfg_pkg::NF-1:0] i_ps_cmd
);

  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;
  localparam int CORES_PER_GROUP = NCORE / NGROUP;
  localparam int TREE_STAGES = 3;
  localparam int RESPONSE_DELAY = 4;

  // Bits of the written vector, WARN_THRESH(k) at bit k
  localparam int REG_WARN_CTRL = NCLUSTER;
  localparam int REG_WARN_SCOPE = NCLUSTER + 1;
  localparam int REG_WARN_LEVEL = NCLUSTER + 2;
  localparam int REG_WARN_SHIFT = NCLUSTER + 3;
  localparam int REG_WARN_HOLD = NCLUSTER + 4;
  localparam int REG_WARN_BLANK = NCLUSTER + 5;
  localparam int REG_WARN_WINDOW = NCLUSTER + 6;
  localparam int REG_DRP_SCOPE = NCLUSTER + 7;
  localparam int REG_DRP_DWELL = NCLUSTER + 8;
  localparam int REG_CUR_LEVEL = NCLUSTER + 9;
  localparam int NREG = REG_CUR_LEVEL + 1;

  // What the channel of one group did with the flags of one cycle
  typedef struct packed {
    logic       trip;
    logic       quiet;
    logic       scope;
    thr_level_t floor;
    thr_level_t prior_level;
  } response_t;

  // Warning path as lat_pmc wires it
  logic       [NCLUSTER-1:0] warn_flag;
  warn_avg_t  [NCLUSTER-1:0] warn_fast;
  warn_avg_t  [NCLUSTER-1:0] warn_slow;
  logic       [NCLUSTER-1:0] warn_trip_evt;
  logic       [NCLUSTER-1:0] warn_hit_evt;
  logic       [NCLUSTER-1:0] warn_unwarned_evt;
  thr_lane_t                 group_level;
  logic       [lat_cfg_pkg::NF-1:0] ps_gnt;
  thr_level_t [   NCORE-1:0] core_level;
  logic       [   NCORE-1:0] core_update;
  pstate_t    [   NCORE-1:0] core_pstate;
  logic       [   NCORE-1:0] core_pstate_update;
  logic       [   NCORE-1:0] core_epoch;

  lat_droop_warn u_warn (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_warn_cfg),
      .i_issue_rate  (i_issue_rate),
      .i_core_pg     (i_core_pg),
      .i_cross       (i_cross),
      .i_grp_level   (group_level),
      .o_warn        (warn_flag),
      .o_fast        (warn_fast),
      .o_slow        (warn_slow),
      .o_trip_evt    (warn_trip_evt),
      .o_hit_evt     (warn_hit_evt),
      .o_unwarned_evt(warn_unwarned_evt)
  );

  lat_droop_seq u_seq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_drp_cfg (i_drp_cfg),
      .i_ct_cfg  (i_ct_cfg),
      .i_warn_cfg(i_warn_cfg),
      .i_cross   (i_cross),
      .i_tripped (i_tripped),
      .i_severity(i_severity),
      .i_cur_trip(i_cur_trip),
      .i_cur_hold(i_cur_hold),
      .i_warn    (warn_flag),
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
  logic      [NREG-1:0] written;
  logic                 written_q;
  logic                 rst_q;
  warn_cfg_t            warn_cfg_q;
  drp_cfg_t             drp_cfg_q;
  thr_level_t           cur_level_q;

  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      written[k] = i_warn_cfg.rise[k] != warn_cfg_q.rise[k]
          || i_warn_cfg.rearm[k] != warn_cfg_q.rearm[k];
    end
    written[REG_WARN_CTRL] = i_warn_cfg.enable != warn_cfg_q.enable;
    written[REG_WARN_SCOPE] = i_warn_cfg.scope_group != warn_cfg_q.scope_group;
    written[REG_WARN_LEVEL] = i_warn_cfg.level != warn_cfg_q.level;
    written[REG_WARN_SHIFT] = i_warn_cfg.fast_shift != warn_cfg_q.fast_shift
        || i_warn_cfg.slow_shift != warn_cfg_q.slow_shift;
    written[REG_WARN_HOLD] = i_warn_cfg.hold != warn_cfg_q.hold;
    written[REG_WARN_BLANK] = i_warn_cfg.blank != warn_cfg_q.blank;
    written[REG_WARN_WINDOW] = i_warn_cfg.window != warn_cfg_q.window;
    written[REG_DRP_SCOPE] = i_drp_cfg.scope_group != drp_cfg_q.scope_group;
    written[REG_DRP_DWELL] = i_drp_cfg.release_dwell != drp_cfg_q.release_dwell;
    written[REG_CUR_LEVEL] = i_ct_cfg.cur_level != cur_level_q;
  end

  always_ff @(posedge i_clk) begin
    rst_q       <= i_rst_n;
    warn_cfg_q  <= i_warn_cfg;
    drp_cfg_q   <= i_drp_cfg;
    cur_level_q <= i_ct_cfg.cur_level;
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

  // Delay the droop scope to stay with the front-end outputs
  logic droop_scope_d1_r;
  logic droop_scope_d2_r;
  logic [NCLUSTER-1:0] warn_flag_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      droop_scope_d1_r <= 1'b0;
      droop_scope_d2_r <= 1'b0;
      warn_flag_q <= '0;
    end else begin
      droop_scope_d1_r <= i_drp_cfg.scope_group;
      droop_scope_d2_r <= droop_scope_d1_r;
      warn_flag_q <= warn_flag;
    end
  end

  // Record what each channel sees in this cycle, a flag rise being the trip of sample u-3
  response_t [NGROUP-1:0] response_now;

  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      logic other_source;
      response_now[g] = '0;
      response_now[g].scope = i_warn_cfg.scope_group;
      response_now[g].prior_level = group_level[g];
      other_source = i_cur_trip[g];
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!i_warn_cfg.scope_group || k / CLUSTERS_PER_GROUP == g) begin
          if (warn_flag[k]) begin
            response_now[g].floor = i_warn_cfg.level;
          end
          if (warn_flag[k] && !warn_flag_q[k]) begin
            response_now[g].trip = 1'b1;
          end
        end
        if (!droop_scope_d2_r || k / CLUSTERS_PER_GROUP == g) begin
          if (i_cross[k] || (i_tripped[k] && i_severity[k] > group_level[g])) begin
            other_source = 1'b1;
          end
        end
      end
      response_now[g].quiet = !other_source && !(response_now[g].floor > group_level[g]);
    end
  end

  // Keep each response and group level until it reaches the ports
  response_t [RESPONSE_DELAY-1:0][NGROUP-1:0] response_r;
  thr_lane_t [TREE_STAGES-1:0] level_r;
  thr_level_t [NCORE-1:0] core_level_q;

  always_ff @(posedge i_clk) begin
    core_level_q <= core_level;
    if (!i_rst_n) begin
      response_r <= '0;
      level_r <= '0;
    end else begin
      response_r <= {response_r[RESPONSE_DELAY-2:0], response_now};
      level_r <= {level_r[TREE_STAGES-2:0], group_level};
    end
  end

  // Tie the sequencer output and the first tree stages to the recorded responses
  always_comb begin
    if (!first_r) begin
      for (int g = 0; g < NGROUP; g++) begin
        assert (group_level[g] >= response_r[0][g].floor);
        assert (!response_r[0][g].quiet || group_level[g] <= response_r[0][g].prior_level);
        assert (level_r[0][g] == response_r[0][g].prior_level);
      end
      assert (u_tree.s1_level_r == level_r[0]);
      for (int k = 0; k < NCLUSTER; k++) begin
        assert (u_tree.s2_level_r[k] == level_r[1][k/CLUSTERS_PER_GROUP]);
      end
    end
  end

  // Check the ports of each trip scope at u+4, and those of every quiet group
  for (genvar c = 0; c < NCORE; c++) begin : g_port
    localparam int GROUP = c / CORES_PER_GROUP;
    response_t response;

    assign response = response_r[RESPONSE_DELAY-1][GROUP];

    always_comb begin
      if (!first_r) begin
        assert (core_level[c] == level_r[TREE_STAGES-1][GROUP]);
        if (response.trip) begin
          assert (core_level[c] >= response.floor);
          assert (core_level_q[c] == response.prior_level);
          assert (core_update[c] || response.floor <= response.prior_level);
        end
        if (response.quiet) begin
          assert (core_level[c] <= core_level_q[c]);
        end
      end
    end
  end

  // Show a trip raising all 64 ports at once, and one raising group 1 alone
  logic [NGROUP-1:0] group_raised;

  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      group_raised[g] = response_r[RESPONSE_DELAY-1][g].trip
          && response_r[RESPONSE_DELAY-1][g].floor > response_r[RESPONSE_DELAY-1][g].prior_level
          && core_update[g*CORES_PER_GROUP+:CORES_PER_GROUP] == '1;
    end
  end

  always_comb begin
    if (!first_r) begin
      cover (group_raised == '1);
      cover (group_raised[1] && response_r[RESPONSE_DELAY-1][1].scope
          && response_r[RESPONSE_DELAY-1][0].quiet && response_r[RESPONSE_DELAY-1][2].quiet
          && response_r[RESPONSE_DELAY-1][3].quiet && core_update == 64'h0000_0000_FFFF_0000);
    end
  end

endmodule
