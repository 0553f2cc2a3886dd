// Latina-PMC top
module lat_pmc
  import lat_cfg_pkg::*;
  import lat_pkg::*;
#(
    parameter variant_e VARIANT = BUILD_VARIANT
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [13:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Droop detectors
    input drp_code_t [NCLUSTER-1:0] i_drp_code,

    // Core ports
    output thr_level_t [NCORE-1:0] o_core_thr_level,
    output logic       [NCORE-1:0] o_core_thr_update,
    output pstate_t    [NCORE-1:0] o_core_pstate,
    output logic       [NCORE-1:0] o_core_pstate_update,
    output logic       [NCORE-1:0] o_core_epoch,

    // Core telemetry
    input logic [NCORE-1:0]       i_tlm_valid,
    input logic [NCORE-1:0][31:0] i_tlm_data,
    input logic [NCORE-1:0]       i_core_pg,

    // Core issue rates
    input issue_rate_t [NCORE-1:0] i_issue_rate,

    // Regulators
    output logic   [NV-1:0] o_vreg_req,
    output vcode_t [NV-1:0] o_vreg_code,
    input  logic   [NV-1:0] i_vreg_ack,

    // PLLs
    output logic   [NF-1:0] o_pll_req,
    output fcode_t [NF-1:0] o_pll_code,
    input  logic   [NF-1:0] i_pll_ack,

    // Rail current and thermal sensors
    input logic        [   NRAIL-1:0] i_cur_valid,
    input cur_code_t   [   NRAIL-1:0] i_cur_sample,
    input logic        [NCLUSTER-1:0] i_therm_valid,
    input therm_code_t [NCLUSTER-1:0] i_therm_code
);

  // Timebase
  timebase_t                     timebase;
  epoch_cycle_t                  epoch_cycle;
  logic                          epoch_start;
  logic                          short_boundary;
  logic                          long_boundary;
  timebase_t                     short_last;
  timebase_t                     long_last;
  timebase_t                     short_next;
  timebase_t                     long_next;

  // Settings from the register block
  drp_cfg_t                      drp_cfg;
  ct_cfg_t                       ct_cfg;
  avg_cfg_t                      avg_cfg;
  win_cfg_t                      win_cfg;
  cap_cfg_t                      cap_cfg;
  est_cfg_t                      est_cfg;
  alloc_cfg_t                    alloc_cfg;
  dvfs_cfg_t                     dvfs_cfg;
  logic         [        NV-1:0] vreg_err_clr;
  logic         [        NF-1:0] pll_err_clr;
  gb_cfg_t                       gb_cfg;
  gb_step_t                      gb_step;
  gb_scale_tab_t                 gb_scale;
  gb_vsq_tab_t                   gb_vsq;

  // Droop path
  logic         [  NCLUSTER-1:0] drp_cross;
  logic         [  NCLUSTER-1:0] drp_tripped;
  thr_level_t   [  NCLUSTER-1:0] drp_severity;
  drp_code_t    [  NCLUSTER-1:0] drp_evt_code;
  timebase_t                     drp_evt_time;
  thr_lane_t                     grp_level;

  // Early droop warning
  warn_cfg_t                     warn_cfg;
  logic         [  NCLUSTER-1:0] warn_flag;
  warn_avg_t    [  NCLUSTER-1:0] warn_fast;
  warn_avg_t    [  NCLUSTER-1:0] warn_slow;
  logic         [  NCLUSTER-1:0] warn_trip_evt;
  logic         [  NCLUSTER-1:0] warn_hit_evt;
  logic         [  NCLUSTER-1:0] warn_unwarned_evt;

  // Voltage guardband
  gb_level_t    [  NCLUSTER-1:0] gb_level;
  gb_level_t    [        NV-1:0] gb_dom_level;
  gb_count_t    [  NCLUSTER-1:0] gb_count;
  gb_calm_t     [  NCLUSTER-1:0] gb_calm;
  logic         [  NCLUSTER-1:0] gb_severe;
  logic         [           8:0] gb_period_left;
  logic         [  NCLUSTER-1:0] gb_raise_evt;
  logic         [  NCLUSTER-1:0] gb_lower_evt;
  logic                          gb_max_evt;

  // Droop event log
  logic                          evt_pop;
  logic                          evt_drop_clear;
  drp_evt_t                      evt_head;
  evt_fill_t                     evt_fill;
  logic         [EVT_DROP_W-1:0] evt_dropped;
  logic                          evt_overflow;

  // Current and thermal limiter
  logic         [     NRAIL-1:0] cur_trip;
  logic         [     NRAIL-1:0] cur_hold;
  cur_code_t    [     NRAIL-1:0] cur_latest;
  therm_code_t  [  NCLUSTER-1:0] therm_latest;
  logic         [  NCLUSTER-1:0] therm_over;

  // Throttle tree P-state lane
  logic         [        NF-1:0] ps_req;
  ps_cmd_t      [        NF-1:0] ps_cmd;
  logic         [        NF-1:0] ps_gnt;

  // Telemetry
  tlm_beat_t                     tlm_beat;
  logic         [     NCORE-1:0] tlm_missing;
  logic         [     NCORE-1:0] tlm_oos;

  // Estimator
  logic                          est_valid;
  mw_t                           est_total_mw;
  mw_t                           est_dyn_mw;
  mw_t                           est_leak_mw;

  // Averager
  logic                          avg_valid;
  mw_t                           avg_fast_mw;
  mw_t                           avg_short_mw;
  mw_t                           avg_long_mw;

  // Capping controller
  logic                          cap_valid;
  mw_t                           grant_mw;
  integ_t                        cap_integ;
  headroom_t                     cap_headroom;
  logic         [           4:0] cap_bind;
  logic                          cap_sat_hi;
  logic                          cap_sat_lo;

  // Allocator
  logic                          alloc_valid;
  pstate_t      [        NA-1:0] alloc_target;
  mw_t                           floor_sum;
  logic                          floor_limit;

  // DVFS
  logic         [        NV-1:0] vreg_ack_sync;
  logic         [        NF-1:0] pll_ack_sync;
  vrep_t        [        NV-1:0] vrep;
  gb_level_t    [        NV-1:0] dvfs_vlevel;
  pstate_t      [        NV-1:0] dvfs_vidx;
  pstate_t      [        NF-1:0] dvfs_fidx;
  logic         [        NV-1:0] vreg_err;
  logic         [        NF-1:0] pll_err;
  logic                          dvfs_busy;
  logic                          ack_unexpected;

  // Elaboration check of the build
  if (VARIANT != BUILD_VARIANT) begin : g_variant_check
    $error("VARIANT does not match the file list build");
  end

  // Acknowledge synchronizers
  lat_sync #(
      .WIDTH(NV)
  ) u_sync_vreg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_vreg_ack),
      .o_sync (vreg_ack_sync)
  );

  lat_sync #(
      .WIDTH(NF)
  ) u_sync_pll (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pll_ack),
      .o_sync (pll_ack_sync)
  );

  // Timebase and window boundaries
  lat_timebase u_timebase (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_win_cfg       (win_cfg),
      .o_timebase      (timebase),
      .o_epoch_cycle   (epoch_cycle),
      .o_epoch_start   (epoch_start),
      .o_short_boundary(short_boundary),
      .o_long_boundary (long_boundary),
      .o_short_last    (short_last),
      .o_long_last     (long_last),
      .o_short_next    (short_next),
      .o_long_next     (long_next)
  );

  // Register block
  lat_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .i_timebase      (timebase),
      .i_epoch_start   (epoch_start),
      .i_short_boundary(short_boundary),
      .i_long_boundary (long_boundary),
      .i_short_last    (short_last),
      .i_long_last     (long_last),
      .i_short_next    (short_next),
      .i_long_next     (long_next),
      .o_drp_cfg       (drp_cfg),
      .o_warn_cfg      (warn_cfg),
      .o_ct_cfg        (ct_cfg),
      .o_avg_cfg       (avg_cfg),
      .o_win_cfg       (win_cfg),
      .o_cap_cfg       (cap_cfg),
      .o_est_cfg       (est_cfg),
      .o_alloc_cfg     (alloc_cfg),
      .o_dvfs_cfg      (dvfs_cfg),
      .o_vreg_err_clr  (vreg_err_clr),
      .o_pll_err_clr   (pll_err_clr),
      .o_gb_cfg        (gb_cfg),
      .o_gb_step       (gb_step),
      .o_gb_scale      (gb_scale),
      .o_gb_vsq        (gb_vsq),
      .i_gb_level      (gb_level),
      .i_gb_vlevel     (dvfs_vlevel),
      .i_gb_count      (gb_count),
      .i_gb_calm       (gb_calm),
      .i_gb_severe     (gb_severe),
      .i_gb_period_left(gb_period_left),
      .i_gb_raise_evt  (gb_raise_evt),
      .i_gb_lower_evt  (gb_lower_evt),
      .i_gb_max_evt    (gb_max_evt),
      .i_drp_cross     (drp_cross),
      .i_drp_tripped   (drp_tripped),
      .i_grp_level     (grp_level),
      .i_warn          (warn_flag),
      .i_warn_fast     (warn_fast),
      .i_warn_slow     (warn_slow),
      .i_warn_trip_evt (warn_trip_evt),
      .i_warn_hit_evt  (warn_hit_evt),
      .i_warn_unwarned_evt(warn_unwarned_evt),
      .i_cur_trip      (cur_trip),
      .i_cur_hold      (cur_hold),
      .i_cur_latest    (cur_latest),
      .i_therm_latest  (therm_latest),
      .i_therm_over    (therm_over),
      .i_tlm_missing   (tlm_missing),
      .i_tlm_oos       (tlm_oos),
      .i_est_valid     (est_valid),
      .i_est_total_mw  (est_total_mw),
      .i_est_dyn_mw    (est_dyn_mw),
      .i_est_leak_mw   (est_leak_mw),
      .i_avg_valid     (avg_valid),
      .i_avg_fast_mw   (avg_fast_mw),
      .i_avg_short_mw  (avg_short_mw),
      .i_avg_long_mw   (avg_long_mw),
      .i_cap_valid     (cap_valid),
      .i_grant_mw      (grant_mw),
      .i_cap_integ     (cap_integ),
      .i_cap_headroom  (cap_headroom),
      .i_cap_bind      (cap_bind),
      .i_cap_sat_hi    (cap_sat_hi),
      .i_cap_sat_lo    (cap_sat_lo),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_target  (alloc_target),
      .i_floor_sum     (floor_sum),
      .i_floor_limit   (floor_limit),
      .i_dvfs_busy     (dvfs_busy),
      .i_dvfs_vidx     (dvfs_vidx),
      .i_dvfs_fidx     (dvfs_fidx),
      .i_vreg_err      (vreg_err),
      .i_pll_err       (pll_err),
      .i_ack_unexpected(ack_unexpected),
      .o_evt_pop       (evt_pop),
      .o_evt_drop_clear(evt_drop_clear),
      .i_evt_head      (evt_head),
      .i_evt_fill      (evt_fill),
      .i_evt_dropped   (evt_dropped),
      .i_evt_overflow  (evt_overflow)
  );

  // Droop front end
  lat_droop_fe u_droop_fe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_drp_code(i_drp_code),
      .i_cfg     (drp_cfg),
      .i_timebase(timebase),
      .o_cross   (drp_cross),
      .o_tripped (drp_tripped),
      .o_severity(drp_severity),
      .o_evt_code(drp_evt_code),
      .o_evt_time(drp_evt_time)
  );

  // Droop event log, one flop stage off the front end outputs
  lat_evt_log u_evt_log (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cross     (drp_cross),
      .i_code      (drp_evt_code),
      .i_time      (drp_evt_time),
      .i_pop       (evt_pop),
      .i_drop_clear(evt_drop_clear),
      .o_head      (evt_head),
      .o_fill      (evt_fill),
      .o_dropped   (evt_dropped),
      .o_overflow  (evt_overflow)
  );

  // Early droop warning from the core issue rates
  lat_droop_warn u_droop_warn (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (warn_cfg),
      .i_issue_rate  (i_issue_rate),
      .i_core_pg     (i_core_pg),
      .i_cross       (drp_cross),
      .i_grp_level   (grp_level),
      .o_warn        (warn_flag),
      .o_fast        (warn_fast),
      .o_slow        (warn_slow),
      .o_trip_evt    (warn_trip_evt),
      .o_hit_evt     (warn_hit_evt),
      .o_unwarned_evt(warn_unwarned_evt)
  );

  // Droop response sequencer
  lat_droop_seq u_droop_seq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_drp_cfg  (drp_cfg),
      .i_ct_cfg   (ct_cfg),
      .i_warn_cfg (warn_cfg),
      .i_cross    (drp_cross),
      .i_tripped  (drp_tripped),
      .i_severity (drp_severity),
      .i_cur_trip (cur_trip),
      .i_cur_hold (cur_hold),
      .i_warn     (warn_flag),
      .o_level    (grp_level)
  );

  // Voltage guardband from the droop statistics
  lat_guardband u_guardband (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (gb_cfg),
      .i_epoch_start(epoch_start),
      .i_cross      (drp_cross),
      .i_tripped    (drp_tripped),
      .i_severity   (drp_severity),
      .o_level      (gb_level),
      .o_dom_level  (gb_dom_level),
      .o_count      (gb_count),
      .o_calm       (gb_calm),
      .o_severe     (gb_severe),
      .o_period_left(gb_period_left),
      .o_raise_evt  (gb_raise_evt),
      .o_lower_evt  (gb_lower_evt),
      .o_max_evt    (gb_max_evt)
  );

  // Current and thermal limiter
  lat_cur_therm u_cur_therm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (ct_cfg),
      .i_cur_valid   (i_cur_valid),
      .i_cur_sample  (i_cur_sample),
      .i_therm_valid (i_therm_valid),
      .i_therm_code  (i_therm_code),
      .o_cur_trip    (cur_trip),
      .o_cur_hold    (cur_hold),
      .o_cur_latest  (cur_latest),
      .o_therm_latest(therm_latest),
      .o_therm_over  (therm_over)
  );

  // Throttle distribution tree
  lat_thr_tree #(
      .NREQ(NF)
  ) u_thr_tree (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_thr_level         (grp_level),
      .i_epoch             (epoch_start),
      .i_ps_req            (ps_req),
      .i_ps_cmd            (ps_cmd),
      .o_ps_gnt            (ps_gnt),
      .o_core_thr_level    (o_core_thr_level),
      .o_core_thr_update   (o_core_thr_update),
      .o_core_pstate       (o_core_pstate),
      .o_core_pstate_update(o_core_pstate_update),
      .o_core_epoch        (o_core_epoch)
  );

  // Telemetry collection tree
  lat_tlm_tree u_tlm_tree (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_epoch_cycle(epoch_cycle),
      .i_tlm_valid  (i_tlm_valid),
      .i_tlm_data   (i_tlm_data),
      .i_core_pg    (i_core_pg),
      .o_beat       (tlm_beat),
      .o_missing    (tlm_missing),
      .o_oos        (tlm_oos)
  );

  // Power estimator
  lat_estimator u_estimator (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (est_cfg),
      .i_epoch_start(epoch_start),
      .i_epoch_cycle(epoch_cycle),
      .i_beat       (tlm_beat),
      .i_vrep       (vrep),
      .i_gb_scale   (gb_scale),
      .i_therm_code (therm_latest),
      .i_core_pg    (i_core_pg),
      .o_valid      (est_valid),
      .o_total_mw   (est_total_mw),
      .o_dyn_mw     (est_dyn_mw),
      .o_leak_mw    (est_leak_mw)
  );

  // Limit averager
  lat_limit_avg u_limit_avg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (avg_cfg),
      .i_est_valid(est_valid),
      .i_est_mw   (est_total_mw),
      .o_valid    (avg_valid),
      .o_fast_mw  (avg_fast_mw),
      .o_short_mw (avg_short_mw),
      .o_long_mw  (avg_long_mw)
  );

  // Capping controller
  lat_cap_ctrl u_cap_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cap_cfg),
      .i_ct_cfg      (ct_cfg),
      .i_avg_valid   (avg_valid),
      .i_fast_mw     (avg_fast_mw),
      .i_short_mw    (avg_short_mw),
      .i_long_mw     (avg_long_mw),
      .i_cur_latest  (cur_latest),
      .i_therm_latest(therm_latest),
      .i_floor_sum   (floor_sum),
      .o_valid       (cap_valid),
      .o_grant_mw    (grant_mw),
      .o_integ       (cap_integ),
      .o_headroom    (cap_headroom),
      .o_bind        (cap_bind),
      .o_sat_hi      (cap_sat_hi),
      .o_sat_lo      (cap_sat_lo)
  );

  // Allocator and DVFS sequencer
  // One macro holds the wiring, because both builds connect their own modules
  // to the same nets. The generate blocks keep their names, which the layout
  // partitions use (g_rail.u_alloc, g_ivr.u_alloc).
