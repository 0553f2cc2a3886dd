// Limit, window and capping registers
module lat_regs_limits
  import lat_pkg::*;
  import lat_regmap_pkg::*;
#(
    parameter logic [15:0] CAP_KP_RESET = 16'h1400,
    parameter logic [15:0] CAP_KI_RESET = 16'h0600
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [       9:0] i_addr,
    output logic              o_hit,
    output logic [       2:0] o_group,
    output logic [ NLOCK-1:0] o_lock,
    output logic              o_length,
    output logic [      31:0] o_value,
    output logic [      31:0] o_base,
    input  logic              i_write,
    input  logic [NLIMIT-1:0] i_write_value,

    // Group loads at the boundaries, epoch in bit 0, short in 1, long in 2
    input logic [2:0] i_load,

    // Settings
    output cap_cfg_t o_cap_cfg,
    output avg_cfg_t o_avg_cfg,
    output win_cfg_t o_win_cfg
);

  typedef logic [4:0] entry_t;

  // Byte addresses
  localparam reg_addr_t ADDR_LIM_FAST_MW = 12'h100;
  localparam reg_addr_t ADDR_LIM_SHORT_MW = 12'h104;
  localparam reg_addr_t ADDR_LIM_LONG_MW = 12'h108;
  localparam reg_addr_t ADDR_LIM_ENABLE = 12'h10C;
  localparam reg_addr_t ADDR_WIN_SHORT_LEN = 12'h110;
  localparam reg_addr_t ADDR_WIN_LONG_LEN = 12'h114;
  localparam reg_addr_t ADDR_AVG_SHORT_SHIFT = 12'h118;
  localparam reg_addr_t ADDR_AVG_LONG_SHIFT = 12'h11C;
  localparam reg_addr_t ADDR_CAP_KP = 12'h120;
  localparam reg_addr_t ADDR_CAP_KI = 12'h124;
  localparam reg_addr_t ADDR_CAP_MIN_MW = 12'h128;
  localparam reg_addr_t ADDR_CAP_MAX_MW = 12'h12C;
  localparam reg_addr_t ADDR_CAP_GAIN = 12'h180;

  // Reset values
  localparam mw_t FAST_LIMIT_RESET = 20'd200000;
  localparam mw_t SHORT_LIMIT_RESET = 20'd180000;
  localparam mw_t LONG_LIMIT_RESET = 20'd160000;
  localparam win_len_t SHORT_LEN_RESET = 8'd4;
  localparam win_len_t LONG_LEN_RESET = 8'd16;
  localparam win_shift_t SHORT_SHIFT_RESET = 4'd1;
  localparam win_shift_t LONG_SHIFT_RESET = 4'd3;
  localparam gain_t GAIN_RESET = 16'h0100;

  // Commit groups
  localparam int PEND_EPOCH = 0;
  localparam int PEND_SHORT = 1;
  localparam int PEND_LONG = 2;

  function automatic entry_t table_index(word_t addr, word_t base);
    return entry_t'(addr - base);
  endfunction

  function automatic cap_cfg_t cap_reset();
    cap_cfg_t cfg;
    cfg = '0;
    cfg.limit_mw[LIMIT_FAST] = FAST_LIMIT_RESET;
    cfg.limit_mw[LIMIT_SHORT] = SHORT_LIMIT_RESET;
    cfg.limit_mw[LIMIT_LONG] = LONG_LIMIT_RESET;
    cfg.limit_en = NLIMIT'((1 << NLIMIT_PWR) - 1);
    for (int i = 0; i < NLIMIT; i++) begin
      cfg.gain[i] = GAIN_RESET;
    end
    cfg.kp     = CAP_KP_RESET;
    cfg.ki     = CAP_KI_RESET;
    cfg.max_mw = '1;
    return cfg;
  endfunction

  cap_cfg_t cap_shadow_r;
  cap_cfg_t cap_shadow_nxt;
  cap_cfg_t cap_r;
  cap_cfg_t cap_nxt;
  avg_cfg_t avg_shadow_r;
  avg_cfg_t avg_shadow_nxt;
  avg_cfg_t avg_r;
  avg_cfg_t avg_nxt;
  win_cfg_t win_shadow_r;
  win_cfg_t win_shadow_nxt;
  win_cfg_t win_r;
  win_cfg_t win_nxt;

  // Read the active copy and the shadow copy
  always_comb begin
    entry_t index;
    index    = '0;
    o_hit    = 1'b1;
    o_group  = '0;
    o_lock   = '0;
    o_length = 1'b0;
    o_value  = '0;
    o_base   = '0;
    case (i_addr)
      ADDR_LIM_FAST_MW[11:2]: begin
        o_value = 32'(cap_r.limit_mw[LIMIT_FAST]);
        o_base = 32'(cap_shadow_r.limit_mw[LIMIT_FAST]);
        o_group[PEND_EPOCH] = 1'b1;
        o_lock[LOCK_LIM] = 1'b1;
      end
      ADDR_LIM_SHORT_MW[11:2]: begin
        o_value = 32'(cap_r.limit_mw[LIMIT_SHORT]);
        o_base = 32'(cap_shadow_r.limit_mw[LIMIT_SHORT]);
        o_group[PEND_SHORT] = 1'b1;
        o_lock[LOCK_LIM] = 1'b1;
      end
      ADDR_LIM_LONG_MW[11:2]: begin
        o_value = 32'(cap_r.limit_mw[LIMIT_LONG]);
        o_base = 32'(cap_shadow_r.limit_mw[LIMIT_LONG]);
        o_group[PEND_LONG] = 1'b1;
        o_lock[LOCK_LIM] = 1'b1;
      end
      ADDR_LIM_ENABLE[11:2]: begin
        o_value = 32'(cap_r.limit_en);
        o_base = 32'(cap_shadow_r.limit_en);
        o_group[PEND_EPOCH] = 1'b1;
        o_lock[LOCK_LIM] = 1'b1;
      end
      ADDR_WIN_SHORT_LEN[11:2]: begin
        o_value = 32'(win_r.short_len);
        o_base = 32'(win_shadow_r.short_len);
        o_group[PEND_SHORT] = 1'b1;
        o_lock[LOCK_LIM] = 1'b1;
        o_length = 1'b1;
      end
      ADDR_WIN_LONG_LEN[11:2]: begin
        o_value = 32'(win_r.long_len);
        o_base = 32'(win_shadow_r.long_len);
        o_group[PEND_LONG] = 1'b1;
        o_lock[LOCK_LIM] = 1'b1;
        o_length = 1'b1;
      end
      ADDR_AVG_SHORT_SHIFT[11:2]: begin
        o_value = 32'(avg_r.short_shift);
        o_base = 32'(avg_shadow_r.short_shift);
        o_group[PEND_SHORT] = 1'b1;
        o_lock[LOCK_LIM] = 1'b1;
      end
      ADDR_AVG_LONG_SHIFT[11:2]: begin
        o_value = 32'(avg_r.long_shift);
        o_base = 32'(avg_shadow_r.long_shift);
        o_group[PEND_LONG] = 1'b1;
        o_lock[LOCK_LIM] = 1'b1;
      end
      ADDR_CAP_KP[11:2]: begin
        o_value = 32'(cap_r.kp);
        o_base = 32'(cap_shadow_r.kp);
        o_group[PEND_EPOCH] = 1'b1;
        o_lock[LOCK_CAP] = 1'b1;
      end
      ADDR_CAP_KI[11:2]: begin
        o_value = 32'(cap_r.ki);
        o_base = 32'(cap_shadow_r.ki);
        o_group[PEND_EPOCH] = 1'b1;
        o_lock[LOCK_CAP] = 1'b1;
      end
      ADDR_CAP_MIN_MW[11:2]: begin
        o_value = 32'(cap_r.min_mw);
        o_base = 32'(cap_shadow_r.min_mw);
        o_group[PEND_EPOCH] = 1'b1;
        o_lock[LOCK_CAP] = 1'b1;
      end
      ADDR_CAP_MAX_MW[11:2]: begin
        o_value = 32'(cap_r.max_mw);
        o_base = 32'(cap_shadow_r.max_mw);
        o_group[PEND_EPOCH] = 1'b1;
        o_lock[LOCK_CAP] = 1'b1;
      end
      default: begin
        if (in_table(i_addr, ADDR_CAP_GAIN[11:2], word_t'(NLIMIT))) begin
          index = table_index(i_addr, ADDR_CAP_GAIN[11:2]);
          o_value = 32'(cap_r.gain[index]);
          o_base = 32'(cap_shadow_r.gain[index]);
          o_group[PEND_EPOCH] = 1'b1;
          o_lock[LOCK_CAP] = 1'b1;
        end else begin
          o_hit = 1'b0;
        end
      end
    endcase
  end

  // Write the shadow copies
  always_comb begin
    entry_t index;
    index = '0;
    cap_shadow_nxt = cap_shadow_r;
    avg_shadow_nxt = avg_shadow_r;
    win_shadow_nxt = win_shadow_r;
    if (i_write) begin
      case (i_addr)
        ADDR_LIM_FAST_MW[11:2]: cap_shadow_nxt.limit_mw[LIMIT_FAST] = i_write_value[19:0];
        ADDR_LIM_SHORT_MW[11:2]: cap_shadow_nxt.limit_mw[LIMIT_SHORT] = i_write_value[19:0];
        ADDR_LIM_LONG_MW[11:2]: cap_shadow_nxt.limit_mw[LIMIT_LONG] = i_write_value[19:0];
        ADDR_LIM_ENABLE[11:2]: cap_shadow_nxt.limit_en = i_write_value[NLIMIT-1:0];
        ADDR_WIN_SHORT_LEN[11:2]: win_shadow_nxt.short_len = i_write_value[7:0];
        ADDR_WIN_LONG_LEN[11:2]: win_shadow_nxt.long_len = i_write_value[7:0];
        ADDR_AVG_SHORT_SHIFT[11:2]: avg_shadow_nxt.short_shift = i_write_value[3:0];
        ADDR_AVG_LONG_SHIFT[11:2]: avg_shadow_nxt.long_shift = i_write_value[3:0];
        ADDR_CAP_KP[11:2]: cap_shadow_nxt.kp = i_write_value[15:0];
        ADDR_CAP_KI[11:2]: cap_shadow_nxt.ki = i_write_value[15:0];
        ADDR_CAP_MIN_MW[11:2]: cap_shadow_nxt.min_mw = i_write_value[19:0];
        ADDR_CAP_MAX_MW[11:2]: cap_shadow_nxt.max_mw = i_write_value[19:0];
        default: begin
          if (in_table(i_addr, ADDR_CAP_GAIN[11:2], word_t'(NLIMIT))) begin
            index = table_index(i_addr, ADDR_CAP_GAIN[11:2]);
            cap_shadow_nxt.gain[index] = i_write_value[15:0];
          end
        end
      endcase
    end
  end

  // Load the active copies at their boundaries
  always_comb begin
    cap_nxt = cap_r;
    avg_nxt = avg_r;
    win_nxt = win_r;
    if (i_load[PEND_EPOCH]) begin
      cap_nxt = cap_shadow_r;
      cap_nxt.limit_mw[LIMIT_SHORT] = cap_r.limit_mw[LIMIT_SHORT];
      cap_nxt.limit_mw[LIMIT_LONG] = cap_r.limit_mw[LIMIT_LONG];
    end
    if (i_load[PEND_SHORT]) begin
      cap_nxt.limit_mw[LIMIT_SHORT] = cap_shadow_r.limit_mw[LIMIT_SHORT];
      avg_nxt.short_shift = avg_shadow_r.short_shift;
      win_nxt.short_len = win_shadow_r.short_len;
    end
    if (i_load[PEND_LONG]) begin
      cap_nxt.limit_mw[LIMIT_LONG] = cap_shadow_r.limit_mw[LIMIT_LONG];
      avg_nxt.long_shift = avg_shadow_r.long_shift;
      win_nxt.long_len = win_shadow_r.long_len;
    end
  end

  // Hold the shadow and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_shadow_r <= cap_reset();
      cap_r <= cap_reset();
      avg_shadow_r <= '{short_shift: SHORT_SHIFT_RESET, long_shift: LONG_SHIFT_RESET};
      avg_r <= '{short_shift: SHORT_SHIFT_RESET, long_shift: LONG_SHIFT_RESET};
      win_shadow_r <= '{short_len: SHORT_LEN_RESET, long_len: LONG_LEN_RESET};
      win_r <= '{short_len: SHORT_LEN_RESET, long_len: LONG_LEN_RESET};
    end else begin
      cap_shadow_r <= cap_shadow_nxt;
      cap_r <= cap_nxt;
      avg_shadow_r <= avg_shadow_nxt;
      avg_r <= avg_nxt;
      win_shadow_r <= win_shadow_nxt;
      win_r <= win_nxt;
    end
  end

  assign o_cap_cfg = cap_r;
  assign o_avg_cfg = avg_r;
  assign o_win_cfg = win_r;

  // Assertions
`ifndef SYNTHESIS
  a_window_length_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_r.short_len != '0 && win_r.long_len != '0);
`endif

endmodule
