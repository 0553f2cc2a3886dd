// Limit averager
module lat_limit_avg
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Active shifts
    input avg_cfg_t i_cfg,

    // Epoch power
    input logic i_est_valid,
    input mw_t  i_est_mw,

    // Window values
    output logic o_valid,
    output mw_t  o_fast_mw,
    output mw_t  o_short_mw,
    output mw_t  o_long_mw
);

  localparam int FRAC_BITS = 8;
  localparam int STATE_W = $bits(mw_t) + FRAC_BITS;
  localparam int DIFF_W = STATE_W + 1;

  typedef logic [STATE_W-1:0] avg_state_t;
  typedef logic signed [DIFF_W-1:0] avg_diff_t;

  localparam avg_state_t STATE_MAX = avg_state_t'({{$bits(mw_t) {1'b1}}, {FRAC_BITS{1'b0}}});

  logic       valid_r;
  mw_t        fast_r;
  avg_state_t short_r;
  avg_state_t long_r;

  avg_state_t target;
  avg_diff_t  short_diff;
  avg_diff_t  long_diff;
  avg_diff_t  short_step;
  avg_diff_t  long_step;
  avg_state_t short_nxt;
  avg_state_t long_nxt;

  // Form the differences and shifted steps
  assign target = {i_est_mw, {FRAC_BITS{1'b0}}};
  assign short_diff = $signed({1'b0, target}) - $signed({1'b0, short_r});
  assign long_diff = $signed({1'b0, target}) - $signed({1'b0, long_r});
  assign short_step = short_diff >>> i_cfg.short_shift;
  assign long_step = long_diff >>> i_cfg.long_shift;

  // Apply the steps, which stay within [0, STATE_MAX]
  assign short_nxt = avg_state_t'($signed({1'b0, short_r}) + short_step);
  assign long_nxt = avg_state_t'($signed({1'b0, long_r}) + long_step);

  // Update once an epoch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      fast_r  <= '0;
      short_r <= '0;
      long_r  <= '0;
    end else begin
      valid_r <= i_est_valid;
      if (i_est_valid) begin
        fast_r  <= i_est_mw;
        short_r <= short_nxt;
        long_r  <= long_nxt;
      end
    end
  end

  assign o_valid = valid_r;
  assign o_fast_mw = fast_r;
  assign o_short_mw = short_r[STATE_W-1:FRAC_BITS];
  assign o_long_mw = long_r[STATE_W-1:FRAC_BITS];

  // Assertions
`ifndef SYNTHESIS
  // Model both windows by the update rule, in 64-bit arithmetic
  longint short_model_r;
  longint long_model_r;
  mw_t    fast_model_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_model_r <= 0;
      long_model_r  <= 0;
      fast_model_r  <= '0;
    end else begin
      if (i_est_valid) begin
        fast_model_r  <= i_est_mw;
        short_model_r <= short_model_r + (((longint'(i_est_mw) << 8) - short_model_r)
            >>> i_cfg.short_shift);
        long_model_r  <= long_model_r + (((longint'(i_est_mw) << 8) - long_model_r)
            >>> i_cfg.long_shift);
      end
    end
  end

  a_window_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fast_mw == fast_model_r
      && longint'(o_short_mw) == (short_model_r >>> 8)
      && longint'(o_long_mw) == (long_model_r >>> 8));

  a_short_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) short_r <= STATE_MAX);

  a_long_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) long_r <= STATE_MAX);
`endif

endmodule
