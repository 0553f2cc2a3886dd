// Test plan cover points

// Droop levels, ramps and trip sources
module lat_droop_seq_cover
  import lat_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input drp_cfg_t                       i_drp_cfg,
    input logic      [NCLUSTER-1:0]       i_cross,
    input logic      [   NRAIL-1:0]       i_cur_trip,
    input thr_lane_t                      i_level,
    input logic      [  NGROUP-1:0]       i_trip,
    input logic      [  NGROUP-1:0]       i_escalate,
    input logic      [  NGROUP-1:0]       i_hold,
    input logic      [  NGROUP-1:0]       i_step_down,
    input logic      [  NGROUP-1:0][15:0] i_count
);
  logic [7:0] level_seen;
  logic       release_step;
  logic       release_to_zero;
  logic       escalate_raised;
  logic       trip_in_ramp;

  // Summarize the four channels
  always_comb begin
    level_seen      = '0;
    release_step    = 1'b0;
    release_to_zero = 1'b0;
    escalate_raised = 1'b0;
    trip_in_ramp    = 1'b0;
    for (int g = 0; g < NGROUP; g++) begin
      level_seen[i_level[g]] = 1'b1;
      if (!i_trip[g] && !i_escalate[g] && !i_hold[g] && i_level[g] != '0 && i_step_down[g]) begin
        release_step = 1'b1;
        if (i_level[g] == thr_level_t'(1)) release_to_zero = 1'b1;
      end
      if (i_escalate[g] && !i_trip[g] && i_level[g] != '0) escalate_raised = 1'b1;
      if (i_trip[g] && i_count[g] != '0) trip_in_ramp = 1'b1;
    end
  end

  c_level_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_seen[1]);
  c_level_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_seen[2]);
  c_level_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_seen[3]);
  c_level_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_seen[4]);
  c_level_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_seen[5]);
  c_level_6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_seen[6]);
  c_level_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_seen[7]);
  c_release_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) release_step);
  c_release_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) release_to_zero);
  c_release_zero_dwell :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      release_step && i_drp_cfg.release_dwell == '0);
  c_escalate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) escalate_raised);
  c_trip_in_ramp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) trip_in_ramp);
  c_trip_droop_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cross != '0 && i_cur_trip == '0);
  c_trip_current_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cross == '0 && i_cur_trip != '0);
  c_trip_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cross != '0 && i_cur_trip != '0);
  c_scope_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cross != '0 && i_drp_cfg.scope_group);
endmodule

// Current hold and thermal limits
module lat_cur_therm_cover
  import lat_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [   NRAIL-1:0] i_cur_hold,
    input logic [NCLUSTER-1:0] i_therm_over
);
  c_cur_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cur_hold != '0);
  c_cur_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cur_hold != '0 ##1 i_cur_hold == '0);
  c_therm_over :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_therm_over != '0);
endmodule

// Throttle tree command modes
module lat_thr_tree_cover
  import lat_pkg::*;
#(
    parameter int NREQ = 16
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic    [ NREQ-1:0] i_ps_req,
    input logic                i_gnt_any,
    input ps_cmd_t             i_gnt_cmd,
    input logic    [NCORE-1:0] i_thr_update,
    input logic    [NCORE-1:0] i_ps_update
);
  c_mode_core :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt_any && i_gnt_cmd.mode == PS_MODE_CORE);
  c_mode_cluster :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gnt_any && i_gnt_cmd.mode == PS_MODE_CLUSTER);
  c_mode_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gnt_any && i_gnt_cmd.mode == PS_MODE_GROUP);
  c_mode_bcast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gnt_any && i_gnt_cmd.mode == PS_MODE_BCAST);
  c_contention :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !$onehot0(i_ps_req));
  c_throttle_with_pstate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_thr_update & i_ps_update) != '0);
endmodule

// Telemetry slot absence and errors
module lat_tlm_tree_cover
  import lat_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input tlm_beat_t             i_beat,
    input logic      [NCORE-1:0] i_missing,
    input logic      [NCORE-1:0] i_oos
);
  c_beat_absent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_beat.valid && i_beat.absent);
  c_beat_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_missing != '0);
  c_beat_out_of_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_oos != '0);
endmodule

// Capping clamps and saturation
module lat_cap_ctrl_cover
  import lat_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_publish,
    input logic       i_sat_hi,
    input logic       i_sat_lo,
    input logic       i_hold,
    input logic       i_integ_above,
    input logic       i_integ_below,
    input logic [4:0] i_bind,
    input logic       i_range_empty
);
  c_sat_hi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_publish && i_sat_hi);
  c_sat_lo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_publish && i_sat_lo);
  c_antiwindup_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_publish && i_hold);
  c_integ_clamp_hi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_publish && i_integ_above);
  c_integ_clamp_lo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_publish && i_integ_below);
  c_no_limit_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_publish && i_bind == 5'd31);
  c_floor_above_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_publish && i_range_empty);
endmodule

