// Droop front end and sequencer pair
module lat_droop_pair
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input drp_code_t [NCLUSTER-1:0] i_drp_code,
    input drp_cfg_t                 i_drp_cfg,
    input ct_cfg_t                  i_ct_cfg,
    input timebase_t                i_timebase,
    input logic      [   NRAIL-1:0] i_cur_trip,
    input logic      [   NRAIL-1:0] i_cur_hold,

    output thr_lane_t o_level
);

  logic       [NCLUSTER-1:0] drp_cross;
  logic       [NCLUSTER-1:0] drp_tripped;
  thr_level_t [NCLUSTER-1:0] drp_severity;

  // Connect the pair as the top level does
  lat_droop_fe u_droop_fe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_drp_code(i_drp_code),
      .i_cfg     (i_drp_cfg),
      .i_timebase(i_timebase),
      .o_cross   (drp_cross),
      .o_tripped (drp_tripped),
      .o_severity(drp_severity),
      .o_evt_code(),
      .o_evt_time()
  );

  lat_droop_seq u_droop_seq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_drp_cfg (i_drp_cfg),
      .i_ct_cfg  (i_ct_cfg),
      .i_cross   (drp_cross),
      .i_tripped (drp_tripped),
      .i_severity(drp_severity),
      .i_cur_trip(i_cur_trip),
      .i_cur_hold(i_cur_hold),
      .o_level   (o_level)
  );

endmodule
