// Early droop warning registers
module lat_regs_warn
  import lat_pkg::*;
  import lat_regmap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [      9:0] i_addr,
    output logic             o_hit,
    output logic             o_read_only,
    output logic [NLOCK-1:0] o_lock,
    output logic [     31:0] o_value,
    input  logic             i_write,
    input  logic [     13:0] i_write_value,

    // Settings
    output warn_cfg_t o_warn_cfg,

    // Unit status and statistics pulses
    input logic      [NCLUSTER-1:0] i_warn,
    input warn_avg_t [NCLUSTER-1:0] i_fast,
    input warn_avg_t [NCLUSTER-1:0] i_slow,
    input logic      [NCLUSTER-1:0] i_trip_evt,
    input logic      [NCLUSTER-1:0] i_hit_evt,
    input logic      [NCLUSTER-1:0] i_unwarned_evt
);

  // Byte addresses
  localparam apb_addr_t ADDR_WARN_CTRL = 14'h1000;
  localparam apb_addr_t ADDR_WARN_SCOPE = 14'h1004;
  localparam apb_addr_t ADDR_WARN_LEVEL = 14'h1008;
  localparam apb_addr_t ADDR_WARN_SHIFT = 14'h100C;
  localparam apb_addr_t ADDR_WARN_HOLD = 14'h1010;
  localparam apb_addr_t ADDR_WARN_BLANK = 14'h1014;
  localparam apb_addr_t ADDR_WARN_WINDOW = 14'h1018;
  localparam apb_addr_t ADDR_WARN_THRESH = 14'h1040;
  localparam apb_addr_t ADDR_WARN_TRIPPED = 14'h1080;
  localparam apb_addr_t ADDR_WARN_AVG = 14'h10C0;
  localparam apb_addr_t ADDR_WARN_COUNT = 14'h1100;

  // Statistics counters: WARN_COUNT, WARN_HIT and DRP_UNWARNED, one cluster a word
  // The three tables follow each other at a stride of 16 words, so a counter's
  // index is its word offset from WARN_COUNT(0).
  localparam int NSTAT = 3;
  localparam int NCOUNTER = NSTAT * NCLUSTER;

  // Reset values
  localparam thr_level_t LEVEL_RESET = 3'd2;
  localparam logic [1:0] FAST_SHIFT_RESET = 2'd2;
  localparam logic [2:0] SLOW_SHIFT_RESET = 3'd5;
  localparam warn_count_t HOLD_RESET = 12'd64;
  localparam warn_count_t BLANK_RESET = 12'd256;
  localparam warn_count_t WINDOW_RESET = 12'd128;
  localparam warn_code_t RISE_RESET = 6'd8;
  localparam warn_code_t REARM_RESET = 6'd4;

  typedef logic [15:0] stat_t;
  typedef logic [5:0] entry_t;
  typedef logic [3:0] cluster_index_t;

  function automatic warn_cfg_t warn_reset();
    warn_cfg_t cfg;
    cfg            = '0;
    cfg.level      = LEVEL_RESET;
    cfg.fast_shift = FAST_SHIFT_RESET;
    cfg.slow_shift = SLOW_SHIFT_RESET;
    cfg.hold       = HOLD_RESET;
    cfg.blank      = BLANK_RESET;
    cfg.window     = WINDOW_RESET;
    for (int k = 0; k < NCLUSTER; k++) begin
      cfg.rise[k]  = RISE_RESET;
      cfg.rearm[k] = REARM_RESET;
    end
    return cfg;
  endfunction

  // Clear first, then count the pulse, stopping at all ones
  function automatic stat_t stat_next(stat_t count, logic zero, logic step);
    stat_t start;
    start = zero ? '0 : count;
    return (step && start != '1) ? start + 1'b1 : start;
  endfunction

  warn_cfg_t                    cfg_r;
  warn_cfg_t                    cfg_nxt;
  stat_t     [NCOUNTER-1:0]     count_r;
  stat_t     [NCOUNTER-1:0]     count_nxt;
  logic      [NCOUNTER-1:0]     pulse;
  logic      [NCOUNTER-1:0]     clear;
  logic                         stat_hit;
  entry_t                       stat_index;

  assign pulse = {i_unwarned_evt, i_hit_evt, i_trip_evt};

  // Decode the counter tables
  assign stat_hit = in_table(i_addr, ADDR_WARN_COUNT[11:2], word_t'(NCOUNTER));
  assign stat_index = entry_t'(i_addr - ADDR_WARN_COUNT[11:2]);

  // Read the settings, the unit status and the counters
  always_comb begin
    cluster_index_t index;
    index       = '0;
    o_hit       = 1'b1;
    o_read_only = 1'b0;
    o_value     = '0;
    case (i_addr)
      ADDR_WARN_CTRL[11:2]:   o_value = 32'(cfg_r.enable);
      ADDR_WARN_SCOPE[11:2]:  o_value = 32'(cfg_r.scope_group);
      ADDR_WARN_LEVEL[11:2]:  o_value = 32'(cfg_r.level);
      ADDR_WARN_SHIFT[11:2]:  o_value = {25'd0, cfg_r.slow_shift, 2'd0, cfg_r.fast_shift};
      ADDR_WARN_HOLD[11:2]:   o_value = 32'(cfg_r.hold);
      ADDR_WARN_BLANK[11:2]:  o_value = 32'(cfg_r.blank);
      ADDR_WARN_WINDOW[11:2]: o_value = 32'(cfg_r.window);
      ADDR_WARN_TRIPPED[11:2]: begin
        o_value     = 32'(i_warn);
        o_read_only = 1'b1;
      end
      default: begin
        if (in_table(i_addr, ADDR_WARN_THRESH[11:2], word_t'(NCLUSTER))) begin
          index   = cluster_index_t'(i_addr - ADDR_WARN_THRESH[11:2]);
          o_value = {18'd0, cfg_r.rearm[index], 2'd0, cfg_r.rise[index]};
        end else if (in_table(i_addr, ADDR_WARN_AVG[11:2], word_t'(NCLUSTER))) begin
          index       = cluster_index_t'(i_addr - ADDR_WARN_AVG[11:2]);
          o_value     = {2'd0, i_slow[index], 2'd0, i_fast[index]};
          o_read_only = 1'b1;
        end else if (stat_hit) begin
          o_value = 32'(count_r[stat_index]);
        end else begin
          o_hit = 1'b0;
        end
      end
    endcase
  end

  // Lock the settings with the droop group, leaving the counters writable
  always_comb begin
    o_lock = '0;
    o_lock[LOCK_DRP] = o_hit && !o_read_only && !stat_hit;
  end

  // Write the settings
  always_comb begin
    cluster_index_t index;
    index   = '0;
    cfg_nxt = cfg_r;
    if (i_write) begin
      case (i_addr)
        ADDR_WARN_CTRL[11:2]: cfg_nxt.enable = i_write_value[0];
        ADDR_WARN_SCOPE[11:2]: cfg_nxt.scope_group = i_write_value[0];
        ADDR_WARN_LEVEL[11:2]: cfg_nxt.level = i_write_value[2:0];
        ADDR_WARN_SHIFT[11:2]: begin
          cfg_nxt.fast_shift = i_write_value[1:0];
          cfg_nxt.slow_shift = i_write_value[6:4];
        end
        ADDR_WARN_HOLD[11:2]: cfg_nxt.hold = i_write_value[11:0];
        ADDR_WARN_BLANK[11:2]: cfg_nxt.blank = i_write_value[11:0];
        ADDR_WARN_WINDOW[11:2]: cfg_nxt.window = i_write_value[11:0];
        default: begin
          if (in_table(i_addr, ADDR_WARN_THRESH[11:2], word_t'(NCLUSTER))) begin
            index = cluster_index_t'(i_addr - ADDR_WARN_THRESH[11:2]);
            cfg_nxt.rise[index] = i_write_value[5:0];
            cfg_nxt.rearm[index] = i_write_value[13:8];
          end
        end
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
      cfg_r   <= warn_reset();
      count_r <= '0;
    end else begin
      cfg_r   <= cfg_nxt;
      count_r <= count_nxt;
    end
  end

  assign o_warn_cfg = cfg_r;

  // Assertions
`ifndef SYNTHESIS
  // Refuse a cluster count that breaks the stride of the counter tables
  if (4 * NCLUSTER != 'h40) begin : g_bad_stride
    $error("lat_regs_warn: the counter tables need 16 clusters");
  end

  a_settings_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_write |=> $stable(cfg_r));

  a_write_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> o_hit && !o_read_only);

  a_one_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(clear));

  for (genvar i = 0; i < NCOUNTER; i++) begin : g_count_check
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> count_r[i] == (
        $past(clear[i]) ? stat_t'($past(pulse[i])) :
        $past(count_r[i]) + stat_t'($past(pulse[i]) && $past(count_r[i]) != '1)));
  end
`endif

endmodule