// Allocator floors, ceilings and level search
module lat_alloc_level_cover #(
    parameter int N = 16
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_done,
    input logic [N-1:0]       i_present,
    input logic [N-1:0][15:0] i_floor,
    input logic [N-1:0][15:0] i_ceil,
    input logic [N-1:0][15:0] i_alloc,
    input logic               i_pass_end,
    input logic               i_trial_pass,
    input logic               i_last_bit,
    input logic               i_keep
);
  logic floor_held;
  logic ceil_held;

  // Find domains pinned to a bound
  always_comb begin
    floor_held = 1'b0;
    ceil_held  = 1'b0;
    for (int k = 0; k < N; k++) begin
      if (i_present[k] && i_floor[k] != '0 && i_alloc[k] == i_floor[k]) floor_held = 1'b1;
      if (i_present[k] && i_ceil[k] != '1 && i_alloc[k] == i_ceil[k] && i_ceil[k] > i_floor[k])
        ceil_held = 1'b1;
    end
  end

  c_floor_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && floor_held);
  c_ceiling_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && ceil_held);
  c_domain_absent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_present != '1);

  // Count trial passes only, because the floor pass also ends with the bit counter at zero
  c_last_bit_rejected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_end && i_trial_pass && i_last_bit && !i_keep);
endmodule

// Allocator floor limit
module lat_alloc_top_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_floor_limit
);
  c_floor_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_floor_limit);
endmodule

// Allocator remainder promotion walk
module lat_alloc_promote_cover #(
    parameter int N = 16,
    parameter int LANES = 4,
    parameter int LANE_SUM_W = 22,
    parameter int SLACK_W = 26
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_start,
    input logic                               i_negative,
    input logic                               i_enable,
    input logic                               i_row_open,
    input logic [      N-1:0]                 i_cand,
    input logic                               i_compare,
    input logic                               i_compare_last,
    input logic [  LANES-1:0]                 i_lane_cand,
    input logic [  LANES-1:0]                 i_fits,
    input logic [  LANES-1:0][LANE_SUM_W-1:0] i_prefix,
    input logic [SLACK_W-1:0]                 i_slack,
    input logic                               i_done,
    input logic [      N-1:0]                 i_promote
);
  logic negative_r;
  logic first_beat_r;
  logic stopped_r;
  logic stop_here;
  logic exact_fit;

  // Keep the remainder sign and the walk progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      negative_r   <= 1'b0;
      first_beat_r <= 1'b0;
      stopped_r    <= 1'b0;
    end else if (i_start) begin
      negative_r   <= i_negative;
      first_beat_r <= 1'b1;
      stopped_r    <= 1'b0;
    end else if (i_compare) begin
      first_beat_r <= 1'b0;
      if (stop_here) stopped_r <= 1'b1;
    end
  end

  // Find the first candidate that does not fit, and a prefix that meets the remainder exactly
  always_comb begin
    stop_here = i_compare && i_enable && !stopped_r && (i_lane_cand & ~i_fits) != '0;
    exact_fit = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      if (i_compare && i_fits[i] && SLACK_W'(i_prefix[i]) == i_slack) exact_fit = 1'b1;
    end
  end

  c_promote_some :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_promote != '0 && i_promote != i_cand);
  c_promote_all :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_cand != '0 && i_promote == i_cand);
  c_promote_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done && i_enable && i_cand != '0 && i_promote == '0);
  c_promote_exact :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exact_fit);
  c_promote_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && negative_r);

  // Walk shape
  c_walk_row_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done && i_enable && i_row_open && i_cand != '0);
  c_walk_stop_first_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_here && first_beat_r);
  c_walk_stop_last_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_here && i_compare_last);
endmodule

// DVFS handshake states and faults
module lat_dvfs_hs_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] i_state,
    input logic       i_start,
    input logic       i_ack,
    input logic       i_timeout,
    input logic       i_retry,
    input logic       i_held,
    input logic       i_err_clr,
    input logic       i_unexpected
);
  localparam logic [2:0] ST_GAP = 3'd0;
  localparam logic [2:0] ST_LOW = 3'd1;
  localparam logic [2:0] ST_IDLE = 3'd2;
  localparam logic [2:0] ST_RISE = 3'd3;
  localparam logic [2:0] ST_FALL = 3'd4;
  localparam logic [2:0] ST_ERR = 3'd5;

  logic fall_timeout_r;

  // Remember a timeout in Fall until the retry rises
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fall_timeout_r <= 1'b0;
    end else if (i_timeout) begin
      fall_timeout_r <= i_state == ST_FALL;
    end else if (i_state == ST_RISE || i_state == ST_IDLE || i_state == ST_ERR) begin
      fall_timeout_r <= 1'b0;
    end
  end

  // States, each reached other than by the reset sequence
  c_state_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state != ST_GAP ##1 i_state == ST_GAP);
  c_state_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ST_LOW && i_held);
  c_state_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state == ST_FALL ##1 i_state == ST_IDLE);
  c_state_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ST_RISE);
  c_state_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ST_FALL);
  c_state_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ST_ERR);

  // Transitions of note
  c_start_ack_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ST_IDLE && i_start && i_ack);
  c_retry_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state == ST_LOW && i_held && i_retry && !i_ack);
  c_retry_after_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ST_RISE && fall_timeout_r);

  // Faults
  c_timeout_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_state == ST_RISE);
  c_timeout_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_state == ST_FALL);
  c_timeout_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_state == ST_LOW && i_held);
  c_timeout_low_unrequested :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_timeout && i_state == ST_LOW && !i_held);
  c_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && !i_retry);
  c_retry_fails :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_retry);
  c_error_cleared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ST_ERR && i_err_clr);
  c_clear_ignored :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state != ST_ERR && i_err_clr);
  c_ack_in_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ST_GAP && i_ack);
  c_unexpected_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_unexpected);
  c_unexpected_once :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unexpected ##1 i_state == ST_IDLE && i_ack && !i_unexpected);
