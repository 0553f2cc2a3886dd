// Droop front end
module lat_droop_fe
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Detector codes and settings of this cycle
    input drp_code_t [NCLUSTER-1:0] i_drp_code,
    // Waive the unused fields, which belong to the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input drp_cfg_t                 i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input timebase_t                i_timebase,

    // Per-cluster results, two cycles after the sample
    output logic       [NCLUSTER-1:0] o_cross,
    output logic       [NCLUSTER-1:0] o_tripped,
    output thr_level_t [NCLUSTER-1:0] o_severity,
    output drp_code_t  [NCLUSTER-1:0] o_evt_code,
    output timebase_t                 o_evt_time
);

  localparam int SEV_FIRST = 2;
  localparam int SEV_LAST = 7;
  localparam thr_level_t SEV_BASE = thr_level_t'(1);

  // Port compares
  logic       [NCLUSTER-1:0] below;
  logic       [NCLUSTER-1:0] rearm;
  drp_code_t  [NCLUSTER-1:0] depth;
  thr_level_t [NCLUSTER-1:0] level;

  // R1
  drp_code_t  [NCLUSTER-1:0] code_r1;
  logic       [NCLUSTER-1:0] below_r1;
  logic       [NCLUSTER-1:0] rearm_r1;
  thr_level_t [NCLUSTER-1:0] level_r1;
  logic                      filter_r1;
  timebase_t                 time_r1;

  // Below history of the two samples before R1
  logic       [NCLUSTER-1:0] below_h1_r;
  logic       [NCLUSTER-1:0] below_h2_r;

  // R2
  logic       [NCLUSTER-1:0] cross_nxt;
  logic       [NCLUSTER-1:0] tripped_nxt;
  thr_level_t [NCLUSTER-1:0] severity_nxt;
  logic       [NCLUSTER-1:0] cross_r;
  logic       [NCLUSTER-1:0] tripped_r;
  thr_level_t [NCLUSTER-1:0] severity_r;
  drp_code_t  [NCLUSTER-1:0] evt_code_r;
  timebase_t                 evt_time_r;

  // Compare each code with the settings of its own cycle
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      below[k] = i_drp_code[k] <= i_cfg.trip[k];
      rearm[k] = (i_drp_code[k] > i_cfg.trip[k]) && (i_drp_code[k] >= i_cfg.rearm[k]);
      depth[k] = below[k] ? i_cfg.trip[k] - i_drp_code[k] : '0;

      // Grade the depth, the highest matching level wins
      level[k] = SEV_BASE;
      for (int j = SEV_FIRST; j <= SEV_LAST; j++) begin
        if (depth[k] >= i_cfg.sev_depth[j]) begin
          level[k] = thr_level_t'(j);
        end
      end
    end
  end

  // Capture the sample and its compares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r1   <= '0;
      below_r1  <= '0;
      rearm_r1  <= '0;
      level_r1  <= '0;
      filter_r1 <= 1'b0;
      time_r1   <= '0;
    end else begin
      code_r1   <= i_drp_code;
      below_r1  <= below;
      rearm_r1  <= rearm;
      level_r1  <= level;
      filter_r1 <= i_cfg.filter_en;
      time_r1   <= i_timebase;
    end
  end

  // Trip, re-arm and severity per cluster
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      cross_nxt[k] = !tripped_r[k] && below_r1[k] && (!filter_r1 || below_h1_r[k] || below_h2_r[k]);
      tripped_nxt[k] = cross_nxt[k] || (tripped_r[k] && !rearm_r1[k]);
      severity_nxt[k] = tripped_nxt[k] ? level_r1[k] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      below_h1_r <= '0;
      below_h2_r <= '0;
      cross_r    <= '0;
      tripped_r  <= '0;
      severity_r <= '0;
      evt_code_r <= '0;
      evt_time_r <= '0;
    end else begin
      below_h1_r <= below_r1;
      below_h2_r <= below_h1_r;
      cross_r    <= cross_nxt;
      tripped_r  <= tripped_nxt;
      severity_r <= severity_nxt;
      evt_code_r <= code_r1;
      evt_time_r <= time_r1;
    end
  end

  assign o_cross    = cross_r;
  assign o_tripped  = tripped_r;
  assign o_severity = severity_r;
  assign o_evt_code = evt_code_r;
  assign o_evt_time = evt_time_r;

`ifndef SYNTHESIS
  // Cluster state checks against the previous output
  logic                history_r;
  logic [NCLUSTER-1:0] tripped_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r      <= 1'b0;
      tripped_prev_r <= '0;
    end else begin
      history_r      <= 1'b1;
      tripped_prev_r <= o_tripped;
    end
  end

  for (genvar k = 0; k < NCLUSTER; k++) begin : g_cluster_check
    a_cross_trips :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cross[k] |-> o_tripped[k]);

    a_cross_armed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (history_r && o_cross[k]) |-> !tripped_prev_r[k]);

    a_trip_on_cross :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (history_r && o_tripped[k] && !tripped_prev_r[k]) |-> o_cross[k]);

    a_severity_tripped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_severity[k] != '0) == o_tripped[k]);

    a_rearm_above_trip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rearm[k] && below[k]));

    a_cross_below :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cross_nxt[k] |-> (below_r1[k] && !tripped_r[k]));
  end
`endif

endmodule
