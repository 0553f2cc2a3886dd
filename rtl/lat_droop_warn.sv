// Early droop warning
module lat_droop_warn
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings of this cycle, scope and level belong to the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input warn_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Core samples, crossings and sequencer levels
    input issue_rate_t [   NCORE-1:0] i_issue_rate,
    input logic        [   NCORE-1:0] i_core_pg,
    input logic        [NCLUSTER-1:0] i_cross,
    input thr_lane_t                  i_grp_level,

    // Flags, averages and statistics pulses
    output logic      [NCLUSTER-1:0] o_warn,
    output warn_avg_t [NCLUSTER-1:0] o_fast,
    output warn_avg_t [NCLUSTER-1:0] o_slow,
    output logic      [NCLUSTER-1:0] o_trip_evt,
    output logic      [NCLUSTER-1:0] o_hit_evt,
    output logic      [NCLUSTER-1:0] o_unwarned_evt
);

  localparam int CLUSTER_CORES = NCORE / NCLUSTER;
  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;
  localparam int AVG_MAX = 60 << WARN_FRAC;

  typedef logic [2:0] shift_t;

  // W1
  warn_rate_t  [NCLUSTER-1:0] rate_nxt;
  warn_rate_t  [NCLUSTER-1:0] rate_r;
  logic                       rate_valid_r;
  logic                       seeded_r;

  // W2
  shift_t                     fast_shift;
  shift_t                     slow_shift;
  warn_avg_t   [NCLUSTER-1:0] fast_nxt;
  warn_avg_t   [NCLUSTER-1:0] slow_nxt;
  warn_avg_t   [NCLUSTER-1:0] fast_r;
  warn_avg_t   [NCLUSTER-1:0] slow_r;

  // W3
  logic        [NCLUSTER-1:0] rise_ge;
  logic        [NCLUSTER-1:0] rise_lt;
  logic        [NCLUSTER-1:0] trip;
  logic        [NCLUSTER-1:0] warn_nxt;
  warn_count_t [NCLUSTER-1:0] hold_nxt;
  warn_count_t [  NGROUP-1:0] blank_nxt;
  logic        [NCLUSTER-1:0] warn_r;
  warn_count_t [NCLUSTER-1:0] hold_r;
  warn_count_t [  NGROUP-1:0] blank_r;
  thr_lane_t                  level_prev_r;
  logic        [NCLUSTER-1:0] trip_r;

  // Statistics stage
  logic        [NCLUSTER-1:0] warned;
  logic        [NCLUSTER-1:0] hit;
  logic        [NCLUSTER-1:0] unwarned;
  warn_count_t [NCLUSTER-1:0] window_nxt;
  logic        [NCLUSTER-1:0] credit_nxt;
  logic        [NCLUSTER-1:0] cross_r;
  warn_count_t [NCLUSTER-1:0] window_r;
  logic        [NCLUSTER-1:0] credit_r;

  // W4
  logic        [NCLUSTER-1:0] trip_evt_r;
  logic        [NCLUSTER-1:0] hit_evt_r;
  logic        [NCLUSTER-1:0] unwarned_evt_r;

  // One average step, A - (A >> s) + (r << (8 - s)), as a 3:2 row and one add.
  // The +1 of the two's complement sits in bit 0 of the carry row, which the row leaves free.
  // The sum is taken modulo 2^14, which is exact because the result never exceeds 15360.
  function automatic warn_avg_t avg_step(warn_avg_t avg, warn_rate_t rate, shift_t shift);
    warn_avg_t drop;
    warn_avg_t feed;
    warn_avg_t partial;
    logic [WARN_AVG_W-2:0] majority;
    drop     = ~(avg >> shift);
    feed     = {rate, {WARN_FRAC{1'b0}}} >> shift;
    partial  = avg ^ drop ^ feed;
    majority = (WARN_AVG_W - 1)'((avg & drop) | (avg & feed) | (drop & feed));
    return partial + {majority, 1'b1};
  endfunction

  // Sum the ungated rates of each cluster
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      rate_nxt[k] = '0;
      for (int c = 0; c < CLUSTER_CORES; c++) begin
        if (!i_core_pg[CLUSTER_CORES*k+c]) begin
          rate_nxt[k] = rate_nxt[k] + warn_rate_t'(i_issue_rate[CLUSTER_CORES*k+c]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_r       <= '0;
      rate_valid_r <= 1'b0;
      seeded_r     <= 1'b0;
    end else begin
      rate_r       <= rate_nxt;
      rate_valid_r <= 1'b1;
      seeded_r     <= rate_valid_r;
    end
  end

  // Pick the shifts in force
  // Until the averages are seeded the shift is 0, which loads 256 r. In cycle 0 W1 and both
  // averages are still 0, so the same step leaves them at 0.
  always_comb begin
    fast_shift = seeded_r ? shift_t'(i_cfg.fast_shift) : '0;
    slow_shift = '0;
    if (seeded_r) begin
      slow_shift = (i_cfg.slow_shift > shift_t'(i_cfg.fast_shift)) ? i_cfg.slow_shift
                                                                    : shift_t'(i_cfg.fast_shift) + 1'b1;
    end
  end

  // Step both averages
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      fast_nxt[k] = avg_step(fast_r[k], rate_r[k], fast_shift);
      slow_nxt[k] = avg_step(slow_r[k], rate_r[k], slow_shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_r <= '0;
      slow_r <= '0;
    end else begin
      fast_r <= fast_nxt;
      slow_r <= slow_nxt;
    end
  end

  // Compare rise with the codes
  // The re-arm test, rise < max(1, min(rearm, R)), is made as rise < 1 or rise below both codes,
  // so no compare is needed to pick the smaller code first.
  always_comb begin
    logic      [WARN_AVG_W:0] diff;
    warn_code_t               rise;
    for (int k = 0; k < NCLUSTER; k++) begin
      diff       = {1'b0, fast_r[k]} - {1'b0, slow_r[k]};
      rise       = diff[WARN_AVG_W-1:WARN_FRAC];
      rise_ge[k] = !diff[WARN_AVG_W] && rise >= i_cfg.rise[k];
      rise_lt[k] = diff[WARN_AVG_W] || rise == '0 || (!rise_ge[k] && rise < i_cfg.rearm[k]);
    end
  end

  // Decide flags and holds
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      trip[k]     = 1'b0;
      warn_nxt[k] = 1'b0;
      hold_nxt[k] = '0;
      if (!i_cfg.enable || i_cfg.rise[k] == '0) begin
        warn_nxt[k] = 1'b0;
      end else if (!warn_r[k]) begin
        trip[k]     = blank_r[k/CLUSTERS_PER_GROUP] == '0 && rise_ge[k];
        warn_nxt[k] = trip[k];
        hold_nxt[k] = trip[k] ? i_cfg.hold : '0;
      end else if (hold_r[k] != '0) begin
        warn_nxt[k] = 1'b1;
        hold_nxt[k] = hold_r[k] - 1'b1;
      end else begin
        warn_nxt[k] = !rise_lt[k];
      end
    end
  end

  // Blank trips after a decrease
  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      if (i_grp_level[g] < level_prev_r[g]) begin
        blank_nxt[g] = i_cfg.blank;
      end else begin
        blank_nxt[g] = (blank_r[g] != '0) ? blank_r[g] - 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warn_r       <= '0;
      hold_r       <= '0;
      blank_r      <= '0;
      level_prev_r <= '0;
      trip_r       <= '0;
    end else begin
      warn_r       <= warn_nxt;
      hold_r       <= hold_nxt;
      blank_r      <= blank_nxt;
      level_prev_r <= i_grp_level;
      trip_r       <= trip;
    end
  end

  // Match crossings with trips
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      warned[k]     = window_r[k] != '0;
      hit[k]        = cross_r[k] && warned[k] && credit_r[k];
      unwarned[k]   = cross_r[k] && !warned[k];
      window_nxt[k] = trip_r[k] ? i_cfg.window : (warned[k] ? window_r[k] - 1'b1 : '0);
      credit_nxt[k] = trip_r[k] || (credit_r[k] && !hit[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cross_r        <= '0;
      window_r       <= '0;
      credit_r       <= '0;
      trip_evt_r     <= '0;
      hit_evt_r      <= '0;
      unwarned_evt_r <= '0;
    end else begin
      cross_r        <= i_cross;
      window_r       <= window_nxt;
      credit_r       <= credit_nxt;
      trip_evt_r     <= trip_r;
      hit_evt_r      <= hit;
      unwarned_evt_r <= unwarned;
    end
  end

  assign o_warn         = warn_r;
  assign o_fast         = fast_r;
  assign o_slow         = slow_r;
  assign o_trip_evt     = trip_evt_r;
  assign o_hit_evt      = hit_evt_r;
  assign o_unwarned_evt = unwarned_evt_r;

`ifndef SYNTHESIS
  // Delay flags, crossings and settings
  logic        [NCLUSTER-1:0] warn_d1_r;
  logic        [NCLUSTER-1:0] warn_d2_r;
  logic        [NCLUSTER-1:0] cross_d1_r;
  logic        [NCLUSTER-1:0] cross_d2_r;
  warn_count_t               window_d1_r;

  // Keep the port rates of two cycles, the averages and shifts of the cycle before, and the
  // cycle count from reset, to restate the average step from the ports
  int                        port_rate    [NCLUSTER];
  int                        rate_d1_r    [NCLUSTER];
  int                        rate_d2_r    [NCLUSTER];
  int                        fast_d1_r    [NCLUSTER];
  int                        slow_d1_r    [NCLUSTER];
  int                        fast_shift_d1_r;
  int                        slow_shift_d1_r;
  logic        [        1:0] since_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warn_d1_r   <= '0;
      warn_d2_r   <= '0;
      cross_d1_r  <= '0;
      cross_d2_r  <= '0;
      window_d1_r <= '0;
    end else begin
      warn_d1_r   <= o_warn;
      warn_d2_r   <= warn_d1_r;
      cross_d1_r  <= i_cross;
      cross_d2_r  <= cross_d1_r;
      window_d1_r <= i_cfg.window;
    end
  end

  // Sum the ungated port rates of each cluster
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      port_rate[k] = 0;
      for (int c = 0; c < CLUSTER_CORES; c++) begin
        if (!i_core_pg[CLUSTER_CORES*k+c]) begin
          port_rate[k] += int'(i_issue_rate[CLUSTER_CORES*k+c]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != 2'd3) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
    for (int k = 0; k < NCLUSTER; k++) begin
      rate_d1_r[k] <= port_rate[k];
      rate_d2_r[k] <= rate_d1_r[k];
      fast_d1_r[k] <= int'(o_fast[k]);
      slow_d1_r[k] <= int'(o_slow[k]);
    end
    fast_shift_d1_r <= int'(i_cfg.fast_shift);
    slow_shift_d1_r <= (i_cfg.slow_shift > 3'(i_cfg.fast_shift)) ? int'(i_cfg.slow_shift)
                                                                  : int'(i_cfg.fast_shift) + 1;
  end

  for (genvar k = 0; k < NCLUSTER; k++) begin : g_cluster_check
    localparam int G = k / CLUSTERS_PER_GROUP;

    logic              released;
    logic              rise_seen;
    warn_count_t       window_left_r;
    logic              credit_left_r;
    logic              hit_due_r;
    logic              expect_hit;
    int                fast_expect;
    int                slow_expect;
    int                rise_whole;
    int                rearm_at;
    logic              trip_due;
    logic              below_rearm;
    logic              flag_expect;
    logic              flag_expect_r;
    warn_count_t       hold_left_r;

    // Restate the averages from the port rates: 0 in cycles 0 and 1, 256 r(0) in cycle 2, then
    // A - (A >> s) + (r << (8 - s)) with the shift in force in the cycle before
    always_comb begin
      fast_expect = 0;
      slow_expect = 0;
      if (since_reset_r == 2'd2) begin
        fast_expect = rate_d2_r[k] << WARN_FRAC;
        slow_expect = rate_d2_r[k] << WARN_FRAC;
      end else if (since_reset_r == 2'd3) begin
        fast_expect = fast_d1_r[k] - (fast_d1_r[k] >>> fast_shift_d1_r)
            + ((rate_d2_r[k] << WARN_FRAC) >>> fast_shift_d1_r);
        slow_expect = slow_d1_r[k] - (slow_d1_r[k] >>> slow_shift_d1_r)
            + ((rate_d2_r[k] << WARN_FRAC) >>> slow_shift_d1_r);
      end
    end

    // Restate the flag table: trip when armed, re-arm below max(1, min(rearm, R)) after the hold
    always_comb begin
      rise_whole  = (int'(o_fast[k]) - int'(o_slow[k])) >>> WARN_FRAC;
      rise_seen   = rise_whole >= int'(i_cfg.rise[k]);
      rearm_at    = (i_cfg.rearm[k] < i_cfg.rise[k]) ? int'(i_cfg.rearm[k]) : int'(i_cfg.rise[k]);
      rearm_at    = (rearm_at < 1) ? 1 : rearm_at;
      trip_due    = !o_warn[k] && blank_r[G] == '0 && rise_seen;
      below_rearm = rise_whole < rearm_at;
      if (released) begin
        flag_expect = 1'b0;
      end else if (!o_warn[k]) begin
        flag_expect = trip_due;
      end else begin
        flag_expect = hold_left_r != '0 || !below_rearm;
      end
    end

    // Restate the release and the hit
    assign released   = !i_cfg.enable || i_cfg.rise[k] == '0;
    assign expect_hit = cross_d2_r[k] && window_left_r != '0 && credit_left_r;

    // Track holds, windows and credits
    // The cycle before is held in flops rather than written with |=>, because Verilator 5.052
    // was seen to apply an antecedent met in one iteration of a generate loop to another one.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flag_expect_r <= 1'b0;
        hold_left_r   <= '0;
        window_left_r <= '0;
        credit_left_r <= 1'b0;
        hit_due_r     <= 1'b0;
      end else begin
        flag_expect_r <= flag_expect;
        if (released) begin
          hold_left_r <= '0;
        end else if (trip_due) begin
          hold_left_r <= i_cfg.hold;
        end else if (o_warn[k] && hold_left_r != '0) begin
          hold_left_r <= hold_left_r - 1'b1;
        end
        if (o_trip_evt[k]) begin
          window_left_r <= window_d1_r;
        end else if (window_left_r != '0) begin
          window_left_r <= window_left_r - 1'b1;
        end
        credit_left_r <= o_trip_evt[k] || (credit_left_r && !expect_hit);
        hit_due_r     <= o_trip_evt[k] || (hit_due_r && !o_hit_evt[k]);
      end
    end

    a_fast_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fast[k] <= warn_avg_t'(AVG_MAX));

    a_slow_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slow[k] <= warn_avg_t'(AVG_MAX));

    a_fast_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_fast[k]) == fast_expect);

    a_slow_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_slow[k]) == slow_expect);

    a_flag_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_warn[k] == flag_expect_r);

    a_one_hit_per_trip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_evt[k] |-> hit_due_r);

    a_trip_evt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trip_evt[k] == (warn_d1_r[k] && !warn_d2_r[k]));

    a_hit_evt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_evt[k] == expect_hit);

    a_unwarned_evt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unwarned_evt[k] == (cross_d2_r[k] && window_left_r == '0));
  end
`endif

endmodule