endmodule

// Handshake faults and request choices of a regulator or PLL domain
`define LAT_DOMAIN_COVER_INPUTS \
    input logic i_clk, \
    input logic i_rst_n, \
    input logic i_enable, \
    input logic i_rise, \
    input logic i_fall, \
    input logic i_low, \
    input logic i_timeout, \
    input logic i_retry, \
    input logic i_err, \
    input logic i_err_clr, \
    input logic i_unexpected, \
    input logic i_idle, \
    input logic i_start, \
    input logic i_boot, \
    input logic i_fresh, \
    input logic i_want, \
    input logic i_fits, \
    input logic i_up, \
    input logic i_down, \
    input logic i_acked

`define LAT_DOMAIN_COVERS(KIND) \
  c_``KIND``_timeout_rise : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_rise); \
  c_``KIND``_timeout_fall : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_fall); \
  c_``KIND``_timeout_low : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_low); \
  c_``KIND``_error : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_retry); \
  c_``KIND``_error_in_boot : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout && i_retry && i_boot); \
  c_``KIND``_error_cleared : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err && i_err_clr); \
  c_``KIND``_unexpected : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_unexpected); \
  c_``KIND``_boot_start : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_boot); \
  c_``KIND``_fresh_start : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_fresh); \
  c_``KIND``_raise : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_boot && !i_fresh && i_up); \
  c_``KIND``_lower : \
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_boot && !i_fresh && i_down);

// Regulator domain
module lat_dvfs_vreg_cover (
    `LAT_DOMAIN_COVER_INPUTS,
    input logic i_hold,
    input logic i_epoch_last
);
  logic waiting;
  assign waiting = i_enable && i_idle && i_want;

  `LAT_DOMAIN_COVERS(vreg)
  c_vreg_wait_fit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) waiting && !i_hold && !i_fits);
  c_vreg_wait_epoch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) waiting && i_hold && i_fits);
  c_vreg_ack_last_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acked && i_epoch_last);
endmodule

// PLL domain
module lat_dvfs_pll_cover (
    `LAT_DOMAIN_COVER_INPUTS,
    input logic i_vnormal,
    input logic i_vstart,
    input logic i_ps_req,
    input logic i_ps_gnt
);
  logic normal;
  assign normal = !i_boot && !i_fresh;

  `LAT_DOMAIN_COVERS(pll)
  c_pll_wait_voltage :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_idle && normal && i_up && (!i_fits || !i_vnormal));
  c_pll_yield_to_vreg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_idle && i_want && !i_ps_req && i_vstart);
  c_pll_wait_command :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enable && i_idle && i_want && i_ps_req);
  c_pll_lock_in_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acked && i_ps_req && i_ps_gnt);
endmodule

`undef LAT_DOMAIN_COVER_INPUTS
`undef LAT_DOMAIN_COVERS

// Event log fill, drops and pops
module lat_evt_log_cover
  import lat_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input evt_fill_t                  i_fill,
    input evt_fill_t                  i_written,
    input logic                       i_overflow,
    input logic                       i_pop,
    input logic                       i_drop_clear,
    input logic      [EVT_DROP_W-1:0] i_dropped
);
  c_evt_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fill == evt_fill_t'(EVT_LOG_DEPTH));
  c_evt_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overflow);
  c_evt_drop_with_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overflow && i_pop);
  c_evt_drop_partial :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overflow && i_written != '0);
  c_evt_drop_on_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overflow && i_drop_clear);
  c_evt_drop_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dropped == '1);
  c_evt_multi_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_written > evt_fill_t'(1));
  c_evt_pop_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop && i_fill == evt_fill_t'(1) && i_written == '0);
endmodule

