// Release ramp proof wrapper
module lat_droop_ramp_fv
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free inputs of the sequencer
    input drp_cfg_t                  i_drp_cfg,
    input ct_cfg_t                   i_ct_cfg,
    input warn_cfg_t                 i_warn_cfg,
    input logic       [NCLUSTER-1:0] i_cross,
    input logic       [NCLUSTER-1:0] i_tripped,
    input thr_level_t [NCLUSTER-1:0] i_severity,
    input logic       [   NRAIL-1:0] i_cur_trip,
    input logic       [   NRAIL-1:0] i_cur_hold,
    input logic       [NCLUSTER-1:0] i_warn
);

  // Keep the dwell small so the proof converges
  localparam int DWELL_MAX = 4;
  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;
  localparam int RUN_W = 4;

  typedef logic [RUN_W-1:0] run_t;

  thr_lane_t               level;

  // Proof history
  logic                    init_r = 1'b1;
  logic                    update_ok_r;
  logic                    scope_d1_r;
  logic                    scope_d2_r;
  run_t                    dwell_now;
  run_t                    dwell_prev_r;
  thr_level_t [NGROUP-1:0] level_prev_r;
  run_t       [NGROUP-1:0] run_r;
  logic       [NGROUP-1:0] event_now;
  logic       [NGROUP-1:0] event_prev_r;
  thr_level_t [NGROUP-1:0] floor_now;
  thr_level_t [NGROUP-1:0] floor_prev_r;
  logic       [NGROUP-1:0] hold_now;
  logic       [NGROUP-1:0] release_now;
  logic       [NGROUP-1:0] step_due;
  run_t       [NGROUP-1:0] release_run_r;
  logic       [NGROUP-1:0] release_prev_r;
  logic       [NGROUP-1:0] step_due_prev_r;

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
      .i_warn    (i_warn),
      .o_level   (level)
  );

  // Start in reset and bound the dwell
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (i_drp_cfg.release_dwell <= dwell_t'(DWELL_MAX));
  end

  // Restate the dwell in force, zero taken as one
  assign dwell_now = (i_drp_cfg.release_dwell == '0) ? run_t'(1) : run_t'(i_drp_cfg.release_dwell);

  // Restate the warning floor, with the scope and level of this cycle
  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      floor_now[g] = '0;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (i_warn[k] && (!i_warn_cfg.scope_group || k / CLUSTERS_PER_GROUP == g)) begin
          floor_now[g] = i_warn_cfg.level;
        end
      end
    end
  end

  // Restate what may raise each group level
  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      event_now[g] = i_cur_trip[g] || floor_now[g] > level[g];
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!scope_d2_r || k / CLUSTERS_PER_GROUP == g) begin
          if (i_cross[k] || (i_tripped[k] && i_severity[k] > level[g])) begin
            event_now[g] = 1'b1;
          end
        end
      end
    end
  end

  // Restate the hold and the release cycles above the floor
  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      hold_now[g] = i_cur_hold[g];
      for (int k = 0; k < NCLUSTER; k++) begin
        if ((!scope_d2_r || k / CLUSTERS_PER_GROUP == g) && i_tripped[k]) begin
          hold_now[g] = 1'b1;
        end
      end
      release_now[g] = level[g] > floor_now[g] && !event_now[g] && !hold_now[g];
      step_due[g] = release_now[g] && release_run_r[g] + 1'b1 >= dwell_now;
    end
  end

  // Record the previous cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    update_ok_r <= i_rst_n;
    dwell_prev_r <= dwell_now;
    event_prev_r <= event_now;
    floor_prev_r <= floor_now;
    level_prev_r <= level;
    if (!i_rst_n) begin
      scope_d1_r <= 1'b0;
      scope_d2_r <= 1'b0;
      run_r <= '0;
      release_run_r <= '0;
      release_prev_r <= '0;
      step_due_prev_r <= '0;
    end else begin
      release_prev_r <= release_now;
      step_due_prev_r <= step_due;
      scope_d1_r <= i_drp_cfg.scope_group;
      scope_d2_r <= scope_d1_r;
      for (int g = 0; g < NGROUP; g++) begin
        if (level[g] != level_prev_r[g]) begin
          run_r[g] <= run_t'(1);
        end else if (run_r[g] != '1) begin
          run_r[g] <= run_r[g] + 1'b1;
        end
        release_run_r[g] <= (release_now[g] && !step_due[g]) ? release_run_r[g] + 1'b1 : '0;
      end
    end
  end

  // Ramp properties after every normal update
  always_comb begin
    if (!init_r && update_ok_r) begin
      for (int g = 0; g < NGROUP; g++) begin
        assert ({1'b0, level[g]} + 4'd1 >= {1'b0, level_prev_r[g]});
        assert (!(level[g] < level_prev_r[g]) || run_r[g] >= dwell_prev_r);
        assert (!(level[g] > level_prev_r[g]) || event_prev_r[g]);
        assert (level[g] >= floor_prev_r[g]);
        assert (!step_due_prev_r[g] || {1'b0, level[g]} + 4'd1 == {1'b0, level_prev_r[g]});
        assert (!release_prev_r[g] || step_due_prev_r[g] || level[g] == level_prev_r[g]);
      end
    end
  end

  // Show that a full ramp at the longest dwell is reachable
  always_comb begin
    if (!init_r && update_ok_r) begin
      cover (level_prev_r[0] == 3'd1 && level[0] == 3'd0 && dwell_prev_r == run_t'(DWELL_MAX));
      cover (level_prev_r[1] == 3'd3 && level[1] == 3'd2 && floor_prev_r[1] == 3'd2
          && dwell_prev_r == run_t'(DWELL_MAX));
      cover (level_prev_r[2] == 3'd0 && level[2] == 3'd7 && floor_prev_r[2] == 3'd7
          && floor_prev_r[1] == 3'd0 && event_prev_r == 4'b0100);
    end
  end

endmodule
