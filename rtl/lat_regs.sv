// APB register block
module lat_regs
  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_regmap_pkg::*;
#(
    // Shipped PI gains in Q4.12, the reset values of CAP_KP and CAP_KI
    parameter logic [15:0] CAP_KP_RESET = 16'h1400,
    parameter logic [15:0] CAP_KI_RESET = 16'h0600
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    // The byte offset and the secure and instruction bits are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [13:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Timebase
    input timebase_t i_timebase,
    input logic      i_epoch_start,
    input logic      i_short_boundary,
    input logic      i_long_boundary,
    input timebase_t i_short_last,
    input timebase_t i_long_last,
    input timebase_t i_short_next,
    input timebase_t i_long_next,

    // Settings
    output drp_cfg_t            o_drp_cfg,
    output warn_cfg_t           o_warn_cfg,
    output ct_cfg_t             o_ct_cfg,
    output avg_cfg_t            o_avg_cfg,
    output win_cfg_t            o_win_cfg,
    output cap_cfg_t            o_cap_cfg,
    output est_cfg_t            o_est_cfg,
    output alloc_cfg_t          o_alloc_cfg,
    output dvfs_cfg_t           o_dvfs_cfg,
    output logic       [NV-1:0] o_vreg_err_clr,
    output logic       [NF-1:0] o_pll_err_clr,
    output gb_cfg_t             o_gb_cfg,
    output gb_step_t            o_gb_step,
    output gb_scale_tab_t       o_gb_scale,
    output gb_vsq_tab_t         o_gb_vsq,

    // Droop and limiter status
    input logic        [NCLUSTER-1:0] i_drp_cross,
    input logic        [NCLUSTER-1:0] i_drp_tripped,
    input thr_lane_t                  i_grp_level,
    input logic        [NCLUSTER-1:0] i_warn,
    input warn_avg_t   [NCLUSTER-1:0] i_warn_fast,
    input warn_avg_t   [NCLUSTER-1:0] i_warn_slow,
    input logic        [NCLUSTER-1:0] i_warn_trip_evt,
    input logic        [NCLUSTER-1:0] i_warn_hit_evt,
    input logic        [NCLUSTER-1:0] i_warn_unwarned_evt,
    input logic        [   NRAIL-1:0] i_cur_trip,
    input logic        [   NRAIL-1:0] i_cur_hold,
    input cur_code_t   [   NRAIL-1:0] i_cur_latest,
    input therm_code_t [NCLUSTER-1:0] i_therm_latest,
    input logic        [NCLUSTER-1:0] i_therm_over,

    // Telemetry errors
    input logic [NCORE-1:0] i_tlm_missing,
    input logic [NCORE-1:0] i_tlm_oos,

    // Epoch results
    input logic               i_est_valid,
    input mw_t                i_est_total_mw,
    input mw_t                i_est_dyn_mw,
    input mw_t                i_est_leak_mw,
    input logic               i_avg_valid,
    input mw_t                i_avg_fast_mw,
    input mw_t                i_avg_short_mw,
    input mw_t                i_avg_long_mw,
    input logic               i_cap_valid,
    input mw_t                i_grant_mw,
    input integ_t             i_cap_integ,
    input headroom_t          i_cap_headroom,
    input logic      [   4:0] i_cap_bind,
    input logic               i_cap_sat_hi,
    input logic               i_cap_sat_lo,
    input logic               i_alloc_valid,
    input pstate_t   [NA-1:0] i_alloc_target,
    input mw_t                i_floor_sum,
    input logic               i_floor_limit,

    // DVFS status
    input logic             i_dvfs_busy,
    input pstate_t [NV-1:0] i_dvfs_vidx,
    input pstate_t [NF-1:0] i_dvfs_fidx,
    input logic    [NV-1:0] i_vreg_err,
    input logic    [NF-1:0] i_pll_err,
    input logic             i_ack_unexpected,

    // Guardband status and statistics pulses
    input gb_level_t [NCLUSTER-1:0] i_gb_level,
    input gb_level_t [      NV-1:0] i_gb_vlevel,
    input gb_count_t [NCLUSTER-1:0] i_gb_count,
    input gb_calm_t  [NCLUSTER-1:0] i_gb_calm,
    input logic      [NCLUSTER-1:0] i_gb_severe,
    input logic      [         8:0] i_gb_period_left,
    input logic      [NCLUSTER-1:0] i_gb_raise_evt,
    input logic      [NCLUSTER-1:0] i_gb_lower_evt,
    input logic                     i_gb_max_evt,

    // Droop event log
    output logic                       o_evt_pop,
    output logic                       o_evt_drop_clear,
    input  drp_evt_t                   i_evt_head,
    input  evt_fill_t                  i_evt_fill,
    input  logic      [EVT_DROP_W-1:0] i_evt_dropped,
    input  logic                       i_evt_overflow
);

  typedef logic [31:0] data_t;

  // Control and status
  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_LIM_COMMIT = 12'h004;
  localparam reg_addr_t ADDR_LIM_PENDING = 12'h008;
  localparam reg_addr_t ADDR_TIMEBASE_LO = 12'h010;
  localparam reg_addr_t ADDR_TIMEBASE_HI = 12'h014;
  localparam reg_addr_t ADDR_WIN_SHORT_LAST_LO = 12'h018;
  localparam reg_addr_t ADDR_WIN_SHORT_LAST_HI = 12'h01C;
  localparam reg_addr_t ADDR_WIN_SHORT_NEXT_LO = 12'h020;
  localparam reg_addr_t ADDR_WIN_SHORT_NEXT_HI = 12'h024;
  localparam reg_addr_t ADDR_WIN_LONG_LAST_LO = 12'h028;
  localparam reg_addr_t ADDR_WIN_LONG_LAST_HI = 12'h02C;
  localparam reg_addr_t ADDR_WIN_LONG_NEXT_LO = 12'h030;
  localparam reg_addr_t ADDR_WIN_LONG_NEXT_HI = 12'h034;
  localparam reg_addr_t ADDR_BUILD_ID = 12'h038;
  localparam reg_addr_t ADDR_IRQ_STATUS = 12'h040;
  localparam reg_addr_t ADDR_IRQ_ENABLE = 12'h044;
  localparam reg_addr_t ADDR_TLM_MISSING_LO = 12'h050;
  localparam reg_addr_t ADDR_TLM_MISSING_HI = 12'h054;
  localparam reg_addr_t ADDR_TLM_OOS_LO = 12'h058;
  localparam reg_addr_t ADDR_TLM_OOS_HI = 12'h05C;
  localparam reg_addr_t ADDR_RESULT_STATUS = 12'h060;

  // Epoch results
  localparam reg_addr_t ADDR_EST_TOTAL_MW = 12'h080;
  localparam reg_addr_t ADDR_EST_DYN_MW = 12'h084;
  localparam reg_addr_t ADDR_EST_LEAK_MW = 12'h088;
  localparam reg_addr_t ADDR_AVG_FAST_MW = 12'h08C;
  localparam reg_addr_t ADDR_AVG_SHORT_MW = 12'h090;
  localparam reg_addr_t ADDR_AVG_LONG_MW = 12'h094;
  localparam reg_addr_t ADDR_CAP_GRANT_MW = 12'h098;
  localparam reg_addr_t ADDR_CAP_INTEG_LO = 12'h09C;
  localparam reg_addr_t ADDR_CAP_INTEG_HI = 12'h0A0;
  localparam reg_addr_t ADDR_CAP_HEADROOM = 12'h0A4;
  localparam reg_addr_t ADDR_CAP_STATUS = 12'h0A8;
  localparam reg_addr_t ADDR_ALLOC_FLOOR_SUM_MW = 12'h0AC;
  localparam reg_addr_t ADDR_ALLOC_STATUS = 12'h0B0;

  // Identifier
  localparam data_t ID_VALUE = 32'h4C41_5401;

  // Build identification, version 1.1
  localparam int BUILD_MAJOR = 1;
  localparam int BUILD_MINOR = 1;
  localparam data_t BUILD_ID_VALUE = {
    BUILD_VARIANT == VARIANT_IVR, 3'(BUILD_MAJOR), 4'(BUILD_MINOR), 8'(NV), 8'(NF), 8'(NCORE)
  };

  // Widest setting written here (the limit enables)
  localparam int SETTING_W = NLIMIT;

  // Guardband page, after the warning page
  localparam page_t PAGE_GB = 4'd5;

  // Interrupt sources
  localparam int NIRQ = 13;
  typedef enum int {
    IRQ_TLM_MISSING    = 0,
    IRQ_TLM_OOS        = 1,
    IRQ_CAP_SAT_HI     = 2,
    IRQ_CAP_SAT_LO     = 3,
    IRQ_FLOOR_LIMIT    = 4,
    IRQ_DVFS_ERR       = 5,
    IRQ_ACK_UNEXPECTED = 6,
    IRQ_THERM_OVER     = 7,
    IRQ_CUR_TRIP       = 8,
    IRQ_DRP_CROSS      = 9,
    IRQ_EVT_OVERFLOW   = 10,
    IRQ_WARN_TRIP      = 11,
    IRQ_GB_MAX_RAISE   = 12
  } irq_bit_e;

  localparam int PEND_EPOCH = 0;
  localparam int PEND_LONG = 2;

  // Address decode of one register
  typedef struct packed {
    logic             mapped;
    logic             read_only;
    logic             length;
    logic             vf_entry;
    logic [2:0]       group;
    logic [NLOCK-1:0] lock;
    data_t            value;
    data_t            base;
  } decode_t;

  // Decode held for the access phase
  typedef struct packed {
    logic  mapped;
    logic  warn;
    logic  gb;
    logic  vf_entry;
    data_t value;
    data_t base;
  } held_t;

  // Held 64-bit high halves
  typedef struct packed {
    data_t timebase;
    data_t short_last;
    data_t short_next;
    data_t long_last;
    data_t long_next;
    data_t integ;
  } hold_t;

  // Transfer phases
  word_t paddr_word;
  logic page_main;
  logic page_warn;
  logic page_gb;
  logic setup;
  logic access;
  decode_t decode;
  held_t decode_r;
  logic setup_ok_r;
  data_t write_mask;
  logic [7:0] length_value;
  logic [NLOCK-1:0] lock;
  logic group_locked;
  logic group_pending;
  logic zero_length;
  logic write_blocked;
  logic write_blocked_r;
  data_t read_value;
  data_t read_base;
  logic [SETTING_W-1:0] write_value;
  data_t clear_mask;
  logic vf_locked;
  logic domain_error;
  logic write_refused;
  logic read_refused;
  logic write_nonvf;
  logic write_nonvf_main;
  logic write_warn;
  logic write_gb;
  logic write_ok;
  logic write_main;
  logic read_ok;

  // Submodule access
  logic tables_hit;
  logic tables_read_only;
  logic [NLOCK-1:0] tables_lock;
  data_t tables_value;
  data_t tables_base;
  logic direct_hit;
  logic direct_read_only;
  logic direct_vf_entry;
  data_t direct_value;
  logic [NLOCK-1:0] direct_lock;
  logic limits_hit;
  logic [2:0] limits_group;
  logic [NLOCK-1:0] limits_lock;
  logic limits_length;
  data_t limits_value;
  data_t limits_base;
  logic evt_hit;
  logic evt_read_only;
  data_t evt_value;
  logic warn_hit;
  logic warn_read_only;
  logic [NLOCK-1:0] warn_lock;
  data_t warn_value;
  logic gb_hit;
  logic gb_read_only;
  logic gb_shadowed;
  logic gb_vf_entry;
  logic [NLOCK-1:0] gb_lock;
  data_t gb_value;
  logic [15:0] gb_table_value;
  logic [15:0] gb_table_base;

  // Commit groups and held halves
  logic [2:0] pending_r;
  logic [2:0] pending_nxt;
  logic commit_write;
  logic [2:0] group_boundary;
  hold_t hold_r;
  hold_t hold_nxt;
  logic [63:0] integ_wide;

  // Status
  logic [NIRQ-1:0] irq_status_r;
  logic [NIRQ-1:0] irq_status_nxt;
  logic [NIRQ-1:0] irq_enable_r;
  logic [NIRQ-1:0] irq_enable_nxt;
  logic [NIRQ-1:0] irq_set;
  logic irq_r;
  logic [NCORE-1:0] missing_r;
  logic [NCORE-1:0] missing_nxt;
  logic [NCORE-1:0] oos_r;
  logic [NCORE-1:0] oos_nxt;
  logic [3:0] result_seen_r;
  logic [NV-1:0] vreg_err_prev_r;
  logic [NF-1:0] pll_err_prev_r;
  logic [NCLUSTER-1:0] therm_over_prev_r;

  assign paddr_word = i_paddr[11:2];
  assign page_main = i_paddr[13:12] == 2'b00;
  assign page_warn = page_t'(i_paddr[13:10]) == PAGE_WARN;
  assign page_gb = page_t'(i_paddr[13:10]) == PAGE_GB;
  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign integ_wide = {{(64 - INTEG_W) {i_cap_integ[INTEG_W-1]}}, i_cap_integ};

  // Estimator and allocator tables
  lat_regs_tables u_tables (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (paddr_word),
      .i_setup       (setup && page_main),
      .o_hit         (tables_hit),
      .o_read_only   (tables_read_only),
      .o_lock        (tables_lock),
      .o_value       (tables_value),
      .o_base        (tables_base),
      .i_write       (write_nonvf_main),
      .i_write_value (write_value[15:0]),
      .i_load        (i_epoch_start && pending_r[PEND_EPOCH]),
      .o_est_cfg     (o_est_cfg),
      .o_alloc_cfg   (o_alloc_cfg),
      .i_alloc_target(i_alloc_target)
  );

  // Limits, windows and capping settings
  lat_regs_limits #(
      .CAP_KP_RESET(CAP_KP_RESET),
      .CAP_KI_RESET(CAP_KI_RESET)
  ) u_limits (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (paddr_word),
      .o_hit        (limits_hit),
      .o_group      (limits_group),
      .o_lock       (limits_lock),
      .o_length     (limits_length),
      .o_value      (limits_value),
      .o_base       (limits_base),
      .i_write      (write_nonvf_main),
      .i_write_value(write_value),
      .i_load       (group_boundary & pending_r),
      .o_cap_cfg    (o_cap_cfg),
      .o_avg_cfg    (o_avg_cfg),
      .o_win_cfg    (o_win_cfg)
  );

  // Lock bits and event log registers
  lat_regs_evt u_evt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_addr          (paddr_word),
      .i_read_setup    (i_rst_n && setup && !i_pwrite && page_main),
      .o_hit           (evt_hit),
      .o_read_only     (evt_read_only),
      .o_value         (evt_value),
      .i_write         (write_nonvf_main),
      .i_set_mask      (clear_mask[NLOCK-1:0]),
      .o_lock          (lock),
      .o_evt_pop       (o_evt_pop),
      .o_evt_drop_clear(o_evt_drop_clear),
      .i_evt_head      (i_evt_head),
      .i_evt_fill      (i_evt_fill),
      .i_evt_dropped   (i_evt_dropped)
  );

  // Droop, limiter and DVFS settings
  lat_regs_direct u_direct (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (paddr_word),
      .o_hit         (direct_hit),
      .o_read_only   (direct_read_only),
      .o_vf_entry    (direct_vf_entry),
      .o_lock        (direct_lock),
      .o_value       (direct_value),
      .i_write       (write_nonvf_main),
      .i_write_value (write_value[15:0]),
      .i_clear_mask  (clear_mask),
      .o_drp_cfg     (o_drp_cfg),
      .o_ct_cfg      (o_ct_cfg),
      .o_dvfs_cfg    (o_dvfs_cfg),
      .o_vreg_err_clr(o_vreg_err_clr),
      .o_pll_err_clr (o_pll_err_clr),
      .i_drp_tripped (i_drp_tripped),
      .i_grp_level   (i_grp_level),
      .i_cur_hold    (i_cur_hold),
      .i_cur_latest  (i_cur_latest),
      .i_therm_latest(i_therm_latest),
      .i_therm_over  (i_therm_over),
      .i_dvfs_busy   (i_dvfs_busy),
      .i_dvfs_vidx   (i_dvfs_vidx),
      .i_dvfs_fidx   (i_dvfs_fidx),
      .i_vreg_err    (i_vreg_err),
      .i_pll_err     (i_pll_err)
  );

  // Early droop warning settings, status and statistics
  lat_regs_warn u_warn (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (paddr_word),
      .o_hit         (warn_hit),
      .o_read_only   (warn_read_only),
      .o_lock        (warn_lock),
      .o_value       (warn_value),
      .i_write       (write_warn),
      .i_write_value (write_value[13:0]),
      .o_warn_cfg    (o_warn_cfg),
      .i_warn        (i_warn),
      .i_fast        (i_warn_fast),
      .i_slow        (i_warn_slow),
      .i_trip_evt    (i_warn_trip_evt),
      .i_hit_evt     (i_warn_hit_evt),
      .i_unwarned_evt(i_warn_unwarned_evt)
  );

  // Guardband settings, status, statistics and table parts
  lat_regs_gb u_gb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (paddr_word),
      .i_setup      (setup && page_gb),
      .o_hit        (gb_hit),
      .o_read_only  (gb_read_only),
      .o_shadowed   (gb_shadowed),
      .o_vf_entry   (gb_vf_entry),
      .o_lock       (gb_lock),
      .o_value      (gb_value),
      .o_table_value(gb_table_value),
      .o_table_base (gb_table_base),
      .i_write      (write_gb),
      .i_write_value(write_value[15:0]),
      .i_load       (i_epoch_start && pending_r[PEND_EPOCH]),
      .i_dvfs_enable(o_dvfs_cfg.enable),
      .i_dvfs_busy  (i_dvfs_busy),
      .i_vreg_err   (i_vreg_err),
      .i_pll_err    (i_pll_err),
      .o_gb_cfg     (o_gb_cfg),
      .o_gb_step    (o_gb_step),
      .o_gb_scale   (o_gb_scale),
      .o_gb_vsq     (o_gb_vsq),
      .i_level      (i_gb_level),
      .i_vlevel     (i_gb_vlevel),
      .i_count      (i_gb_count),
      .i_calm       (i_gb_calm),
      .i_severe     (i_gb_severe),
      .i_period_left(i_gb_period_left),
      .i_raise_evt  (i_gb_raise_evt),
      .i_lower_evt  (i_gb_lower_evt)
  );

  // Decode the address and read in the setup phase
  always_comb begin
    decode = '{
        mapped: 1'b1,
        read_only: 1'b1,
        length: 1'b0,
        vf_entry: 1'b0,
        group: '0,
        lock: '0,
        value: '0,
        base: '0
    };

    // Decode the main map, then the warning and guardband pages
    if (page_main) begin
      case (paddr_word)
        ADDR_ID[11:2]: decode.value = ID_VALUE;
        ADDR_BUILD_ID[11:2]: decode.value = BUILD_ID_VALUE;
        ADDR_LIM_COMMIT[11:2]: begin
          decode.read_only = 1'b0;
          decode.lock[LOCK_LIM] = 1'b1;
        end
        ADDR_LIM_PENDING[11:2]: decode.value = 32'(pending_r);
        ADDR_TIMEBASE_LO[11:2]: decode.value = i_timebase[31:0];
        ADDR_TIMEBASE_HI[11:2]: decode.value = hold_r.timebase;
        ADDR_WIN_SHORT_LAST_LO[11:2]: decode.value = i_short_last[31:0];
        ADDR_WIN_SHORT_LAST_HI[11:2]: decode.value = hold_r.short_last;
        ADDR_WIN_SHORT_NEXT_LO[11:2]: decode.value = i_short_next[31:0];
        ADDR_WIN_SHORT_NEXT_HI[11:2]: decode.value = hold_r.short_next;
        ADDR_WIN_LONG_LAST_LO[11:2]: decode.value = i_long_last[31:0];
        ADDR_WIN_LONG_LAST_HI[11:2]: decode.value = hold_r.long_last;
        ADDR_WIN_LONG_NEXT_LO[11:2]: decode.value = i_long_next[31:0];
        ADDR_WIN_LONG_NEXT_HI[11:2]: decode.value = hold_r.long_next;
        ADDR_IRQ_STATUS[11:2]: begin
          decode.value     = 32'(irq_status_r);
          decode.read_only = 1'b0;
        end
        ADDR_IRQ_ENABLE[11:2]: begin
          decode.value     = 32'(irq_enable_r);
          decode.read_only = 1'b0;
        end
        ADDR_TLM_MISSING_LO[11:2]: begin
          decode.value     = missing_r[31:0];
          decode.read_only = 1'b0;
        end
        ADDR_TLM_MISSING_HI[11:2]: begin
          decode.value     = missing_r[63:32];
          decode.read_only = 1'b0;
        end
        ADDR_TLM_OOS_LO[11:2]: begin
          decode.value     = oos_r[31:0];
          decode.read_only = 1'b0;
        end
        ADDR_TLM_OOS_HI[11:2]: begin
          decode.value     = oos_r[63:32];
          decode.read_only = 1'b0;
        end
        ADDR_RESULT_STATUS[11:2]: decode.value = 32'(result_seen_r);
        ADDR_EST_TOTAL_MW[11:2]: decode.value = 32'(i_est_total_mw);
        ADDR_EST_DYN_MW[11:2]: decode.value = 32'(i_est_dyn_mw);
        ADDR_EST_LEAK_MW[11:2]: decode.value = 32'(i_est_leak_mw);
        ADDR_AVG_FAST_MW[11:2]: decode.value = 32'(i_avg_fast_mw);
        ADDR_AVG_SHORT_MW[11:2]: decode.value = 32'(i_avg_short_mw);
        ADDR_AVG_LONG_MW[11:2]: decode.value = 32'(i_avg_long_mw);
        ADDR_CAP_GRANT_MW[11:2]: decode.value = 32'(i_grant_mw);
        ADDR_CAP_INTEG_LO[11:2]: decode.value = integ_wide[31:0];
        ADDR_CAP_INTEG_HI[11:2]: decode.value = hold_r.integ;
        ADDR_CAP_HEADROOM[11:2]: begin
          decode.value = {{(32 - HEADROOM_W) {i_cap_headroom[HEADROOM_W-1]}}, i_cap_headroom};
        end
        ADDR_CAP_STATUS[11:2]: decode.value = {22'd0, i_cap_sat_lo, i_cap_sat_hi, 3'd0, i_cap_bind};
        ADDR_ALLOC_FLOOR_SUM_MW[11:2]: decode.value = 32'(i_floor_sum);
        ADDR_ALLOC_STATUS[11:2]: decode.value = 32'(i_floor_limit);
        default: begin
          if (limits_hit) begin
            decode.value = limits_value;
            decode.base = limits_base;
            decode.read_only = 1'b0;
            decode.group = limits_group;
            decode.lock = limits_lock;
            decode.length = limits_length;
          end else if (tables_hit) begin
            decode.read_only = tables_read_only;
            decode.group[PEND_EPOCH] = !tables_read_only;
            decode.lock = tables_lock;
          end else if (direct_hit) begin
            decode.value = direct_value;
            decode.base = direct_value;
            decode.read_only = direct_read_only;
            decode.vf_entry = direct_vf_entry;
            decode.lock = direct_lock;
          end else if (evt_hit) begin
            decode.value = evt_value;
            decode.base = evt_value;
            decode.read_only = evt_read_only;
          end else begin
            decode.mapped = 1'b0;
          end
        end
      endcase
    end else if (page_warn && warn_hit) begin
      decode.value = warn_value;
      decode.base = warn_value;
      decode.read_only = warn_read_only;
      decode.lock = warn_lock;
    end else if (page_gb && gb_hit) begin
      decode.value = gb_value;
      decode.base = gb_value;
      decode.read_only = gb_read_only;
      decode.vf_entry = gb_vf_entry;
      decode.group[PEND_EPOCH] = gb_shadowed;
      decode.lock = gb_lock;
    end else begin
      decode.mapped = 1'b0;
    end
    if (decode.group == '0 && !tables_hit && !direct_hit) begin
      decode.base = decode.value;
    end
  end

  // Check the write in the setup phase
  // Refuse the write a cycle early so that the write strobe of the access
  // phase is a few gates after PENABLE. APB4 holds PPROT, PSTRB and PWDATA
  // into the access phase and the lock bits change only on a write. The
  // pending groups come from the next state, because a boundary in the setup
  // cycle releases them.
  assign write_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  // Only the limits page has window lengths, so merge the length with its base alone. The warning
  // and guardband read values settle late and would otherwise reach the refusal flop.
  assign length_value = (limits_base[7:0] & ~write_mask[7:0]) | (i_pwdata[7:0] & write_mask[7:0]);
  assign zero_length = decode.length && (length_value == '0);
  assign group_pending = |(decode.group & pending_nxt);
  assign group_locked = |(decode.lock & lock);
  assign write_blocked = decode.read_only || !i_pprot[0] || zero_length || group_pending
      || group_locked;

  // Register the decode at the end of the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_ok_r      <= 1'b0;
      decode_r        <= '0;
      write_blocked_r <= 1'b0;
    end else begin
      setup_ok_r <= setup;
      if (setup) begin
        decode_r        <= '{
            mapped: decode.mapped,
            warn: page_warn,
            gb: page_gb,
            vf_entry: decode.vf_entry,
            value: decode.value,
            base: decode.base
        };
        write_blocked_r <= write_blocked;
      end
    end
  end

  // Join the table reads held by their sub-blocks
  // A setup on another page leaves the held read of the last setup on a
  // table's own page in place, so the join takes each only on its own page.
  assign read_value = decode_r.value | ((decode_r.warn || decode_r.gb) ? '0 : tables_value)
      | (decode_r.gb ? 32'(gb_table_value) : '0);
  assign read_base = decode_r.base | ((decode_r.warn || decode_r.gb) ? '0 : tables_base)
      | (decode_r.gb ? 32'(gb_table_base) : '0);

  // Check the transfer in the access phase
  // Keep the VF-entry lock live, because the sequencer can start or fail
  // between setup and access.
  assign write_value = SETTING_W'((read_base & ~write_mask) | (i_pwdata & write_mask));
  assign clear_mask = i_pwdata & write_mask;

  assign domain_error = |i_vreg_err || |i_pll_err;
  assign vf_locked = decode_r.vf_entry && (o_dvfs_cfg.enable || i_dvfs_busy || domain_error);

  assign read_refused = !setup_ok_r || !decode_r.mapped;
  assign write_refused = read_refused || write_blocked_r || vf_locked;

  assign write_ok = i_rst_n && access && i_pwrite && !write_refused;

  // Strobe the sub-blocks without the VF lock, which takes the sequencer's
  // busy late in the cycle and every domain's error. lat_regs_direct applies
  // the lock to its VF entries itself.
  assign write_nonvf = i_rst_n && access && i_pwrite && !read_refused && !write_blocked_r;

  // Split the strobes by page, so that no register takes a write of another page
  assign write_nonvf_main = write_nonvf && !decode_r.warn && !decode_r.gb;
  assign write_warn = write_nonvf && decode_r.warn;
  assign write_gb = write_nonvf && decode_r.gb;
  assign write_main = write_ok && !decode_r.warn && !decode_r.gb;
  assign read_ok = i_rst_n && access && !i_pwrite && !read_refused;

  // Drive the APB response
  assign o_pready = i_rst_n && access;
  assign o_pslverr = i_rst_n && access && (i_pwrite ? write_refused : read_refused);
  assign o_prdata = read_ok ? read_value : '0;

  // Write the interrupt enable
  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (write_main && (paddr_word == ADDR_IRQ_ENABLE[11:2])) begin
      irq_enable_nxt = write_value[NIRQ-1:0];
    end
  end
  // Track the commit groups
  assign commit_write   = write_main && (paddr_word == ADDR_LIM_COMMIT[11:2]) && clear_mask[0];
  assign group_boundary = {i_long_boundary, i_short_boundary, i_epoch_start};

  // A commit that meets its own boundary does not re-arm the group, because
  // the shadows are already locked to the set that is loading.
  always_comb begin
    for (int g = 0; g < 3; g++) begin
      pending_nxt[g] = pending_r[g] ? !group_boundary[g] : commit_write;
    end
  end

  // Capture the high halves on a low-half read
  always_comb begin
    hold_nxt = hold_r;
    if (setup && !i_pwrite && page_main) begin
      case (paddr_word)
        ADDR_TIMEBASE_LO[11:2]: hold_nxt.timebase = i_timebase[63:32];
        ADDR_WIN_SHORT_LAST_LO[11:2]: hold_nxt.short_last = i_short_last[63:32];
        ADDR_WIN_SHORT_NEXT_LO[11:2]: hold_nxt.short_next = i_short_next[63:32];
        ADDR_WIN_LONG_LAST_LO[11:2]: hold_nxt.long_last = i_long_last[63:32];
        ADDR_WIN_LONG_NEXT_LO[11:2]: hold_nxt.long_next = i_long_next[63:32];
        ADDR_CAP_INTEG_LO[11:2]: hold_nxt.integ = integ_wide[63:32];
        default: ;
      endcase
    end
  end

  // Collect the interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_TLM_MISSING] = |i_tlm_missing;
    irq_set[IRQ_TLM_OOS] = |i_tlm_oos;
    irq_set[IRQ_CAP_SAT_HI] = i_cap_valid && i_cap_sat_hi;
    irq_set[IRQ_CAP_SAT_LO] = i_cap_valid && i_cap_sat_lo;
    irq_set[IRQ_FLOOR_LIMIT] = i_alloc_valid && i_floor_limit;
    irq_set[IRQ_DVFS_ERR] = |(i_vreg_err & ~vreg_err_prev_r) || |(i_pll_err & ~pll_err_prev_r);
    irq_set[IRQ_ACK_UNEXPECTED] = i_ack_unexpected;
    irq_set[IRQ_THERM_OVER] = |(i_therm_over & ~therm_over_prev_r);
    irq_set[IRQ_CUR_TRIP] = |i_cur_trip;
    irq_set[IRQ_DRP_CROSS] = |i_drp_cross;
    irq_set[IRQ_EVT_OVERFLOW] = i_evt_overflow;
    irq_set[IRQ_WARN_TRIP] = |i_warn_trip_evt;
    irq_set[IRQ_GB_MAX_RAISE] = i_gb_max_evt;
  end

  // Clear sticky bits on a write of 1, letting a new event win
  always_comb begin
    irq_status_nxt = irq_status_r | irq_set;
    missing_nxt = missing_r | i_tlm_missing;
    oos_nxt = oos_r | i_tlm_oos;
    if (write_main) begin
      case (paddr_word)
        ADDR_IRQ_STATUS[11:2]: irq_status_nxt = (irq_status_r & ~clear_mask[NIRQ-1:0]) | irq_set;
        ADDR_TLM_MISSING_LO[11:2]:
        missing_nxt[31:0] = (missing_r[31:0] & ~clear_mask) | i_tlm_missing[31:0];
        ADDR_TLM_MISSING_HI[11:2]:
        missing_nxt[63:32] = (missing_r[63:32] & ~clear_mask) | i_tlm_missing[63:32];
        ADDR_TLM_OOS_LO[11:2]: oos_nxt[31:0] = (oos_r[31:0] & ~clear_mask) | i_tlm_oos[31:0];
        ADDR_TLM_OOS_HI[11:2]: oos_nxt[63:32] = (oos_r[63:32] & ~clear_mask) | i_tlm_oos[63:32];
        default: ;
      endcase
    end
  end

  // Hold settings and status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      hold_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      missing_r <= '0;
      oos_r <= '0;
      result_seen_r <= '0;
      vreg_err_prev_r <= '0;
      pll_err_prev_r <= '0;
      therm_over_prev_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      hold_r <= hold_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      missing_r <= missing_nxt;
      oos_r <= oos_nxt;
      result_seen_r <= result_seen_r | {i_alloc_valid, i_cap_valid, i_avg_valid, i_est_valid};
      vreg_err_prev_r <= i_vreg_err;
      pll_err_prev_r <= i_pll_err;
      therm_over_prev_r <= i_therm_over;
    end
  end

  // Drive the settings
  assign o_irq = irq_r;

  // Assertions
`ifndef SYNTHESIS
  // Addresses of the sub-blocks that the checks read
  localparam reg_addr_t ADDR_LOCK = 12'h00C;
  localparam reg_addr_t ADDR_ALLOC_TARGET = 12'hA00;
  localparam reg_addr_t ADDR_DVFS_VREG_ERR_LO = 12'hBD8;
  localparam reg_addr_t ADDR_DVFS_PLL_ERR_LO = 12'hBE0;
  localparam reg_addr_t ADDR_DRP_EVENT_LOG = 12'hEC0;
  localparam int EVT_CLUSTER_LSB = 16;
  localparam int PEND_SHORT = 1;
  localparam apb_addr_t ADDR_WARN_PAGE = 14'h1000;
  localparam apb_addr_t ADDR_WARN_PAGE_END = 14'h1400;
  localparam apb_addr_t ADDR_GB_PAGE = 14'h1400;
  localparam apb_addr_t ADDR_GB_PAGE_END = 14'h1800;
  localparam apb_addr_t ADDR_GB_STEP = 14'h1420;
  localparam apb_addr_t ADDR_GB_VLEVELS = 14'h1430;
  localparam int GB_VLEVEL_WORDS = (NV + 15) / 16;

  // Decode spans of the sub-blocks (tables 0, limits 1, direct 2, event log 3,
  // warning page 4, guardband page 5)
  localparam int NSPAN = 44;
  localparam int SPAN_BLOCK[NSPAN] = '{
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
      1, 1,
      2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2,
      3, 3,
      4, 4, 4, 4, 4, 4, 4,
      5, 5, 5, 5, 5, 5, 5
  };
  localparam int SPAN_BASE[NSPAN] = '{
      'h130, 'h134, 'h138, 'h200, 'h400, 'h600, 'h700, 'h800, 'h900, 'hA00, 'hB00, 'hB40,
      'h100, 'h180,
      'hB80, 'hBC0, 'hC00, 'hD00, 'hE00, 'hE40, 'hE50, 'hE80, 'hF00, 'hF10, 'hF40, 'hF80, 'hF90,
      'hFC0,
      'h00C, 'hEC0,
      'h1000, 'h1040, 'h1080, 'h10C0, 'h1100, 'h1140, 'h1180,
      'h1400, 'h1430, 'h1440, 'h1480, 'h14C0, 'h1600, 'h1700
  };
  localparam int SPAN_WORDS[NSPAN] = '{
      1, 1, 1, NPSTATE * NEVENT, 128, NA, NA, NA, NA, NA, NPSTATE, NPSTATE,
      12, NLIMIT,
      NPSTATE, 10, NV, NF, NCLUSTER, 3, 6, 2, NRAIL, 3, NCLUSTER, NRAIL, 2, NCLUSTER,
      1, 5,
      7, NCLUSTER, 1, NCLUSTER, NCLUSTER, NCLUSTER, NCLUSTER,
      12, GB_VLEVEL_WORDS, NCLUSTER, NCLUSTER, 2 * NCLUSTER, 3 * NPSTATE, 3 * NPSTATE
  };

  function automatic bit spans_overlap();
    for (int i = 0; i < NSPAN; i++) begin
      for (int j = i + 1; j < NSPAN; j++) begin
        if (SPAN_BLOCK[i] != SPAN_BLOCK[j] && SPAN_BASE[i] < SPAN_BASE[j] + 4 * SPAN_WORDS[j]
            && SPAN_BASE[j] < SPAN_BASE[i] + 4 * SPAN_WORDS[i]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Refuse two sub-blocks that decode one address, because the reads would join
  if (spans_overlap()) begin : g_bad_decode
    $error("lat_regs: two register sub-blocks decode the same address");
  end

  // Lock group of a byte address, after the LOCK table
  function automatic logic [NLOCK-1:0] lock_group(apb_addr_t addr);
    int a;
    logic [NLOCK-1:0] group;
    a = int'(addr) & ~3;
    group = '0;
    group[LOCK_DRP] = (a >= 'hE00 && a < 'hE80) || (a >= 'h1000 && a < 'h101C)
        || (a >= 'h1040 && a < 'h1080);
    group[LOCK_CT] = a >= 'hF00 && a < 'h1000;
    group[LOCK_LIM] = a == 'h004 || (a >= 'h100 && a < 'h120);
    group[LOCK_CAP] = (a >= 'h120 && a < 'h130) || (a >= 'h180 && a < 'h180 + 4 * NLIMIT);
    group[LOCK_EST] = (a >= 'h130 && a < 'h138) || (a >= 'h200 && a < 'h200 + 4 * NPSTATE * NEVENT)
        || (a >= 'h400 && a < 'h600) || (a >= 'h1600 && a < 'h1600 + 12 * NPSTATE);
    group[LOCK_ALLOC] = a == 'h138 || (a >= 'h600 && a < 'hA00) || (a >= 'hB00 && a < 'hB80)
        || (a >= 'h1700 && a < 'h1700 + 12 * NPSTATE);
    group[LOCK_DVFS] = (a >= 'hB80 && a < 'hBD8) || (a >= 'h1400 && a < 'h1424);
    return group;
  endfunction

  // Served transfers and unit events, taken from the ports
  logic served_write;
  data_t strobed_data;
  logic commit_served;
  logic [2:0] boundary;
  logic [2:0] pending_expect;
  logic [NIRQ-1:0] irq_event;
  logic [NIRQ-1:0] irq_clear;
  logic [NLOCK-1:0] lock_expect;
  logic [NV-1:0] vreg_clear_expect;
  logic [NF-1:0] pll_clear_expect;
  logic [NV-1:0] vreg_err_seen_r;
  logic [NF-1:0] pll_err_seen_r;
  logic [NCLUSTER-1:0] therm_over_seen_r;

  // Word of a main-map register, as the 14-bit address shows it
  function automatic logic [11:0] main_word(word_t word);
    return {2'b00, word};
  endfunction

  // Map and page of the address, from the map table
  logic addr_main;
  logic addr_warn;
  logic addr_gb;
  logic addr_gb_unmapped;
  logic step_locked;
  assign addr_main = i_paddr < ADDR_WARN_PAGE;
  assign addr_warn = i_paddr >= ADDR_WARN_PAGE && i_paddr < ADDR_WARN_PAGE_END;
  assign addr_gb = i_paddr >= ADDR_GB_PAGE && i_paddr < ADDR_GB_PAGE_END;

  // Word w of the packed acknowledged levels, domain d at bits 2(d%16)+1 to 2(d%16)
  function automatic data_t vlevel_word(gb_level_t [NV-1:0] levels, int w);
    data_t word;
    word = '0;
    for (int d = 0; d < NV; d++) begin
      if (d / 16 == w) word[2*(d%16)+:2] = levels[d];
    end
    return word;
  endfunction

  // Unlisted words of the guardband page, by the page table
  always_comb begin
    int a;
    a = int'(i_paddr) & ~3;
    addr_gb_unmapped = (a >= 'h1430 + 4 * GB_VLEVEL_WORDS && a < 'h1440)
        || (a >= 'h1540 && a < 'h1600) || (a >= 'h1600 + 12 * NPSTATE && a < 'h1700)
        || (a >= 'h1700 + 12 * NPSTATE && a < 'h1800);
  end

  // VF table write rule, as the GB_STEP write follows it
  assign step_locked = o_dvfs_cfg.enable || i_dvfs_busy || |i_vreg_err || |i_pll_err;

  assign served_write = o_pready && i_pwrite && !o_pslverr;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobed_data[8*b+:8] = i_pstrb[b] ? i_pwdata[8*b+:8] : 8'd0;
    end
  end

  // Commit groups by the commit rules
  assign commit_served = served_write && (i_paddr[13:2] == main_word(ADDR_LIM_COMMIT[11:2]))
      && strobed_data[0];
  assign boundary = {i_long_boundary, i_short_boundary, i_epoch_start};

  always_comb begin
    for (int g = 0; g < 3; g++) begin
      if (pending_r[g] && boundary[g]) begin
        pending_expect[g] = 1'b0;
      end else begin
        pending_expect[g] = pending_r[g] || commit_served;
      end
    end
  end

  // Remember the error and thermal levels, low before cycle 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vreg_err_seen_r   <= '0;
      pll_err_seen_r    <= '0;
      therm_over_seen_r <= '0;
    end else begin
      vreg_err_seen_r   <= i_vreg_err;
      pll_err_seen_r    <= i_pll_err;
      therm_over_seen_r <= i_therm_over;
    end
  end

  // Interrupt events by the source table
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_TLM_MISSING] = i_tlm_missing != '0;
    irq_event[IRQ_TLM_OOS] = i_tlm_oos != '0;
    irq_event[IRQ_CAP_SAT_HI] = i_cap_valid && i_cap_sat_hi;
    irq_event[IRQ_CAP_SAT_LO] = i_cap_valid && i_cap_sat_lo;
    irq_event[IRQ_FLOOR_LIMIT] = i_alloc_valid && i_floor_limit;
    for (int d = 0; d < NV; d++) begin
      if (i_vreg_err[d] && !vreg_err_seen_r[d]) irq_event[IRQ_DVFS_ERR] = 1'b1;
    end
    for (int f = 0; f < NF; f++) begin
      if (i_pll_err[f] && !pll_err_seen_r[f]) irq_event[IRQ_DVFS_ERR] = 1'b1;
    end
    irq_event[IRQ_ACK_UNEXPECTED] = i_ack_unexpected;
    for (int k = 0; k < NCLUSTER; k++) begin
      if (i_therm_over[k] && !therm_over_seen_r[k]) irq_event[IRQ_THERM_OVER] = 1'b1;
    end
    irq_event[IRQ_CUR_TRIP] = i_cur_trip != '0;
    irq_event[IRQ_DRP_CROSS] = i_drp_cross != '0;
    irq_event[IRQ_EVT_OVERFLOW] = i_evt_overflow;
    irq_event[IRQ_WARN_TRIP] = i_warn_trip_evt != '0;
    irq_event[IRQ_GB_MAX_RAISE] = i_gb_max_evt;
  end

  assign irq_clear = (served_write && (i_paddr[13:2] == main_word(ADDR_IRQ_STATUS[11:2]))) ?
      strobed_data[NIRQ-1:0] : '0;

  // Lock bits, set by a served write of LOCK
  assign lock_expect = lock | ((served_write && (i_paddr[13:2] == main_word(ADDR_LOCK[11:2]))) ?
      strobed_data[NLOCK-1:0] : '0);

  // Domain error clears, one per written 1
  always_comb begin
    for (int d = 0; d < NV; d++) begin
      vreg_clear_expect[d] = served_write && strobed_data[d%32]
          && (i_paddr[13:2] == main_word(ADDR_DVFS_VREG_ERR_LO[11:2] + word_t'(d / 32)));
    end
    for (int f = 0; f < NF; f++) begin
      pll_clear_expect[f] = served_write && strobed_data[f%32]
          && (i_paddr[13:2] == main_word(ADDR_DVFS_PLL_ERR_LO[11:2] + word_t'(f / 32)));
    end
  end

  // APB response
  a_refused_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pready && (!$past(i_rst_n) || (i_pwrite && !i_pprot[0])) |-> o_pslverr);

  a_prdata_idle :
  assert property (@(posedge i_clk) o_prdata != '0 |-> o_pready && !i_pwrite && !o_pslverr);

  // The sub-blocks strobed without the VF lock must never decode a VF entry
  a_vf_entry_direct_only :
  assert property (@(posedge i_clk) direct_vf_entry |-> !(tables_hit || limits_hit || evt_hit));

  a_error_no_clear :
  assert property (@(posedge i_clk) o_pslverr |-> !(|o_vreg_err_clr) && !(|o_pll_err_clr));

  a_error_settings_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |=> $stable(
      o_drp_cfg
  ) && $stable(
      o_warn_cfg
  ) && $stable(
      o_ct_cfg
  ) && $stable(
      o_dvfs_cfg
  ) && $stable(
      o_gb_cfg
  ) && $stable(
      o_gb_step
  ) && $stable(
      irq_enable_r
  ) && $stable(
      u_limits.cap_shadow_r
  ) && $stable(
      u_limits.avg_shadow_r
  ) && $stable(
      u_limits.win_shadow_r
  ) && $stable(
      u_gb.u_scale.shadow_r
  ) && $stable(
      u_gb.u_vsq.shadow_r
  ) && $stable(
      lock
  ));

  a_settings_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !served_write |=> $stable(
      o_drp_cfg
  ) && $stable(
      o_warn_cfg
  ) && $stable(
      o_ct_cfg
  ) && $stable(
      o_dvfs_cfg
  ) && $stable(
      o_gb_cfg
  ) && $stable(
      o_gb_step
  ) && $stable(
      u_gb.u_scale.shadow_r
  ) && $stable(
      u_gb.u_vsq.shadow_r
  ) && $stable(
      u_limits.cap_shadow_r
  ) && $stable(
      u_limits.avg_shadow_r
  ) && $stable(
      u_limits.win_shadow_r
  ));

  a_error_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vreg_err_clr == vreg_clear_expect && o_pll_err_clr == pll_clear_expect);

  a_target_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pready && i_pwrite && addr_main
      && in_table(i_paddr[11:2], ADDR_ALLOC_TARGET[11:2], word_t'(NA)) |-> o_pslverr);

  // Locks
  a_lock_set_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> lock == $past(lock_expect));

  a_locked_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pready && i_pwrite && |(lock_group(i_paddr) & lock) |-> o_pslverr);

  // The table shadows change only on a write that hits them, which the
  // table model asserts, so a table write refused here keeps them.
  a_pending_tables_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r[PEND_EPOCH] |-> !(write_nonvf_main && tables_hit) && !(write_gb && gb_shadowed));

  a_pending_shadow_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[PEND_EPOCH] |=> $stable(
      u_limits.cap_shadow_r.kp
  ) && $stable(
      u_limits.cap_shadow_r.ki
  ) && $stable(
      u_limits.cap_shadow_r.gain
  ) && $stable(
      u_limits.cap_shadow_r.min_mw
  ) && $stable(
      u_limits.cap_shadow_r.max_mw
  ) && $stable(
      u_limits.cap_shadow_r.limit_en
  ) && $stable(
      u_limits.cap_shadow_r.limit_mw[LIMIT_FAST]
  ) && $stable(
      u_tables.u_est_weight.u_weight.shadow_r
  ) && $stable(
      u_tables.u_est_leak.u_dyn_scale.shadow_r
  ) && $stable(
      u_tables.u_est_leak.u_leak_scale.shadow_r
  ) && $stable(
      u_tables.u_est_leak.u_leak.shadow_r
  ) && $stable(
      u_tables.u_alloc_domain.u_manual.shadow_r
  ) && $stable(
      u_tables.u_alloc_domain.u_weight.shadow_r
  ) && $stable(
      u_tables.u_alloc_domain.u_target.shadow_r
  ) && $stable(
      u_tables.u_alloc_bound.u_floor.shadow_r
  ) && $stable(
      u_tables.u_alloc_bound.u_ceil.shadow_r
  ) && $stable(
      u_tables.u_alloc_price.u_pcoef.shadow_r
  ) && $stable(
      u_tables.u_alloc_price.u_vsq.shadow_r
  ) && $stable(
      u_gb.u_scale.shadow_r
  ) && $stable(
      u_gb.u_vsq.shadow_r
  ));

  a_pending_short_shadow_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[PEND_SHORT] |=> $stable(
      u_limits.cap_shadow_r.limit_mw[LIMIT_SHORT]
  ) && $stable(
      u_limits.avg_shadow_r.short_shift
  ) && $stable(
      u_limits.win_shadow_r.short_len
  ));

  a_pending_long_shadow_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[PEND_LONG] |=> $stable(
      u_limits.cap_shadow_r.limit_mw[LIMIT_LONG]
  ) && $stable(
      u_limits.avg_shadow_r.long_shift
  ) && $stable(
      u_limits.win_shadow_r.long_len
  ));

  // Commits
  a_epoch_commit_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_epoch_start && pending_r[PEND_EPOCH]) |=> $stable(
      o_est_cfg
  ) && $stable(
      o_alloc_cfg
  ) && $stable(
      o_gb_scale
  ) && $stable(
      o_gb_vsq
  ) && $stable(
      o_cap_cfg.kp
  ) && $stable(
      o_cap_cfg.ki
  ) && $stable(
      o_cap_cfg.gain
  ) && $stable(
      o_cap_cfg.min_mw
  ) && $stable(
      o_cap_cfg.max_mw
  ) && $stable(
      o_cap_cfg.limit_en
  ) && $stable(
      o_cap_cfg.limit_mw[LIMIT_FAST]
  ));

  a_epoch_commit_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_epoch_start && pending_r[PEND_EPOCH] |=> o_cap_cfg.kp == $past(
      u_limits.cap_shadow_r.kp
  ) && o_cap_cfg.ki == $past(
      u_limits.cap_shadow_r.ki
  ) && o_cap_cfg.gain == $past(
      u_limits.cap_shadow_r.gain
  ) && o_cap_cfg.min_mw == $past(
      u_limits.cap_shadow_r.min_mw
  ) && o_cap_cfg.max_mw == $past(
      u_limits.cap_shadow_r.max_mw
  ) && o_cap_cfg.limit_en == $past(
      u_limits.cap_shadow_r.limit_en
  ) && o_cap_cfg.limit_mw[LIMIT_FAST] == $past(
      u_limits.cap_shadow_r.limit_mw[LIMIT_FAST]
  ));

  a_short_commit_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_short_boundary && pending_r[PEND_SHORT]) |=> $stable(
      o_win_cfg.short_len
  ) && $stable(
      o_avg_cfg.short_shift
  ) && $stable(
      o_cap_cfg.limit_mw[LIMIT_SHORT]
  ));

  a_long_commit_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_long_boundary && pending_r[PEND_LONG]) |=> $stable(
      o_win_cfg.long_len
  ) && $stable(
      o_avg_cfg.long_shift
  ) && $stable(
      o_cap_cfg.limit_mw[LIMIT_LONG]
  ));

  a_pending_clears_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> pending_r == $past(
      pending_expect
  ));

  // Interrupts
  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_event != '0 |=> (irq_status_r & $past(irq_event)) == $past(irq_event));

  a_irq_status_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=>
      (irq_status_r & ~$past(irq_status_r) & ~$past(irq_event)) == '0
      && ($past(irq_status_r) & ~irq_status_r & ~$past(irq_clear)) == '0);

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  // Event log reads
  a_pop_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_pop |=> o_pready && !i_pwrite && o_prdata[31]
      && o_prdata[EVT_CLUSTER_LSB+:$bits(cluster_t)] == $past(i_evt_head.cluster)
      && o_prdata[$bits(drp_code_t)-1:0] == $past(i_evt_head.code));

  a_valid_entry_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pready && (i_paddr[13:2] == main_word(ADDR_DRP_EVENT_LOG[11:2])) && o_prdata[31]
      |-> $past(o_evt_pop));

  a_gb_step_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pready && i_pwrite && i_paddr[13:2] == ADDR_GB_STEP[13:2] && step_locked |-> o_pslverr);

  a_gb_step_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      o_gb_step
  ) |-> $past(
      served_write && !step_locked && i_paddr[13:2] == ADDR_GB_STEP[13:2]
  ));

  a_gb_vlevel_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pready && !i_pwrite && !o_pslverr && addr_gb
      && in_table(i_paddr[11:2], ADDR_GB_VLEVELS[11:2], word_t'(GB_VLEVEL_WORDS))
      |-> o_prdata == vlevel_word($past(i_gb_vlevel), int'(i_paddr[3:2])));

  // Pages
  a_unmapped_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pready && (i_paddr >= ADDR_GB_PAGE_END || addr_gb_unmapped) |-> o_pslverr);

  a_other_page_no_pop :
  assert property (@(posedge i_clk) o_evt_pop |-> addr_main);

  a_other_page_no_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup && !addr_main |=> $stable(hold_r));

  a_other_page_no_table_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup && !addr_main |=> $stable(u_tables.o_value) && $stable(u_tables.o_base));

  a_other_page_no_clear :
  assert property (@(posedge i_clk) !addr_main |->
      !o_evt_drop_clear && !(|o_vreg_err_clr) && !(|o_pll_err_clr));

  a_other_page_main_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !addr_main |=> $stable(
      o_drp_cfg
  ) && $stable(
      o_ct_cfg
  ) && $stable(
      o_dvfs_cfg
  ) && $stable(
      irq_enable_r
  ) && $stable(
      lock
  ) && $stable(
      u_limits.cap_shadow_r
  ) && $stable(
      u_limits.avg_shadow_r
  ) && $stable(
      u_limits.win_shadow_r
  ) && $stable(
      u_tables.u_est_weight.u_weight.shadow_r
  ) && $stable(
      u_tables.u_alloc_domain.u_weight.shadow_r
  ));

  a_main_write_warn_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(served_write && addr_warn) |=> $stable(o_warn_cfg));

  a_main_write_gb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(served_write && addr_gb) |=> $stable(o_gb_cfg) && $stable(o_gb_step));

  a_other_page_no_gb_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup && !addr_gb |=> $stable(u_gb.o_table_value) && $stable(u_gb.o_table_base));
`endif

endmodule