// Early droop warning trips, releases, blanking and statistics
module lat_droop_warn_cover
  import lat_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input warn_cfg_t                         i_cfg,
    input logic                              i_seeded,
    input warn_avg_t   [NCLUSTER-1:0]        i_fast,
    input warn_avg_t   [NCLUSTER-1:0]        i_slow,
    input logic        [NCLUSTER-1:0]        i_rise_ge,
    input logic        [NCLUSTER-1:0]        i_trip,
    input logic        [NCLUSTER-1:0]        i_warn,
    input logic        [NCLUSTER-1:0]        i_warn_nxt,
    input warn_count_t [NCLUSTER-1:0]        i_hold,
    input warn_count_t [  NGROUP-1:0]        i_blank,
    input logic        [NCLUSTER-1:0]        i_stat_trip,
    input logic        [NCLUSTER-1:0]        i_stat_cross,
    input logic        [NCLUSTER-1:0]        i_credit,
    input logic        [NCLUSTER-1:0]        i_hit,
    input logic        [NCLUSTER-1:0]        i_unwarned
);
  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;

  logic [NCLUSTER-1:0] armed_rise;
  logic [NCLUSTER-1:0] blanked_rise;
  logic [NCLUSTER-1:0] rise_off;
  logic [NCLUSTER-1:0] rearm;
  logic [NCLUSTER-1:0] full;
  logic [  NGROUP-1:0] group_trip;
  logic [NCLUSTER-1:0] hold_end_r;
  logic [  NGROUP-1:0] blank_end_r;
  logic [         1:0] fast_shift_r;
  logic [         2:0] slow_shift_r;

  // Summarize the clusters and groups
  always_comb begin
    group_trip = '0;
    for (int k = 0; k < NCLUSTER; k++) begin
      rise_off[k]     = i_cfg.rise[k] == '0;
      armed_rise[k]   = i_cfg.enable && !rise_off[k] && !i_warn[k] && i_rise_ge[k];
      blanked_rise[k] = armed_rise[k] && i_blank[k/CLUSTERS_PER_GROUP] != '0;
      rearm[k]        = i_cfg.enable && !rise_off[k] && i_warn[k] && !i_warn_nxt[k];
      full[k]         = i_fast[k] == warn_avg_t'(256 * 60) || i_slow[k] == warn_avg_t'(256 * 60);
      if (i_trip[k]) group_trip[k/CLUSTERS_PER_GROUP] = 1'b1;
    end
  end

  // Hold and blanking counts in their last cycle, and the shifts of the cycle before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_end_r   <= '0;
      blank_end_r  <= '0;
      fast_shift_r <= '0;
      slow_shift_r <= '0;
    end else begin
      for (int k = 0; k < NCLUSTER; k++) hold_end_r[k] <= i_warn[k] && i_hold[k] == warn_count_t'(1);
      for (int g = 0; g < NGROUP; g++) blank_end_r[g] <= i_blank[g] == warn_count_t'(1);
      fast_shift_r <= i_cfg.fast_shift;
      slow_shift_r <= i_cfg.slow_shift;
    end
  end

  c_warn_trip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trip != '0);
  c_warn_trip_hold_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trip != '0 && i_cfg.hold == '0);
  c_warn_rearm_after_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (hold_end_r & rearm) != '0);
  c_warn_release_rise_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.enable && (i_warn & rise_off) != '0);
  c_warn_release_disable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cfg.enable && i_warn != '0);
  c_warn_blanked_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) blanked_rise != '0);
  c_warn_blank_end_trip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (blank_end_r & group_trip) != '0);
  c_warn_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hit != '0);
  c_warn_unwarned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_unwarned != '0);
  c_warn_credit_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_stat_trip & i_credit & ~i_hit) != '0);
  c_warn_same_sample :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_stat_trip & i_stat_cross) != '0);
  c_warn_average_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full != '0);
  c_warn_shift_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seeded && (i_cfg.fast_shift != fast_shift_r || i_cfg.slow_shift != slow_shift_r));
endmodule

// Lock bits and event log reads
module lat_regs_evt_cover
  import lat_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [NLOCK-1:0] i_lock,
    input logic             i_read_empty
);
  c_lock_drp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lock[LOCK_DRP]);
  c_lock_ct :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lock[LOCK_CT]);
  c_lock_lim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lock[LOCK_LIM]);
  c_lock_cap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lock[LOCK_CAP]);
  c_lock_est :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lock[LOCK_EST]);
  c_lock_alloc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lock[LOCK_ALLOC]);
  c_lock_dvfs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lock[LOCK_DVFS]);
  c_evt_read_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_read_empty);
endmodule

// Commit timing against the window boundaries
module lat_regs_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_commit,
    input logic [2:0] i_boundary,
    input logic [2:0] i_pending,
    input logic       i_locked_write,
    input logic       i_locked_commit,
    input logic       i_vf_error_write
);
  c_commit_before_epoch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit ##1 i_boundary[0]);
  c_commit_on_epoch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_boundary[0]);
  c_commit_after_epoch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_boundary[0] ##1 i_commit);
  c_commit_before_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit ##1 i_boundary[1]);
  c_commit_on_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_boundary[1]);
  c_commit_after_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_boundary[1] ##1 i_commit);
  c_commit_before_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit ##1 i_boundary[2]);
  c_commit_on_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_boundary[2]);
  c_commit_after_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_boundary[2] ##1 i_commit);
  c_commit_while_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_pending != '0);
  c_commit_on_pending_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit && (i_pending & i_boundary) != '0);
  c_write_locked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_locked_write);
  c_commit_locked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_locked_commit);
  c_vf_write_domain_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_vf_error_write);
