// Timebase unit testbench
`include "lat_unit_tb.svh"

module tb_timebase;
  import lat_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam longint unsigned EPOCH_CYCLES = 64'd1 << EPOCH_BITS;
  localparam win_len_t SHORT_LEN_RESET = 8'd4;
  localparam win_len_t LONG_LEN_RESET = 8'd16;

  // Window state of the design, last and next boundary in its top bits
  localparam int WINDOW_W = $bits(u_dut.short_r);
  typedef logic [WINDOW_W-1:0] window_bits_t;

  typedef struct {
    longint unsigned last;
    longint unsigned next;
    longint unsigned hit_at;
    bit              updating;
    win_len_t        length;
  } window_ref_t;

  logic                   clk;
  logic                   rst_n;
  win_cfg_t               win_cfg;

  timebase_t              timebase;
  epoch_cycle_t           epoch_cycle;
  logic                   epoch_start;
  logic                   short_boundary;
  logic                   long_boundary;
  timebase_t              short_last;
  timebase_t              long_last;
  timebase_t              short_next;
  timebase_t              long_next;

  // Reference state, from the timebase and window rules
  longint unsigned        ref_time;
  window_ref_t            ref_short;
  window_ref_t            ref_long;

  // Results
  int                     errors;
  int                     short_hits;
  int                     long_hits;
  int                     carry_boundaries;
  int                     carry_sums;
  longint unsigned        jump_offset;
  longint unsigned        end_time;
  int                     max_len;

  // Values held on the flops while the timebase is moved
  logic            [31:0] moved_low;
  logic            [31:0] moved_high;
  window_bits_t           moved_short;
  window_bits_t           moved_long;

  lat_timebase #(
      .SHORT_LEN_RESET(SHORT_LEN_RESET),
      .LONG_LEN_RESET (LONG_LEN_RESET)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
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

  lat_unit_clock #(.HALF_PERIOD_PS(HALF_PERIOD)) u_clock (.o_clk(clk));

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR time %0d: %s", ref_time, text);
  endfunction

  function automatic void reset_window(ref window_ref_t window, input win_len_t length);
    window.last     = 0;
    window.next     = longint'(length) * EPOCH_CYCLES;
    window.hit_at   = 0;
    window.updating = 0;
    window.length   = length;
  endfunction

  // Compare one window with its reference in the current cycle
  function automatic void check_window(string name, ref window_ref_t window, input logic boundary,
                                       input timebase_t last, input timebase_t next);
    bit expect_hit;
    expect_hit = (ref_time == window.next);
    if (boundary !== expect_hit)
      fail($sformatf("%s boundary %0b, expected %0b", name, boundary, expect_hit));
    if (last !== window.last)
      fail($sformatf("%s last 0x%016h, expected 0x%016h", name, last, window.last));
    if (next !== window.next)
      fail($sformatf("%s next 0x%016h, expected 0x%016h", name, next, window.next));
  endfunction

  // Step one window reference to the next cycle, taking the length driven in this one
  function automatic void step_window(ref window_ref_t window, input win_len_t length_now,
                                      ref int hits);
    if (ref_time == window.next) begin
      hits++;
      window.hit_at   = ref_time;
      window.updating = 1;
    end
    if (window.updating && ref_time == window.hit_at) begin
      window.last = window.hit_at;
    end
    if (window.updating && ref_time == window.hit_at + 1) begin
      window.length = length_now;
    end
    if (window.updating && ref_time == window.hit_at + 2) begin
      window.next     = window.hit_at + longint'(window.length) * EPOCH_CYCLES;
      window.updating = 0;
      if (window.next[63:32] != window.hit_at[63:32]) carry_sums++;
    end
  endfunction

  // Check every output in the current cycle
  function automatic void check_cycle();
    if (timebase !== ref_time)
      fail($sformatf("timebase 0x%016h, expected 0x%016h", timebase, ref_time));
    if (epoch_cycle !== ref_time[EPOCH_BITS-1:0]) fail($sformatf("epoch cycle %0d", epoch_cycle));
    if (epoch_start !== (ref_time[EPOCH_BITS-1:0] == 0))
      fail($sformatf("epoch start %0b", epoch_start));
    check_window("short", ref_short, short_boundary, short_last, short_next);
    check_window("long", ref_long, long_boundary, long_last, long_next);
    if ((short_boundary || long_boundary) && ref_time[63:32] != 0
        && ref_time < 64'h1_0000_0000 + 64'h1_0000)
      carry_boundaries++;
  endfunction

  // Run and check every cycle up to a time, with random lengths when asked
  task automatic run_until(longint unsigned end_at, bit random_lengths);
    while (ref_time < end_at) begin
      check_cycle();

      // Drive a new length in the cycle after a boundary
      if (random_lengths && ref_short.updating && ref_time == ref_short.hit_at + 1) begin
        win_cfg.short_len = win_len_t'($urandom_range(max_len, 1));
      end
      if (random_lengths && ref_long.updating && ref_time == ref_long.hit_at + 1) begin
        win_cfg.long_len = win_len_t'($urandom_range(max_len, 1));
      end

      step_window(ref_short, win_cfg.short_len, short_hits);
      step_window(ref_long, win_cfg.long_len, long_hits);
      if (ref_time == 64'hFFFF_FFFF) $display("tb_timebase: carry into the upper half");
      ref_time++;
      @(negedge clk);
    end
  endtask

  // Shift the last and next boundary of one window state
  function automatic window_bits_t shift_window(window_bits_t state, longint unsigned offset);
    state[WINDOW_W-1-:64]  = state[WINDOW_W-1-:64] + offset;
    state[WINDOW_W-65-:64] = state[WINDOW_W-65-:64] + offset;
    return state;
  endfunction

  // Move the design and its reference forward, with the design's own checks
  // off while the forced flops hold one value for two cycles
  task automatic jump(longint unsigned offset);
    longint unsigned moved;
    moved = ref_time + offset;
    $display("tb_timebase: moving the timebase from 0x%016h to 0x%016h", ref_time, moved);
    $assertoff(0, u_dut);
    moved_low   = moved[31:0];
    moved_high  = moved[63:32];
    moved_short = shift_window(u_dut.short_r, offset);
    moved_long  = shift_window(u_dut.long_r, offset);
    force u_dut.count_low_r = moved_low;
    force u_dut.count_high_r = moved_high;
    force u_dut.short_r = moved_short;
    force u_dut.long_r = moved_long;
    @(negedge clk);
    release u_dut.count_low_r;
    release u_dut.count_high_r;
    release u_dut.short_r;
    release u_dut.long_r;
    ref_time = moved;
    ref_short.last += offset;
    ref_short.next += offset;
    ref_long.last += offset;
    ref_long.next += offset;
    run_until(moved + 4, 0);
    $asserton(0, u_dut);
  endtask

  initial begin
    int seed;
    errors = 0;
    short_hits = 0;
    long_hits = 0;
    carry_boundaries = 0;
    carry_sums = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("MAX_LEN=%d", max_len)) max_len = 6;

    // Move by a multiple of 16 epochs, so both windows keep their phase, to
    // 256 epochs before the carry into the upper half
    jump_offset = 64'h1_0000_0000 - 64'h4_0000;
    end_time = 64'h1_0000_0000 + 64'h2_0000;

    // Reset with the reset lengths
    rst_n = 1'b0;
    win_cfg.short_len = SHORT_LEN_RESET;
    win_cfg.long_len = LONG_LEN_RESET;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    ref_time = 0;
    reset_window(ref_short, SHORT_LEN_RESET);
    reset_window(ref_long, LONG_LEN_RESET);
    $display("tb_timebase: seed %0d, lengths 1 to %0d around the carry", seed, max_len);

    // Run past the first boundaries of both windows at their reset lengths
    run_until(64'd20000, 0);
    $display("tb_timebase: %0d short and %0d long boundaries before the move", short_hits,
             long_hits);
    if (short_hits != 4 || long_hits != 1) fail("boundary count at the reset lengths");

    // Cross the carry with a random length read after every boundary
    jump(jump_offset);
    run_until(end_time, 1);

    $display("tb_timebase: %0d short and %0d long boundaries, %0d above the carry, %0d across it",
             short_hits, long_hits, carry_boundaries, carry_sums);
    if (timebase[63:32] != 32'd1) fail("upper half did not count");
    if (carry_boundaries == 0) fail("no boundary just above the carry");
    if (carry_sums == 0) fail("no next boundary computed across the carry");
    lat_unit_pkg::finish_test(errors);
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
