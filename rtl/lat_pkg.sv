// Shared types
package lat_pkg;

  import lat_cfg_pkg::*;

  // Block sizes
  localparam int NCORE = 64;
  localparam int NCLUSTER = 16;
  localparam int NGROUP = 4;
  localparam int NRAIL = 4;
  localparam int NPSTATE = 16;
  localparam int NEVENT = 8;
  localparam int NLIMIT = 23;
  localparam int NLIMIT_PWR = 3;

  // Limit slots in capping order
  localparam int LIMIT_FAST = 0;
  localparam int LIMIT_SHORT = 1;
  localparam int LIMIT_LONG = 2;
  localparam int LIMIT_CUR0 = 3;
  localparam int LIMIT_THERM0 = 7;

  // Epoch and telemetry schedule
  localparam int EPOCH_BITS = 10;
  localparam int EPOCH_CYCLES = 1024;
  localparam int TLM_SLOT_BASE = 16;
  localparam int TLM_BEATS = 4;
  localparam int NSLOT = 256;
  localparam int TLM_TREE_LATENCY = 6;
  localparam int EST_READY_CYCLE = 300;
  localparam int AVG_READY_CYCLE = 330;
  localparam int CAP_READY_CYCLE = 362;
  localparam int ALLOC_READY_CYCLE = 700;

  // Scalar widths
  typedef logic [63:0] timebase_t;
  typedef logic [EPOCH_BITS-1:0] epoch_cycle_t;
  typedef logic [5:0] drp_code_t;
  typedef logic [2:0] thr_level_t;
  typedef logic [3:0] pstate_t;
  typedef logic [7:0] vcode_t;
  typedef logic [7:0] fcode_t;
  typedef logic [19:0] mw_t;
  typedef logic [11:0] cur_code_t;
  typedef logic [9:0] therm_code_t;
  typedef logic [15:0] evt_count_t;
  typedef logic [10:0] epoch_span_t;
  typedef logic [7:0] win_len_t;
  typedef logic [3:0] win_shift_t;
  typedef logic [15:0] dwell_t;
  typedef logic [15:0] gain_t;
  typedef logic [11:0] est_weight_t;
  typedef logic [15:0] leak_entry_t;

  // Integrator and headroom widths
  localparam int CAP_FRAC = 12;
  localparam int INTEG_W = 34;
  localparam int HEADROOM_W = 24;
  typedef logic signed [INTEG_W-1:0] integ_t;
  typedef logic signed [HEADROOM_W-1:0] headroom_t;

  // Throttle tree P-state lane
  typedef enum logic [1:0] {
    PS_MODE_CORE    = 2'd0,
    PS_MODE_CLUSTER = 2'd1,
    PS_MODE_GROUP   = 2'd2,
    PS_MODE_BCAST   = 2'd3
  } ps_mode_e;

  typedef struct packed {
    logic       valid;
    ps_mode_e   mode;
    logic [5:0] dest;
    logic [3:0] group_mask;
    pstate_t    pstate;
  } ps_cmd_t;

  // Throttle tree lane, one level per group
  typedef thr_level_t [NGROUP-1:0] thr_lane_t;

  // Telemetry beat at the tree root
  typedef struct packed {
    logic        valid;
    logic [7:0]  slot;
    logic        absent;
    logic [31:0] data;
  } tlm_beat_t;

  // Voltage-guardband adaptation: four levels per cluster, level 0 exactly the VF table
  localparam int GB_LEVELS = 4;
  typedef logic [1:0] gb_level_t;
  typedef logic [7:0] gb_count_t;
  typedef logic [3:0] gb_calm_t;
  typedef logic [4:0] gb_step_t;
  typedef logic [11:0] gb_scale_t;

  // Guardband settings, in force at the next epoch boundary
  typedef struct packed {
    logic       enable;
    logic [7:0] period;
    gb_count_t  high;
    gb_count_t  low;
    gb_calm_t   calm;
    thr_level_t severe;
    gb_level_t  min_level;
    gb_level_t  max_level;
  } gb_cfg_t;

  // Guardband table parts above level 0, committed with the estimator and allocator tables
  typedef gb_scale_t [GB_LEVELS-1:1][NPSTATE-1:0] gb_scale_tab_t;
  typedef logic [GB_LEVELS-1:1][NPSTATE-1:0][15:0] gb_vsq_tab_t;

  // Voltage report of one voltage domain for the counted epoch
  typedef struct packed {
    pstate_t     old_idx;
    pstate_t     new_idx;
    gb_level_t   old_level;
    gb_level_t   new_level;
    epoch_span_t n_old;
    vcode_t      vcode;
  } vrep_t;

  // Voltage-frequency table entry
  typedef struct packed {
    vcode_t vcode;
    fcode_t fcode;
  } vf_entry_t;

  // Droop settings, in force from the cycle after the write
  typedef struct packed {
    drp_code_t [NCLUSTER-1:0] trip;
    drp_code_t [NCLUSTER-1:0] rearm;
    logic                     filter_en;
    drp_code_t [7:2]          sev_depth;
    logic                     scope_group;
    dwell_t                   release_dwell;
  } drp_cfg_t;

  // Early droop warning: cluster rates of 0 to 60, averages with 8 fractional bits
  typedef logic [3:0] issue_rate_t;
  localparam int WARN_RATE_W = 6;
  localparam int WARN_FRAC = 8;
  localparam int WARN_AVG_W = WARN_RATE_W + WARN_FRAC;
  typedef logic [WARN_RATE_W-1:0] warn_rate_t;
  typedef logic [WARN_AVG_W-1:0] warn_avg_t;
  typedef logic [11:0] warn_count_t;
  typedef logic [5:0] warn_code_t;

  // Early droop warning settings, in force from the cycle after the write
  typedef struct packed {
    logic                      enable;
    logic                      scope_group;
    thr_level_t                level;
    logic [1:0]                fast_shift;
    logic [2:0]                slow_shift;
    warn_count_t               hold;
    warn_count_t               blank;
    warn_count_t               window;
    warn_code_t [NCLUSTER-1:0] rise;
    warn_code_t [NCLUSTER-1:0] rearm;
  } warn_cfg_t;

  // Current and thermal limiter settings, in force from the cycle after the write
  typedef struct packed {
    cur_code_t [NRAIL-1:0]      cur_limit;
    logic [3:0]                 trip_count;
    logic [3:0]                 release_count;
    thr_level_t                 cur_level;
    therm_code_t [NCLUSTER-1:0] therm_limit;
  } ct_cfg_t;

  // Averager settings, committed per window
  typedef struct packed {
    win_shift_t short_shift;
    win_shift_t long_shift;
  } avg_cfg_t;

  // Window lengths in epochs, committed per window
  typedef struct packed {
    win_len_t short_len;
    win_len_t long_len;
  } win_cfg_t;

  // Capping controller settings (limit_mw per window, the rest at the epoch boundary)
  typedef struct packed {
    mw_t [NLIMIT_PWR-1:0] limit_mw;
    logic [NLIMIT-1:0]    limit_en;
    gain_t [NLIMIT-1:0]   gain;
    logic [15:0]          kp;
    logic [15:0]          ki;
    mw_t                  min_mw;
    mw_t                  max_mw;
  } cap_cfg_t;

  // Estimator tables, committed at the epoch boundary
  typedef struct packed {
    est_weight_t [NPSTATE-1:0][NEVENT-1:0] weight;
    leak_entry_t [15:0][7:0]               leak;
    logic [15:0]                           dyn_scale;
    logic [15:0]                           leak_scale;
  } est_cfg_t;

  // Allocator tables, committed at the epoch boundary
  typedef struct packed {
    logic                     manual;
    pstate_t [NA-1:0]         manual_target;
    logic [NA-1:0][7:0]       weight;
    logic [NA-1:0][15:0]      floor_mw;
    logic [NA-1:0][15:0]      ceil_mw;
    logic [NPSTATE-1:0][15:0] pcoef;
    logic [NPSTATE-1:0][15:0] vsq;
  } alloc_cfg_t;

  // DVFS settings
  typedef struct packed {
    logic                    enable;
    vf_entry_t [NPSTATE-1:0] vf;
    pstate_t                 boot_pstate;
    logic [15:0]             vreg_timeout;
    logic [15:0]             pll_timeout;
    logic [15:0]             req_gap;
  } dvfs_cfg_t;

  // Droop event log entry
  localparam int EVT_LOG_DEPTH = 32;
  localparam int EVT_DROP_W = 16;
  typedef logic [$clog2(NCLUSTER)-1:0] cluster_t;
  typedef logic [$clog2(EVT_LOG_DEPTH):0] evt_fill_t;

  typedef struct packed {
    timebase_t stamp;
    cluster_t  cluster;
    drp_code_t code;
  } drp_evt_t;

  // Lock bits, one per settings group
  localparam int NLOCK = 7;
  typedef enum int {
    LOCK_DRP   = 0,
    LOCK_CT    = 1,
    LOCK_LIM   = 2,
    LOCK_CAP   = 3,
    LOCK_EST   = 4,
    LOCK_ALLOC = 5,
    LOCK_DVFS  = 6
  } lock_bit_e;

endpackage