endmodule

// Attach the cover modules
bind lat_droop_seq lat_droop_seq_cover u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_drp_cfg  (i_drp_cfg),
    .i_cross    (i_cross),
    .i_cur_trip (i_cur_trip),
    .i_level    (level_r),
    .i_trip     (trip),
    .i_escalate (escalate),
    .i_hold     (hold),
    .i_step_down(step_down),
    .i_count    (count_r)
);

bind lat_droop_warn lat_droop_warn_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (i_cfg),
    .i_seeded    (seeded_r),
    .i_fast      (fast_r),
    .i_slow      (slow_r),
    .i_rise_ge   (rise_ge),
    .i_trip      (trip),
    .i_warn      (warn_r),
    .i_warn_nxt  (warn_nxt),
    .i_hold      (hold_r),
    .i_blank     (blank_r),
    .i_stat_trip (trip_r),
    .i_stat_cross(cross_r),
    .i_credit    (credit_r),
    .i_hit       (hit),
    .i_unwarned  (unwarned)
);

bind lat_cur_therm lat_cur_therm_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cur_hold  (hold_r),
    .i_therm_over(o_therm_over)
);

bind lat_thr_tree lat_thr_tree_cover #(
    .NREQ(NREQ)
) u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ps_req    (i_ps_req),
    .i_gnt_any   (gnt_any),
    .i_gnt_cmd   (gnt_cmd),
    .i_thr_update(o_core_thr_update),
    .i_ps_update (o_core_pstate_update)
);

bind lat_tlm_tree lat_tlm_tree_cover u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_beat   (o_beat),
    .i_missing(o_missing),
    .i_oos    (o_oos)
);

bind lat_cap_ctrl lat_cap_ctrl_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_publish    (publish),
    .i_sat_hi     (sat_hi_r),
    .i_sat_lo     (sat_lo_r),
    .i_hold       (hold_r),
    .i_integ_above(integ_next > integ_hi),
    .i_integ_below(integ_next < integ_lo),
    .i_bind       (bind_r),
    .i_range_empty(lo_raw > hi_raw)
);

bind lat_alloc_level lat_alloc_level_cover #(
    .N(N)
) u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_done      (o_done),
    .i_present   (i_present),
    .i_floor     (i_floor),
    .i_ceil      (i_ceil),
    .i_alloc     (o_alloc),
    .i_pass_end  (pass_end),
    .i_trial_pass(pass_r != '0),
    .i_last_bit  (bit_r == '0),
    .i_keep      (keep)
);

bind lat_alloc_promote lat_alloc_promote_cover #(
    .N         (N),
    .LANES     (LANES),
    .LANE_SUM_W(LANE_SUM_W),
    .SLACK_W   (SLACK_W)
) u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start       (i_start),
    .i_negative    (i_remain < 0),
    .i_enable      (enable_r),
    .i_row_open    (lane0_r == '0),
    .i_cand        (i_cand),
    .i_compare     (tail_valid),
    .i_compare_last(tail_last),
    .i_lane_cand   (tail_cand),
    .i_fits        (fits),
    .i_prefix      (tail_sum),
    .i_slack       (slack_r),
    .i_done        (o_done),
    .i_promote     (o_promote)
);

bind lat_dvfs_hs lat_dvfs_hs_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_state     (state_r),
    .i_start     (i_start),
    .i_ack       (i_ack),
    .i_timeout   (timeout),
    .i_retry     (retry_r),
    .i_held      (held_r),
    .i_err_clr   (i_err_clr),
    .i_unexpected(o_unexpected)
);

// Connections the regulator and PLL domains share, their handshake engine is u_hs
`define LAT_DOMAIN_COVER_PORTS \
    .i_clk       (i_clk), \
    .i_rst_n     (i_rst_n), \
    .i_enable    (i_enable), \
    .i_rise      (u_hs.state_r == u_hs.ST_RISE), \
    .i_fall      (u_hs.state_r == u_hs.ST_FALL), \
    .i_low       (u_hs.state_r == u_hs.ST_LOW), \
    .i_timeout   (u_hs.timeout), \
    .i_retry     (u_hs.retry_r), \
    .i_err       (hs_err), \
    .i_err_clr   (i_err_clr), \
    .i_unexpected(o_unexpected), \
    .i_idle      (hs_idle), \
    .i_start     (start), \
    .i_boot      (boot_r), \
    .i_fresh     (fresh), \
    .i_want      (want), \
    .i_fits      (fits), \
    .i_acked     (hs_acked)

bind lat_dvfs_vdom lat_dvfs_vreg_cover u_cover (
    `LAT_DOMAIN_COVER_PORTS,
    .i_hold      (hold_r),
    .i_up        (want_idx > vidx_r),
    .i_down      (want_idx < vidx_r),
    .i_epoch_last(i_epoch_cycle == EPOCH_LAST)
);