`define LAT_BUILD_UNITS(ALLOC, DVFS) \
    ALLOC u_alloc ( \
        .i_clk        (i_clk), \
        .i_rst_n      (i_rst_n), \
        .i_cfg        (alloc_cfg), \
        .i_epoch_start(epoch_start), \
        .i_grant_valid(cap_valid), \
        .i_grant_mw   (grant_mw), \
        .i_core_pg    (i_core_pg), \
        .o_valid      (alloc_valid), \
        .o_target     (alloc_target), \
        .o_floor_sum  (floor_sum), \
        .o_floor_limit(floor_limit) \
    ); \
 \
    DVFS u_dvfs ( \
        .i_clk           (i_clk), \
        .i_rst_n         (i_rst_n), \
        .i_cfg           (dvfs_cfg), \
        .i_epoch_start   (epoch_start), \
        .i_epoch_cycle   (epoch_cycle), \
        .i_vreg_err_clr  (vreg_err_clr), \
        .i_pll_err_clr   (pll_err_clr), \
        .i_target_valid  (alloc_valid), \
        .i_target        (alloc_target), \
        .i_gb_level      (gb_dom_level), \
        .i_gb_step       (gb_step), \
        .o_vreg_req      (o_vreg_req), \
        .o_vreg_code     (o_vreg_code), \
        .i_vreg_ack      (vreg_ack_sync), \
        .o_pll_req       (o_pll_req), \
        .o_pll_code      (o_pll_code), \
        .i_pll_ack       (pll_ack_sync), \
        .o_ps_req        (ps_req), \
        .o_ps_cmd        (ps_cmd), \
        .i_ps_gnt        (ps_gnt), \
        .o_vrep          (vrep), \
        .o_vidx          (dvfs_vidx), \
        .o_vlevel        (dvfs_vlevel), \
        .o_fidx          (dvfs_fidx), \
        .o_vreg_err      (vreg_err), \
        .o_pll_err       (pll_err), \
        .o_busy          (dvfs_busy), \
        .o_ack_unexpected(ack_unexpected) \
    );

  // Select the build's modules
  if (VARIANT == VARIANT_IVR) begin : g_ivr
    `LAT_BUILD_UNITS(lat_alloc_ivr, lat_dvfs_ivr)
  end else begin : g_rail
    `LAT_BUILD_UNITS(lat_alloc_rail, lat_dvfs_rail)
  end

`undef LAT_BUILD_UNITS

  // Top-level invariants
