// Timebase and window boundaries
module lat_timebase
  import lat_pkg::*;
#(
    parameter win_len_t SHORT_LEN_RESET = 8'd4,
    parameter win_len_t LONG_LEN_RESET  = 8'd16
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  win_cfg_t     i_win_cfg,
    output timebase_t    o_timebase,
    output epoch_cycle_t o_epoch_cycle,
    output logic         o_epoch_start,
    output logic         o_short_boundary,
    output logic         o_long_boundary,
    output timebase_t    o_short_last,
    output timebase_t    o_long_last,
    output timebase_t    o_short_next,
    output timebase_t    o_long_next
);

  localparam int HALF = 32;
  localparam int SPAN_W = $bits(win_len_t) + EPOCH_BITS;

  typedef logic [HALF-1:0] half_t;

  // Window boundary state
  typedef struct packed {
    timebase_t last;
    timebase_t next;
    logic      add_low;
    logic      add_high;
    half_t     sum_low;
    logic      carry;
  } window_t;

  half_t   count_low_r;
  half_t   count_high_r;
  logic    short_hit;
  logic    long_hit;
  window_t short_r;
  window_t short_nxt;
  window_t long_r;
  window_t long_nxt;

  // Split the counter so each half is a 32-bit increment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_low_r  <= '0;
      count_high_r <= '0;
    end else begin
      count_low_r <= count_low_r + half_t'(1);
      if (&count_low_r) begin
        count_high_r <= count_high_r + half_t'(1);
      end
    end
  end

  assign o_timebase    = {count_high_r, count_low_r};
  assign o_epoch_cycle = count_low_r[EPOCH_BITS-1:0];
  assign o_epoch_start = (count_low_r[EPOCH_BITS-1:0] == '0);

  // Compare each boundary for equality
  assign short_hit = (o_timebase == short_r.next);
  assign long_hit  = (o_timebase == long_r.next);

  // Split the 64-bit add over the two cycles after a boundary to meet the
  // clock. The next boundary is at least 1,024 cycles away, so the old value
  // held meanwhile can never compare equal.
  function automatic window_t advance(window_t state, logic hit, win_len_t length);
    window_t              result;
    logic    [    HALF:0] low_sum;
    logic    [SPAN_W-1:0] span;
    result          = state;
    span            = {length, {EPOCH_BITS{1'b0}}};
    low_sum         = {1'b0, state.last[HALF-1:0]} + {{(HALF + 1 - SPAN_W) {1'b0}}, span};
    result.add_low  = hit;
    result.add_high = state.add_low;
    if (hit) begin
      result.last = state.next;
    end
    if (state.add_low) begin
      result.sum_low = low_sum[HALF-1:0];
      result.carry   = low_sum[HALF];
    end
    if (state.add_high) begin
      result.next = {state.last[2*HALF-1:HALF] + half_t'(state.carry), state.sum_low};
    end
    return result;
  endfunction

  assign short_nxt = advance(short_r, short_hit, i_win_cfg.short_len);
  assign long_nxt  = advance(long_r, long_hit, i_win_cfg.long_len);

  // Hold the window state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_r <= '{
          last: '0,
          next: timebase_t'({SHORT_LEN_RESET, {EPOCH_BITS{1'b0}}}),
          add_low: 1'b0,
          add_high: 1'b0,
          sum_low: '0,
          carry: 1'b0
      };
      long_r <= '{
          last: '0,
          next: timebase_t'({LONG_LEN_RESET, {EPOCH_BITS{1'b0}}}),
          add_low: 1'b0,
          add_high: 1'b0,
          sum_low: '0,
          carry: 1'b0
      };
    end else begin
      short_r <= short_nxt;
      long_r  <= long_nxt;
    end
  end

  assign o_short_boundary = short_hit;
  assign o_long_boundary  = long_hit;
  assign o_short_last     = short_r.last;
  assign o_long_last      = long_r.last;
  assign o_short_next     = short_r.next;
  assign o_long_next      = long_r.next;

  // Assertions
`ifndef SYNTHESIS
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
    end else begin
      past_valid_r <= 1'b1;
    end
  end

  // The register block must reset the lengths to the values assumed here
  a_reset_lengths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !past_valid_r |-> (i_win_cfg.short_len == SHORT_LEN_RESET)
                        && (i_win_cfg.long_len == LONG_LEN_RESET));

  a_timebase_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r |-> (o_timebase == $past(
      o_timebase
  ) + 64'd1));

  a_short_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_short_boundary == (o_timebase == o_short_next));

  a_long_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_long_boundary == (o_timebase == o_long_next));

  a_short_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !short_r.add_low && !short_r.add_high |-> (o_short_next >= o_timebase));

  a_long_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !long_r.add_low && !long_r.add_high |-> (o_long_next >= o_timebase));

  a_short_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      short_r.add_high
  ) && past_valid_r |-> (o_short_next == o_short_last + timebase_t'({$past(
      i_win_cfg.short_len, 2
  ), 10'd0})));

  a_long_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      long_r.add_high
  ) && past_valid_r |-> (o_long_next == o_long_last + timebase_t'({$past(
      i_win_cfg.long_len, 2
  ), 10'd0})));
`endif

endmodule