bind lat_dvfs_fdom lat_dvfs_pll_cover u_cover (
    `LAT_DOMAIN_COVER_PORTS,
    .i_vnormal   (i_vnormal),
    .i_vstart    (i_vstart),
    .i_up        (target > fidx_r),
    .i_down      (target < fidx_r),
    .i_ps_req    (ps_req_r),
    .i_ps_gnt    (i_ps_gnt)
);

`undef LAT_DOMAIN_COVER_PORTS

bind lat_regs lat_regs_cover u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_commit(commit_write),
    .i_boundary(group_boundary),
    .i_pending(pending_r),
    .i_locked_write(access && i_pwrite && setup_ok_r && decode_r.mapped && group_locked),
    .i_locked_commit (access && i_pwrite && setup_ok_r && group_locked
        && !decode_r.warn && paddr_word == ADDR_LIM_COMMIT[11:2]),
    .i_vf_error_write(access && i_pwrite && setup_ok_r && decode_r.vf_entry && domain_error
        && !o_dvfs_cfg.enable && !i_dvfs_busy)
);

bind lat_evt_log lat_evt_log_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_fill      (fill_r),
    .i_written   (written),
    .i_overflow  (o_overflow),
    .i_pop       (i_pop),
    .i_drop_clear(i_drop_clear),
    .i_dropped   (drop_count_r)
);

bind lat_regs_evt lat_regs_evt_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_lock      (lock_r),
    .i_read_empty(i_read_setup && !evt_held && i_addr == ADDR_DRP_EVENT_LOG[11:2])
);

`ifdef LAT_VARIANT_IVR
bind lat_alloc_ivr lat_alloc_top_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_floor_limit(o_floor_limit)
);
`else
bind lat_alloc_rail lat_alloc_top_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_floor_limit(o_floor_limit)
);
`endif

// Guardband levels, raises, lowers, limits and period
module lat_guardband_cover
  import lat_cfg_pkg::*;
  import lat_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_epoch_start,
    input logic                     i_enable,
    input logic                     i_enable_in_force,
    input logic                     i_enable_now,
    input logic                     i_period_end,
    input logic      [         8:0] i_period_left,
    input logic      [         7:0] i_period,
    input gb_level_t                i_min_level,
    input gb_level_t                i_max_level,
    input gb_level_t                i_level_lo,
    input logic      [NCLUSTER-1:0] i_cross,
    input logic      [NCLUSTER-1:0] i_tripped,
    input logic      [NCLUSTER-1:0] i_severe_hit,
    input logic      [NCLUSTER-1:0] i_count_clear,
    input gb_count_t                i_low,
    input gb_count_t [NCLUSTER-1:0] i_count,
    input gb_calm_t  [NCLUSTER-1:0] i_calm,
    input logic      [NCLUSTER-1:0] i_raise,
    input logic      [NCLUSTER-1:0] i_raise_at_max,
    input logic      [NCLUSTER-1:0] i_severe,
    input logic      [NCLUSTER-1:0] i_lower_rule,
    input gb_level_t [NCLUSTER-1:0] i_level,
    input gb_level_t [NCLUSTER-1:0] i_level_want,
    input gb_level_t [NCLUSTER-1:0] i_level_nxt
);
  logic [NCLUSTER-1:0] cross_seen_r;
  logic [GB_LEVELS-1:0] entered;
  logic severe_raise;
  logic count_raise;
  logic lowered;
  logic clamp_down;
  logic clamp_up;
  logic forced_max;
  logic severe_late;
  logic cross_on_boundary;
  logic cross_on_clear;
  logic severe_on_clear;
  logic count_saturated;
  logic calm_lost;

  // Remember a crossing until the cluster is no longer tripped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cross_seen_r <= '0;
    end else begin
      cross_seen_r <= (cross_seen_r | i_cross) & i_tripped;
    end
  end

  // Gather the per-cluster cases
  always_comb begin
    entered           = '0;
    severe_raise      = 1'b0;
    count_raise       = 1'b0;
    lowered           = 1'b0;
    clamp_down        = 1'b0;
    clamp_up          = 1'b0;
    forced_max        = 1'b0;
    severe_late       = 1'b0;
    cross_on_boundary = 1'b0;
    cross_on_clear    = 1'b0;
    severe_on_clear   = 1'b0;
    count_saturated   = 1'b0;
    calm_lost         = 1'b0;
    for (int k = 0; k < NCLUSTER; k++) begin
      if (i_level_nxt[k] != i_level[k]) entered[i_level_nxt[k]] = 1'b1;
      if (i_raise[k] && i_severe[k] && i_level_nxt[k] > i_level[k]) severe_raise = 1'b1;
      if (i_raise[k] && !i_severe[k] && i_level_nxt[k] > i_level[k]) count_raise = 1'b1;
      if (i_lower_rule[k] && i_level_nxt[k] < i_level[k]) lowered = 1'b1;
      if (i_epoch_start && i_enable) begin
        if (i_level_want[k] > i_max_level) clamp_down = 1'b1;
        if (i_level_want[k] < i_level_lo) clamp_up = 1'b1;
      end
      if (i_epoch_start && !i_enable && i_level[k] != i_max_level) forced_max = 1'b1;
      if (i_enable_now && i_severe_hit[k] && !i_severe[k] && !i_cross[k] && cross_seen_r[k]) begin
        severe_late = 1'b1;
      end
      if (i_epoch_start && i_enable_now && i_cross[k]) begin
        cross_on_boundary = 1'b1;
        if (i_count_clear[k]) cross_on_clear = 1'b1;
      end
      if (i_epoch_start && i_enable_now && i_severe_hit[k] && i_count_clear[k]) begin
        severe_on_clear = 1'b1;
      end
      if (i_count[k] == '1 && i_cross[k] && !i_count_clear[k]) count_saturated = 1'b1;
      if (i_period_end && !i_raise[k] && i_calm[k] != '0 && i_count[k] > i_low) calm_lost = 1'b1;
    end
  end

  // Levels entered after reset
  c_gb_level_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) entered[0]);
  c_gb_level_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) entered[1]);
  c_gb_level_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) entered[2]);
  c_gb_level_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) entered[3]);

  // Raises
  c_gb_count_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count_raise);
  c_gb_severe_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) severe_raise);
  c_gb_severe_after_cross :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) severe_late);
  c_gb_raise_at_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_raise_at_max != '0);

  // Calm counts and lowers
  c_gb_calm_reached :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lower_rule != '0);
  c_gb_lower :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lowered);
  c_gb_calm_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) calm_lost);

  // Limits and enable
  c_gb_clamp_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clamp_down);
  c_gb_clamp_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clamp_up);
  c_gb_min_above_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_epoch_start && i_enable && i_min_level > i_max_level);
  c_gb_enable_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_epoch_start && !i_enable && i_enable_in_force);
  c_gb_enable_off_to_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) forced_max);

  // Period ends and the boundary cycle
  c_gb_period_end_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_period_end && i_raise != '0);
  c_gb_period_end_no_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_period_end && i_raise == '0);
  c_gb_period_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_period_end && i_period == 8'd1);
  c_gb_period_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_period_left == 9'd256);
  c_gb_cross_on_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cross_on_boundary);
  c_gb_cross_on_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cross_on_clear);
  c_gb_severe_on_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) severe_on_clear);
  c_gb_count_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count_saturated);

`ifndef LAT_VARIANT_IVR
  // Regulators whose clusters are at different levels, rail build only
  localparam int CLUSTERS_PER_V = NCLUSTER / NV;
  logic mixed;

  always_comb begin
    mixed = 1'b0;
    for (int k = 0; k < NCLUSTER; k++) begin
      if (i_level[k] != i_level[k-k%CLUSTERS_PER_V]) mixed = 1'b1;
    end
  end

  c_gb_domain_mixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mixed);
