// Warning trip timing proof wrapper
module lat_warn_trip_fv
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free inputs of the warning unit
    input issue_rate_t [   NCORE-1:0] i_issue_rate,
    input logic        [   NCORE-1:0] i_core_pg,
    input warn_cfg_t                  i_warn_cfg,
    input logic        [NCLUSTER-1:0] i_cross,
    input thr_lane_t                  i_grp_level
);

  localparam int CORES_PER_CLUSTER = NCORE / NCLUSTER;
  localparam int CLUSTERS_PER_GROUP = NCLUSTER / NGROUP;
  localparam int DIFF_W = WARN_AVG_W + 1;

  // Bits of the written vector, WARN_THRESH(k) at bit k
  localparam int REG_WARN_CTRL = NCLUSTER;
  localparam int REG_WARN_SCOPE = NCLUSTER + 1;
  localparam int REG_WARN_LEVEL = NCLUSTER + 2;
  localparam int REG_WARN_SHIFT = NCLUSTER + 3;
  localparam int REG_WARN_HOLD = NCLUSTER + 4;
  localparam int REG_WARN_BLANK = NCLUSTER + 5;
  localparam int REG_WARN_WINDOW = NCLUSTER + 6;
  localparam int NREG = REG_WARN_WINDOW + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;

  logic       [NCLUSTER-1:0] warn_flag;
  warn_avg_t  [NCLUSTER-1:0] warn_fast;
  warn_avg_t  [NCLUSTER-1:0] warn_slow;
  logic       [NCLUSTER-1:0] warn_trip_evt;
  logic       [NCLUSTER-1:0] warn_hit_evt;
  logic       [NCLUSTER-1:0] warn_unwarned_evt;

  lat_droop_warn u_warn (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_warn_cfg),
      .i_issue_rate  (i_issue_rate),
      .i_core_pg     (i_core_pg),
      .i_cross       (i_cross),
      .i_grp_level   (i_grp_level),
      .o_warn        (warn_flag),
      .o_fast        (warn_fast),
      .o_slow        (warn_slow),
      .o_trip_evt    (warn_trip_evt),
      .o_hit_evt     (warn_hit_evt),
      .o_unwarned_evt(warn_unwarned_evt)
  );

  // Start with reset, the only use of initial values here
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Find the settings registers that changed since the last cycle
  logic      [NREG-1:0] written;
  logic                 written_q;
  logic                 rst_q;
  warn_cfg_t            warn_cfg_q;

  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      written[k] = i_warn_cfg.rise[k] != warn_cfg_q.rise[k]
          || i_warn_cfg.rearm[k] != warn_cfg_q.rearm[k];
    end
    written[REG_WARN_CTRL] = i_warn_cfg.enable != warn_cfg_q.enable;
    written[REG_WARN_SCOPE] = i_warn_cfg.scope_group != warn_cfg_q.scope_group;
    written[REG_WARN_LEVEL] = i_warn_cfg.level != warn_cfg_q.level;
    written[REG_WARN_SHIFT] = i_warn_cfg.fast_shift != warn_cfg_q.fast_shift
        || i_warn_cfg.slow_shift != warn_cfg_q.slow_shift;
    written[REG_WARN_HOLD] = i_warn_cfg.hold != warn_cfg_q.hold;
    written[REG_WARN_BLANK] = i_warn_cfg.blank != warn_cfg_q.blank;
    written[REG_WARN_WINDOW] = i_warn_cfg.window != warn_cfg_q.window;
  end

  always_ff @(posedge i_clk) begin
    rst_q      <= i_rst_n;
    warn_cfg_q <= i_warn_cfg;
    written_q  <= rst_q && written != '0;
  end

  // Change one register per APB write, and writes at least two cycles apart.
  // Settings are free in the cycle after reset, which covers their reset values.
  always_comb begin
    if (!first_r && rst_q) begin
      assume ((written & (written - 1'b1)) == '0);
      assume (!(written_q && written != '0));
    end
  end

  // One average update, A - (A >> s) + (r << (8 - s))
  function automatic warn_avg_t average_next(warn_avg_t average, warn_rate_t rate,
                                             logic [2:0] shift);
    return average - (average >> shift) + (warn_avg_t'(rate) << (4'd8 - {1'b0, shift}));
  endfunction

  // W1, cluster rates of the sample of the last cycle
  warn_rate_t [NCLUSTER-1:0] rate_now;
  warn_rate_t [NCLUSTER-1:0] rate_r;
  logic                      rate_valid_r;

  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      rate_now[k] = '0;
      for (int c = k * CORES_PER_CLUSTER; c < (k + 1) * CORES_PER_CLUSTER; c++) begin
        if (!i_core_pg[c]) begin
          rate_now[k] = rate_now[k] + warn_rate_t'(i_issue_rate[c]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_r       <= '0;
      rate_valid_r <= 1'b0;
    end else begin
      rate_r       <= rate_now;
      rate_valid_r <= 1'b1;
    end
  end

  // W2, averages loaded from the first valid rate and updated after it
  warn_avg_t  [NCLUSTER-1:0] fast_r;
  warn_avg_t  [NCLUSTER-1:0] slow_r;
  logic                      loaded_r;
  logic       [         1:0] fast_shift;
  logic       [         2:0] slow_shift;

  assign fast_shift = i_warn_cfg.fast_shift;
  assign slow_shift = (i_warn_cfg.slow_shift > {1'b0, fast_shift})
      ? i_warn_cfg.slow_shift : {1'b0, fast_shift} + 3'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_r   <= '0;
      slow_r   <= '0;
      loaded_r <= 1'b0;
    end else if (rate_valid_r) begin
      loaded_r <= 1'b1;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!loaded_r) begin
          fast_r[k] <= warn_avg_t'(rate_r[k]) << WARN_FRAC;
          slow_r[k] <= warn_avg_t'(rate_r[k]) << WARN_FRAC;
        end else begin
          fast_r[k] <= average_next(fast_r[k], rate_r[k], {1'b0, fast_shift});
          slow_r[k] <= average_next(slow_r[k], rate_r[k], slow_shift);
        end
      end
    end
  end

  // W3, flags, hold counts and blanking counts by the trip table
  logic        [NCLUSTER-1:0] flag_r;
  logic        [NCLUSTER-1:0] flag_nxt;
  warn_count_t [NCLUSTER-1:0] hold_r;
  warn_count_t [NCLUSTER-1:0] hold_nxt;
  warn_count_t [  NGROUP-1:0] blank_r;
  thr_lane_t                  level_prev_r;
  logic        [NCLUSTER-1:0] trip_now;
  logic        [NCLUSTER-1:0] trip_d1_r;
  logic        [NCLUSTER-1:0] trip_d2_r;
  logic        [NCLUSTER-1:0] blanked;

  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      diff_t      rise;
      warn_code_t code;
      warn_code_t rearm;
      code = i_warn_cfg.rise[k];
      rearm = (i_warn_cfg.rearm[k] < code) ? i_warn_cfg.rearm[k] : code;
      if (rearm == '0) rearm = warn_code_t'(1);
      rise = diff_t'({1'b0, fast_r[k]}) - diff_t'({1'b0, slow_r[k]});
      trip_now[k] = 1'b0;
      blanked[k] = i_warn_cfg.enable && code != '0 && !flag_r[k]
          && blank_r[k/CLUSTERS_PER_GROUP] != '0 && rise >= (diff_t'(code) <<< WARN_FRAC);
      flag_nxt[k] = 1'b1;
      hold_nxt[k] = '0;
      if (!i_warn_cfg.enable || code == '0) begin
        flag_nxt[k] = 1'b0;
      end else if (!flag_r[k] && blank_r[k/CLUSTERS_PER_GROUP] == '0
          && rise >= (diff_t'(code) <<< WARN_FRAC)) begin
        trip_now[k] = 1'b1;
        hold_nxt[k] = i_warn_cfg.hold;
      end else if (!flag_r[k]) begin
        flag_nxt[k] = 1'b0;
      end else if (hold_r[k] == '0 && rise < (diff_t'(rearm) <<< WARN_FRAC)) begin
        flag_nxt[k] = 1'b0;
      end else if (hold_r[k] != '0) begin
        hold_nxt[k] = hold_r[k] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r       <= '0;
      hold_r       <= '0;
      blank_r      <= '0;
      level_prev_r <= '0;
      trip_d1_r    <= '0;
      trip_d2_r    <= '0;
    end else begin
      flag_r       <= flag_nxt;
      hold_r       <= hold_nxt;
      level_prev_r <= i_grp_level;
      trip_d1_r    <= trip_now;
      trip_d2_r    <= trip_d1_r;
      for (int g = 0; g < NGROUP; g++) begin
        if (i_grp_level[g] < level_prev_r[g]) begin
          blank_r[g] <= i_warn_cfg.blank;
        end else if (blank_r[g] != '0) begin
          blank_r[g] <= blank_r[g] - 1'b1;
        end
      end
    end
  end

  // Tie the unit's W1, seed, hold, blanking and trip registers to the model for the induction
  always_comb begin
    if (!first_r) begin
      assert (u_warn.rate_r == rate_r);
      assert (u_warn.rate_valid_r == rate_valid_r);
      assert (u_warn.seeded_r == loaded_r);
      assert (u_warn.hold_r == hold_r);
      assert (u_warn.blank_r == blank_r);
      assert (u_warn.level_prev_r == level_prev_r);
      assert (u_warn.trip_r == trip_d1_r);
    end
  end

  // Check the averages of sample t at t+2, its flag at t+3 and its trip pulse at t+4
  always_comb begin
    if (!first_r) begin
      assert (warn_fast == fast_r);
      assert (warn_slow == slow_r);
      assert (warn_flag == flag_r);
      assert (warn_trip_evt == trip_d2_r);
    end
  end

  // Show a trip of every cluster at once, a re-arm, and a rise held off by blanking
  always_comb begin
    if (!first_r) begin
      cover (warn_flag == '1);
      cover (flag_r[5] && !flag_nxt[5] && i_warn_cfg.enable && i_warn_cfg.rise[5] != '0);
      cover (blanked[4]);
    end
  end

endmodule
