// Voltage guardband registers
module lat_regs_gb
  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_regmap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [      9:0] i_addr,
    input  logic             i_setup,
    output logic             o_hit,
    output logic             o_read_only,
    output logic             o_shadowed,
    output logic             o_vf_entry,
    output logic [NLOCK-1:0] o_lock,
    output logic [     31:0] o_value,
    output logic [     15:0] o_table_value,
    output logic [     15:0] o_table_base,
    input  logic             i_write,
    input  logic [     15:0] i_write_value,
    input  logic             i_load,

    // Sequencer state of the VF table write rule
    input logic          i_dvfs_enable,
    input logic          i_dvfs_busy,
    input logic [NV-1:0] i_vreg_err,
    input logic [NF-1:0] i_pll_err,

    // Settings and table parts
    output gb_cfg_t       o_gb_cfg,
    output gb_step_t      o_gb_step,
    output gb_scale_tab_t o_gb_scale,
    output gb_vsq_tab_t   o_gb_vsq,

    // Unit status and statistics pulses
    input gb_level_t [NCLUSTER-1:0] i_level,
    input gb_level_t [      NV-1:0] i_vlevel,
    input gb_count_t [NCLUSTER-1:0] i_count,
    input gb_calm_t  [NCLUSTER-1:0] i_calm,
    input logic      [NCLUSTER-1:0] i_severe,
    input logic      [         8:0] i_period_left,
    input logic      [NCLUSTER-1:0] i_raise_evt,
    input logic      [NCLUSTER-1:0] i_lower_evt
);

  // Byte addresses
  localparam apb_addr_t ADDR_GB_CTRL = 14'h1400;
  localparam apb_addr_t ADDR_GB_PERIOD = 14'h1404;
  localparam apb_addr_t ADDR_GB_HIGH = 14'h1408;
  localparam apb_addr_t ADDR_GB_LOW = 14'h140C;
  localparam apb_addr_t ADDR_GB_CALM = 14'h1410;
  localparam apb_addr_t ADDR_GB_SEVERE = 14'h1414;
  localparam apb_addr_t ADDR_GB_MIN = 14'h1418;
  localparam apb_addr_t ADDR_GB_MAX = 14'h141C;
  localparam apb_addr_t ADDR_GB_STEP = 14'h1420;
  localparam apb_addr_t ADDR_GB_PERIOD_LEFT = 14'h1424;
  localparam apb_addr_t ADDR_GB_SEVERE_FLAGS = 14'h1428;
  localparam apb_addr_t ADDR_GB_LEVELS = 14'h142C;
  localparam apb_addr_t ADDR_GB_VLEVELS = 14'h1430;
  localparam apb_addr_t ADDR_GB_COUNT = 14'h1440;
  localparam apb_addr_t ADDR_GB_CALM_COUNT = 14'h1480;
  localparam apb_addr_t ADDR_GB_RAISES = 14'h14C0;
  localparam apb_addr_t ADDR_GB_EST_SCALE = 14'h1600;
  localparam apb_addr_t ADDR_ALLOC_VSQ_GB = 14'h1700;

  // Acknowledged levels, 16 domains a word
  localparam int NVWORD = (NV + 15) / 16;
  localparam int VLEVEL_W = $bits(gb_level_t) * NV;

  // Raise and lower counters, GB_LOWERS right after GB_RAISES
  localparam int NSTAT = 2;
  localparam int NCOUNTER = NSTAT * NCLUSTER;

  // Table parts of levels 1 to 3, row fastest
  localparam int NENTRY = (GB_LEVELS - 1) * NPSTATE;

  // Reset values
  localparam logic [7:0] PERIOD_RESET = 8'd16;
  localparam gb_count_t HIGH_RESET = 8'd4;
  localparam gb_calm_t CALM_RESET = 4'd4;
  localparam gb_scale_t SCALE_RESET = 12'd1024;

  typedef logic [15:0] stat_t;
  typedef logic [4:0] entry_t;
  typedef logic [3:0] cluster_index_t;
  typedef logic [1:0] word_index_t;

  function automatic gb_cfg_t gb_reset();
    gb_cfg_t cfg;
    cfg        = '0;
    cfg.period = PERIOD_RESET;
    cfg.high   = HIGH_RESET;
    cfg.calm   = CALM_RESET;
    return cfg;
  endfunction

  // Clear first, then count the pulse, stopping at all ones
  function automatic stat_t stat_next(stat_t count, logic zero, logic step);
    stat_t start;
    start = zero ? '0 : count;
    return (step && start != '1) ? start + 1'b1 : start;
  endfunction

  gb_cfg_t                        cfg_r;
  gb_cfg_t                        cfg_nxt;
  gb_step_t                       step_r;
  gb_step_t                       step_nxt;
  logic                           step_locked;
  stat_t     [NCOUNTER-1:0]       count_r;
  stat_t     [NCOUNTER-1:0]       count_nxt;
  logic      [NCOUNTER-1:0]       pulse;
  logic      [NCOUNTER-1:0]       clear;
  logic                           stat_hit;
  entry_t                         stat_index;
  logic                           setting_hit;
  logic      [    4*32-1:0]       vlevel_wide;
  logic                           scale_hit;
  gb_scale_t                      scale_value;
  gb_scale_t                      scale_base;
  gb_scale_t [  NENTRY-1:0]       scale_entry;
  logic                           vsq_hit;
  logic      [        15:0]       vsq_value;
  logic      [        15:0]       vsq_base;
  logic      [  NENTRY-1:0][15:0] vsq_entry;

  assign pulse = {i_lower_evt, i_raise_evt};

  // Pack the acknowledged levels into words
  always_comb begin
    vlevel_wide = '0;
    vlevel_wide[VLEVEL_W-1:0] = VLEVEL_W'(i_vlevel);
  end

  // Estimator scales of levels 1 to 3, committed with the estimator tables
  lat_regs_table #(
      .DEPTH(NENTRY),
      .WIDTH($bits(gb_scale_t)),
      .BASE (ADDR_GB_EST_SCALE[11:0]),
      .RESET(SCALE_RESET)
  ) u_scale (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (scale_hit),
      .o_value      (scale_value),
      .o_base       (scale_base),
      .i_write      (i_write),
      .i_write_value(i_write_value[11:0]),
      .i_load       (i_load),
      .o_table      (scale_entry)
  );

  // Allocator squared voltages of levels 1 to 3, committed with the allocator tables
  lat_regs_table #(
      .DEPTH(NENTRY),
      .WIDTH(16),
      .BASE (ADDR_ALLOC_VSQ_GB[11:0])
  ) u_vsq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (vsq_hit),
      .o_value      (vsq_value),
      .o_base       (vsq_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (vsq_entry)
  );

  assign o_gb_scale = gb_scale_tab_t'(scale_entry);
  assign o_gb_vsq = gb_vsq_tab_t'(vsq_entry);

  // Join the held table reads, each zero when it missed
  assign o_table_value = 16'(scale_value) | vsq_value;
  assign o_table_base = 16'(scale_base) | vsq_base;

  // Decode the counter tables
  assign stat_hit = in_table(i_addr, ADDR_GB_RAISES[11:2], word_t'(NCOUNTER));
  assign stat_index = entry_t'(i_addr - ADDR_GB_RAISES[11:2]);
  assign setting_hit = i_addr >= ADDR_GB_CTRL[11:2] && i_addr <= ADDR_GB_STEP[11:2];

  // Read the settings, the unit status and the counters
  always_comb begin
    cluster_index_t index;
    word_index_t    word;
    index       = '0;
    word        = '0;
    o_hit       = 1'b1;
    o_read_only = 1'b1;
    o_shadowed  = 1'b0;
    o_vf_entry  = 1'b0;
    o_value     = '0;
    if (setting_hit) begin
      o_read_only = 1'b0;
    end
    case (i_addr)
      ADDR_GB_CTRL[11:2]:         o_value = 32'(cfg_r.enable);
      ADDR_GB_PERIOD[11:2]:       o_value = 32'(cfg_r.period);
      ADDR_GB_HIGH[11:2]:         o_value = 32'(cfg_r.high);
      ADDR_GB_LOW[11:2]:          o_value = 32'(cfg_r.low);
      ADDR_GB_CALM[11:2]:         o_value = 32'(cfg_r.calm);
      ADDR_GB_SEVERE[11:2]:       o_value = 32'(cfg_r.severe);
      ADDR_GB_MIN[11:2]:          o_value = 32'(cfg_r.min_level);
      ADDR_GB_MAX[11:2]:          o_value = 32'(cfg_r.max_level);
      ADDR_GB_STEP[11:2]: begin
        o_value    = 32'(step_r);
        o_vf_entry = 1'b1;
      end
      ADDR_GB_PERIOD_LEFT[11:2]:  o_value = 32'(i_period_left);
      ADDR_GB_SEVERE_FLAGS[11:2]: o_value = 32'(i_severe);
      ADDR_GB_LEVELS[11:2]:       o_value = 32'(i_level);
      default: begin
        if (in_table(i_addr, ADDR_GB_VLEVELS[11:2], word_t'(NVWORD))) begin
          word    = word_index_t'(i_addr - ADDR_GB_VLEVELS[11:2]);
          o_value = vlevel_wide[32*int'(word)+:32];
        end else if (in_table(i_addr, ADDR_GB_COUNT[11:2], word_t'(NCLUSTER))) begin
          index   = cluster_index_t'(i_addr - ADDR_GB_COUNT[11:2]);
          o_value = 32'(i_count[index]);
        end else if (in_table(i_addr, ADDR_GB_CALM_COUNT[11:2], word_t'(NCLUSTER))) begin
          index   = cluster_index_t'(i_addr - ADDR_GB_CALM_COUNT[11:2]);
          o_value = 32'(i_calm[index]);
        end else if (stat_hit) begin
          o_value     = 32'(count_r[stat_index]);
          o_read_only = 1'b0;
        end else if (scale_hit || vsq_hit) begin
          o_read_only = 1'b0;
          o_shadowed  = 1'b1;
        end else begin
          o_hit = 1'b0;
        end
      end
    endcase
  end

  // Lock the settings with the DVFS group and each table part with its tables
  always_comb begin
    o_lock = '0;
    o_lock[LOCK_DVFS] = setting_hit;
    o_lock[LOCK_EST] = scale_hit;
    o_lock[LOCK_ALLOC] = vsq_hit;
  end

  // Refuse a step write while the sequencer runs or any domain is in error
  // The rule is applied here rather than in the write strobe, as at the VF
  // table, because busy and the error flags arrive late in the cycle.
  assign step_locked = i_dvfs_enable || i_dvfs_busy || |i_vreg_err || |i_pll_err;

  // Write the settings
  always_comb begin
    cfg_nxt  = cfg_r;
    step_nxt = step_r;
    if (i_write) begin
      case (i_addr)
        ADDR_GB_CTRL[11:2]:   cfg_nxt.enable = i_write_value[0];
        ADDR_GB_PERIOD[11:2]: cfg_nxt.period = i_write_value[7:0];
        ADDR_GB_HIGH[11:2]:   cfg_nxt.high = i_write_value[7:0];
        ADDR_GB_LOW[11:2]:    cfg_nxt.low = i_write_value[7:0];
        ADDR_GB_CALM[11:2]:   cfg_nxt.calm = i_write_value[3:0];
        ADDR_GB_SEVERE[11:2]: cfg_nxt.severe = i_write_value[2:0];
        ADDR_GB_MIN[11:2]:    cfg_nxt.min_level = i_write_value[1:0];
        ADDR_GB_MAX[11:2]:    cfg_nxt.max_level = i_write_value[1:0];
        ADDR_GB_STEP[11:2]: begin
          if (!step_locked) step_nxt = i_write_value[4:0];
        end
        default: ;
      endcase
    end
  end

  // Clear a counter on any write, whatever its data, and count the pulses
  always_comb begin
    for (int i = 0; i < NCOUNTER; i++) begin
      clear[i] = i_write && stat_hit && (stat_index == entry_t'(i));
      count_nxt[i] = stat_next(count_r[i], clear[i], pulse[i]);
    end
  end

  // Hold the settings and the counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r   <= gb_reset();
      step_r  <= '0;
      count_r <= '0;
    end else begin
      cfg_r   <= cfg_nxt;
      step_r  <= step_nxt;
      count_r <= count_nxt;
    end
  end

  assign o_gb_cfg  = cfg_r;
  assign o_gb_step = step_r;

  // Assertions
`ifndef SYNTHESIS
  // Refuse a layout that breaks the counter stride or the level words
  if (4 * NCLUSTER != 'h40 || NVWORD > 4) begin : g_bad_layout
    $error("lat_regs_gb: the page layout needs 16 clusters and at most 64 voltage domains");
  end

  a_settings_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_write |=> $stable(
      cfg_r
  ) && $stable(
      step_r
  ));

  a_step_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      step_r
  ) |-> !$past(
      step_locked
  ));

  a_write_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> o_hit && !o_read_only);

  a_one_decode :
  assert property (@(posedge i_clk) $onehot0({setting_hit, stat_hit, scale_hit, vsq_hit}));

  a_one_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(clear));

  a_table_lock :
  assert property (@(posedge i_clk) o_shadowed |-> o_lock[LOCK_EST] != o_lock[LOCK_ALLOC]);

  // Check each counter against the previous cycle's flops, because a |=> inside a
  // generate loop is not reliable in the simulator.
  stat_t [NCOUNTER-1:0] count_past_r;
  logic  [NCOUNTER-1:0] clear_past_r;
  logic  [NCOUNTER-1:0] pulse_past_r;
  logic                 past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
    end else begin
      past_valid_r <= 1'b1;
    end
    count_past_r <= count_r;
    clear_past_r <= clear;
    pulse_past_r <= pulse;
  end

  for (genvar i = 0; i < NCOUNTER; i++) begin : g_count_check
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        past_valid_r |-> count_r[i] == (clear_past_r[i] ? stat_t'(pulse_past_r[i]) :
        count_past_r[i] + stat_t'(pulse_past_r[i] && count_past_r[i] != '1)));
  end
`endif

endmodule