`endif
endmodule

bind lat_guardband lat_guardband_cover u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_epoch_start    (i_epoch_start),
    .i_enable         (i_cfg.enable),
    .i_enable_in_force(cfg_enable_r),
    .i_enable_now     (enable_now),
    .i_period_end     (period_end),
    .i_period_left    (period_left_r),
    .i_period         (i_cfg.period),
    .i_min_level      (i_cfg.min_level),
    .i_max_level      (i_cfg.max_level),
    .i_level_lo       (level_lo),
    .i_cross          (i_cross),
    .i_tripped        (i_tripped),
    .i_severe_hit     (severe_hit),
    .i_count_clear    (count_clear),
    .i_low            (i_cfg.low),
    .i_count          (count_r),
    .i_calm           (calm_r),
    .i_raise          (raise),
    .i_raise_at_max   (raise_at_max),
    .i_severe         (severe_r),
    .i_lower_rule     (lower_rule),
    .i_level          (level_r),
    .i_level_want     (level_want),
    .i_level_nxt      (level_nxt)
);

// Guardband levels in the regulator moves
module lat_dvfs_vreg_gb_cover
  import lat_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_start,
    input logic      i_boot,
    input logic      i_fresh,
    input logic      i_same_index,
    input logic      i_saturated,
    input logic      i_retry,
    input gb_level_t i_want_level,
    input gb_level_t i_req_level,
    input gb_level_t i_level_target,
    input gb_level_t i_vlevel,
    input logic      i_req
);
  logic new_move;
  logic req_prev_r;
  assign new_move = i_start && !i_boot && !i_fresh;

  // Hold the request of the cycle before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_prev_r <= 1'b0;
    else req_prev_r <= i_req;
  end

  // New moves
  c_vreg_gb_move :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) new_move && i_want_level != '0);
  c_vreg_gb_level_only_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      new_move && i_same_index && i_level_target > i_vlevel);
  c_vreg_gb_level_only_lower :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      new_move && i_same_index && i_level_target < i_vlevel);
  c_vreg_gb_code_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_saturated);

  // Retries and recoveries that keep an older level
  c_vreg_gb_retry_old_level :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retry && i_req && !req_prev_r && i_req_level != i_level_target);
  c_vreg_gb_recovery_old_level :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_fresh && i_req_level != i_level_target);
endmodule

bind lat_dvfs_vdom lat_dvfs_vreg_gb_cover u_gb_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start       (start),
    .i_boot        (boot_r),
    .i_fresh       (fresh),
    .i_same_index  (want_idx == vidx_r),
    .i_saturated   (code_sum[8]),
    .i_retry       (u_hs.retry_r),
    .i_want_level  (want_level),
    .i_req_level   (req_level_r),
    .i_level_target(level_target_r),
    .i_vlevel      (vlevel_r),
    .i_req         (o_req)
);

// Allocator pricing levels taken at the grant
module lat_alloc_gb_cover
  import lat_cfg_pkg::*;
  import lat_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_start,
    input gb_level_t [NV-1:0] i_gb_level,
    input gb_level_t [NV-1:0] i_ack_level
);
  logic acked_above;
  logic decided_above;
  logic mixed;

  // Compare the two levels of every domain and the domains with each other
  always_comb begin
    acked_above   = 1'b0;
    decided_above = 1'b0;
    mixed         = 1'b0;
    for (int d = 0; d < NV; d++) begin
      if (i_ack_level[d] > i_gb_level[d]) acked_above = 1'b1;
      if (i_gb_level[d] > i_ack_level[d]) decided_above = 1'b1;
      if (i_gb_level[d] != i_gb_level[0]) mixed = 1'b1;
    end
  end

  c_alloc_gb_acked_above :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && acked_above);
  c_alloc_gb_decided_above :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && decided_above);
  c_alloc_gb_mixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && mixed);
endmodule

`ifdef LAT_VARIANT_IVR
bind lat_alloc_ivr lat_alloc_gb_cover u_gb_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (start),
    .i_gb_level (i_gb_level),
    .i_ack_level(i_ack_level)
);
`else
bind lat_alloc_rail lat_alloc_gb_cover u_gb_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (start),
    .i_gb_level (i_gb_level),
    .i_ack_level(i_ack_level)
);
`endif