`ifndef SYNTHESIS
  a_pready_access_only :
  assert property (@(posedge i_clk) o_pready |-> i_psel && i_penable && i_rst_n);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);

  a_prdata_read_only :
  assert property (@(posedge i_clk) !(o_pready && !i_pwrite) |-> o_prdata == '0);

  a_irq_registered_or :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == |(u_regs.irq_status_r & u_regs.irq_enable_r));

  a_evt_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_fill <= evt_fill_t'(EVT_LOG_DEPTH));

  a_core_epoch_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_core_epoch == '0) || (o_core_epoch == '1));

  a_core_epoch_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_epoch[0] == (epoch_cycle == epoch_cycle_t'(3)));

  for (genvar c = 0; c < NCORE; c++) begin : g_core_check
    a_thr_level_with_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && (o_core_thr_level[c] != $past(
        o_core_thr_level[c]
    )) |-> o_core_thr_update[c]);
  end

  for (genvar d = 0; d < NV; d++) begin : g_vreg_check
    a_vreg_code_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && o_vreg_req[d] && $past(
        o_vreg_req[d]
    ) |-> $stable(
        o_vreg_code[d]
    ));
  end

  for (genvar f = 0; f < NF; f++) begin : g_pll_check
    a_pll_code_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && o_pll_req[f] && $past(
        o_pll_req[f]
    ) |-> $stable(
        o_pll_code[f]
    ));
  end

  // Group sources as the sequencer sees them, the droop scope delayed to its sample
  logic                              drp_scope_d1_r;
  logic                              drp_scope_d2_r;
  thr_lane_t                         drp_reach;
  thr_lane_t                         warn_reach;
  thr_lane_t                         quiet_cap;
  thr_lane_t                 [3:0]   drp_reach_r;
  thr_lane_t                 [3:0]   warn_reach_r;
  thr_lane_t                 [3:0]   quiet_cap_r;

  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      logic source;
      drp_reach[g]  = '0;
      warn_reach[g] = '0;
      source        = cur_trip[g];
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!drp_scope_d2_r || k / (NCLUSTER / NGROUP) == g) begin
          if (drp_cross[k] && drp_severity[k] > drp_reach[g]) begin
            drp_reach[g] = drp_severity[k];
          end
          if (drp_cross[k] || (drp_tripped[k] && drp_severity[k] > grp_level[g])) begin
            source = 1'b1;
          end
        end
        if (warn_flag[k] && (!warn_cfg.scope_group || k / (NCLUSTER / NGROUP) == g)) begin
          warn_reach[g] = warn_cfg.level;
        end
      end
      if (warn_reach[g] > grp_level[g]) begin
        source = 1'b1;
      end
      quiet_cap[g] = source ? '1 : grp_level[g];
    end
  end

  // Keep each cycle's sources until the ports show the level they produce.
  // The checks read flops rather than |-> ##4, because Verilator 5.052 was seen to apply the
  // antecedent of one iteration of a generate loop to another one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drp_scope_d1_r <= 1'b0;
      drp_scope_d2_r <= 1'b0;
      drp_reach_r    <= '0;
      warn_reach_r   <= '0;
      quiet_cap_r    <= '1;
    end else begin
      drp_scope_d1_r <= drp_cfg.scope_group;
      drp_scope_d2_r <= drp_scope_d1_r;
      drp_reach_r[3:1] <= drp_reach_r[2:0];
      drp_reach_r[0]   <= drp_reach;
      warn_reach_r[3:1] <= warn_reach_r[2:0];
      warn_reach_r[0]   <= warn_reach;
      quiet_cap_r[3:1] <= quiet_cap_r[2:0];
      quiet_cap_r[0]   <= quiet_cap;
    end
  end

  // Crossings and warning flags reach the ports four cycles after the sequencer sees them
  for (genvar c = 0; c < NCORE; c++) begin : g_source_check
    localparam int GROUP = c / (NCORE / NGROUP);

    a_droop_at_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_core_thr_level[c] >= drp_reach_r[3][GROUP]);

    a_warn_at_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_core_thr_level[c] >= warn_reach_r[3][GROUP]);

    a_rise_from_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_core_thr_level[c] <= quiet_cap_r[3][GROUP]);
  end
`endif

endmodule