`ifdef LAT_VARIANT_IVR
// Check pricing of promoted P-states, ivr build only
module lat_alloc_check_cover
  import lat_pkg::*;
#(
    parameter int LANES = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_check_beat,
    input gb_level_t             i_level,
    input logic      [LANES-1:0] i_counted,
    input pstate_t   [LANES-1:0] i_quant_pstate,
    input pstate_t   [LANES-1:0] i_check_pstate
);
  logic promoted;

  // Find a counted lane priced away from its quantized P-state
  always_comb begin
    promoted = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      if (i_counted[i] && i_check_pstate[i] != i_quant_pstate[i]) promoted = 1'b1;
    end
  end

  // A lane is counted only at the level of its pass, so the level test holds for that lane
  c_alloc_check_promoted_gb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check_beat && i_level != '0 && promoted);
endmodule

bind lat_alloc_ivr lat_alloc_check_cover #(
    .LANES(QUANT_LANES)
) u_check_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_check_beat  (check && check_beat_r < CHECK_BEATS),
    .i_level       (row_gb_level),
    .i_counted     (lane_present & lane_match),
    .i_quant_pstate(pstate_r[int'(price_row)*QUANT_LANES+:QUANT_LANES]),
    .i_check_pstate(check_pstate[int'(price_row)*QUANT_LANES+:QUANT_LANES])
);
`endif

// Estimator beats priced across a level change
module lat_estimator_gb_cover
  import lat_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_valid,
    input pstate_t   i_old_idx,
    input pstate_t   i_new_idx,
    input gb_level_t i_old_level,
    input gb_level_t i_new_level
);
  logic moved;
  assign moved = i_valid && i_old_level != i_new_level;

  c_est_gb_level_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) moved);
  c_est_gb_level_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) moved && i_old_idx == i_new_idx);
  c_est_gb_level_and_index :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) moved && i_old_idx != i_new_idx);
  c_est_gb_level_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_old_level == i_new_level && i_new_level != '0);
endmodule

bind lat_estimator lat_estimator_gb_cover u_gb_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (s1_valid_r),
    .i_old_idx  (s1_old_idx),
    .i_new_idx  (s1_new_idx),
    .i_old_level(s1_old_level),
    .i_new_level(s1_new_level)
);

// Guardband page writes and counters
module lat_regs_gb_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_step_write,
    input logic i_dvfs_enable,
    input logic i_dvfs_busy,
    input logic i_step_locked,
    input logic i_clear_on_pulse
);
  c_gb_step_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_step_write && !i_step_locked);
  c_gb_step_refused_enable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_step_write && i_dvfs_enable);
  c_gb_step_refused_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_write && !i_dvfs_enable && i_dvfs_busy);
  c_gb_counter_clear_on_pulse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_on_pulse);
endmodule

bind lat_regs_gb lat_regs_gb_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_step_write    (i_write && i_addr == ADDR_GB_STEP[11:2]),
    .i_dvfs_enable   (i_dvfs_enable),
    .i_dvfs_busy     (i_dvfs_busy),
    .i_step_locked   (step_locked),
    .i_clear_on_pulse((clear & pulse) != '0)
);
