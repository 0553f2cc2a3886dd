// Power estimator
module lat_estimator
  import lat_cfg_pkg::*;
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input est_cfg_t                     i_cfg,
    input logic                         i_epoch_start,
    input epoch_cycle_t                 i_epoch_cycle,
    input tlm_beat_t                    i_beat,
    input vrep_t         [      NV-1:0] i_vrep,
    input gb_scale_tab_t                i_gb_scale,
    input therm_code_t   [NCLUSTER-1:0] i_therm_code,
    input logic          [   NCORE-1:0] i_core_pg,

    output logic o_valid,
    output mw_t  o_total_mw,
    output mw_t  o_dyn_mw,
    output mw_t  o_leak_mw
);

  // Schedule in epoch cycles
  localparam int BEAT_FIRST = 1;
  localparam int BEAT_LAST = 279;
  localparam int BEAT_LATENCY = 9;
  localparam int ACC_DONE = BEAT_LAST + BEAT_LATENCY;
  localparam int RESULT_CYCLE = ACC_DONE + 4;

  // Check the schedule against the epoch budget
  if (RESULT_CYCLE > EST_READY_CYCLE) begin : g_schedule_check
    $error("estimator result later than the epoch budget");
  end

  // Widths
  localparam int CORE_W = $clog2(NCORE);
  localparam int BEAT_W = $clog2(TLM_BEATS);
  localparam int VSHIFT = $clog2(CORES_PER_V);
  localparam int COUNT_W = $bits(evt_count_t);
  localparam int WEIGHT_W = $bits(est_weight_t);
  localparam int SPAN_W = $bits(epoch_span_t);
  localparam int GB_SCALE_W = $bits(gb_scale_t);
  localparam int GB_SCALE_FRAC = 10;
  localparam int SCALED_W = WEIGHT_W + GB_SCALE_W - GB_SCALE_FRAC;
  localparam int BLEND_W = SCALED_W + SPAN_W + 2;
  localparam int TERM_W = COUNT_W + SCALED_W;
  localparam int DYN_ACC_W = 40;
  localparam int SCALE_W = 16;
  localparam int MW_W = $bits(mw_t);
  localparam mw_t MW_MAX = '1;
  localparam epoch_span_t SPAN_FULL = epoch_span_t'(EPOCH_CYCLES);
  localparam gb_scale_t SCALE_ONE = gb_scale_t'(1 << GB_SCALE_FRAC);

  typedef logic [BEAT_W-1:0] beat_idx_t;
  typedef logic [CORE_W-VSHIFT-1:0] domain_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [SCALED_W-1:0] scaled_t;
  typedef logic signed [SCALED_W:0] weight_diff_t;
  typedef logic [2*GB_SCALE_W-1:0] scale_product_t;
  typedef logic signed [BLEND_W-1:0] blend_t;
  typedef logic [TERM_W-1:0] term_t;
  typedef logic [DYN_ACC_W-1:0] dyn_acc_t;

  // Beat pipeline, two events per stage
  logic s1_valid_r;
  domain_t s1_domain_r;
  beat_idx_t s1_beat_r;
  evt_count_t [1:0] s1_count_r;

  logic s2_valid_r;
  beat_idx_t s2_beat_r;
  evt_count_t [1:0] s2_count_r;
  pstate_t s2_old_idx_r;
  pstate_t s2_new_idx_r;
  gb_level_t s2_old_level_r;
  gb_level_t s2_new_level_r;
  epoch_span_t s2_span_r;

  logic s3_valid_r;
  evt_count_t [1:0] s3_count_r;
  weight_t [1:0] s3_w_old_r;
  weight_t [1:0] s3_w_new_r;
  gb_scale_t s3_scale_old_r;
  gb_scale_t s3_scale_new_r;
  epoch_span_t s3_span_r;

  logic s4_valid_r;
  evt_count_t [1:0] s4_count_r;
  scaled_t [1:0] s4_w_old_r;
  scaled_t [1:0] s4_w_new_r;
  epoch_span_t s4_span_r;

  logic s5_valid_r;
  evt_count_t [1:0] s5_count_r;
  weight_diff_t [1:0] s5_diff_r;
  scaled_t [1:0] s5_w_new_r;
  epoch_span_t s5_span_r;

  logic s6_valid_r;
  evt_count_t [1:0] s6_count_r;
  blend_t [1:0] s6_blend_r;
  scaled_t [1:0] s6_w_new_r;

  logic s7_valid_r;
  evt_count_t [1:0] s7_count_r;
  scaled_t [1:0] s7_weight_r;

  logic s8_valid_r;
  term_t [1:0] s8_term_r;

  dyn_acc_t dyn_acc_r;

  // Dynamic scaling
  logic [2*SCALE_W-1:0] dyn_pp0_r;
  logic [2*SCALE_W-1:0] dyn_pp1_r;
  logic [DYN_ACC_W-SCALE_W-1:0] dyn_pp2_r;
  logic [2*SCALE_W-24:0] dyn_low_r;
  logic [DYN_ACC_W-SCALE_W:0] dyn_high_r;
  mw_t dyn_mw_r;

  // Boundary count
  logic [1:0] epochs_seen_r;

  // Leakage result
  vcode_t [NV-1:0] vcode;
  mw_t leak_mw;

  // Outputs
  logic valid_r;
  mw_t total_mw_r;
  mw_t dyn_out_r;
  mw_t leak_out_r;

  // Accept beats inside the collection window
  logic beat_accept;
  assign beat_accept = i_beat.valid
      && (i_epoch_cycle >= epoch_cycle_t'(BEAT_FIRST))
      && (i_epoch_cycle <= epoch_cycle_t'(BEAT_LAST));

  // Unpack the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= beat_accept;
    end
  end

  // Stage data has no reset, because it reaches the sum only under its valid flag
  always_ff @(posedge i_clk) begin
    s1_domain_r <= i_beat.slot[CORE_W+BEAT_W-1:BEAT_W+VSHIFT];
    s1_beat_r <= i_beat.slot[BEAT_W-1:0];
    s1_count_r[0] <= i_beat.absent ? '0 : i_beat.data[15:0];
    s1_count_r[1] <= i_beat.absent ? '0 : i_beat.data[31:16];
  end

  // Read the voltage report of the core's domain
  pstate_t s1_old_idx;
  pstate_t s1_new_idx;
  gb_level_t s1_old_level;
  gb_level_t s1_new_level;
  epoch_span_t s1_span;
  assign s1_old_idx = i_vrep[s1_domain_r].old_idx;
  assign s1_new_idx = i_vrep[s1_domain_r].new_idx;
  assign s1_old_level = i_vrep[s1_domain_r].old_level;
  assign s1_new_level = i_vrep[s1_domain_r].new_level;
  assign s1_span = i_vrep[s1_domain_r].n_old;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    s2_beat_r <= s1_beat_r;
    s2_count_r <= s1_count_r;
    s2_old_idx_r <= s1_old_idx;
    s2_new_idx_r <= s1_new_idx;
    s2_old_level_r <= s1_old_level;
    s2_new_level_r <= s1_new_level;
    s2_span_r <= (s1_span > SPAN_FULL) ? SPAN_FULL : s1_span;
  end

  // Guardband scales with level 0 fixed at 1.0
  gb_scale_t [GB_LEVELS-1:0][NPSTATE-1:0] scale_table;
  always_comb begin
    for (int p = 0; p < NPSTATE; p++) begin
      scale_table[0][p] = SCALE_ONE;
    end
    for (int l = 1; l < GB_LEVELS; l++) begin
      scale_table[l] = i_gb_scale[l];
    end
  end

  // Look up the old and new weights and their scales
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    s3_count_r <= s2_count_r;
    s3_span_r <= s2_span_r;
    s3_scale_old_r <= scale_table[s2_old_level_r][s2_old_idx_r];
    s3_scale_new_r <= scale_table[s2_new_level_r][s2_new_idx_r];
    for (int k = 0; k < 2; k++) begin
      s3_w_old_r[k] <= i_cfg.weight[s2_old_idx_r][{s2_beat_r, k[0]}];
      s3_w_new_r[k] <= i_cfg.weight[s2_new_idx_r][{s2_beat_r, k[0]}];
    end
  end

  // Scale both weights, dropping the 10 fraction bits
  scale_product_t [1:0] s3_product_old;
  scale_product_t [1:0] s3_product_new;
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      s3_product_old[k] = scale_product_t'(s3_w_old_r[k]) * scale_product_t'(s3_scale_old_r);
      s3_product_new[k] = scale_product_t'(s3_w_new_r[k]) * scale_product_t'(s3_scale_new_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    s4_count_r <= s3_count_r;
    s4_span_r  <= s3_span_r;
    for (int k = 0; k < 2; k++) begin
      s4_w_old_r[k] <= s3_product_old[k][2*GB_SCALE_W-1:GB_SCALE_FRAC];
      s4_w_new_r[k] <= s3_product_new[k][2*GB_SCALE_W-1:GB_SCALE_FRAC];
    end
  end

  // Subtract the new weight from the old
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    s5_count_r <= s4_count_r;
    s5_span_r  <= s4_span_r;
    s5_w_new_r <= s4_w_new_r;
    for (int k = 0; k < 2; k++) begin
      s5_diff_r[k] <= $signed({1'b0, s4_w_old_r[k]}) - $signed({1'b0, s4_w_new_r[k]});
    end
  end

  // Scale the difference by the cycles at the old pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    s6_count_r <= s5_count_r;
    s6_w_new_r <= s5_w_new_r;
    for (int k = 0; k < 2; k++) begin
      s6_blend_r[k] <= blend_t'(s5_diff_r[k]) * blend_t'($signed({1'b0, s5_span_r}));
    end
  end

  // Blend, which always lands between the two scaled weights
  blend_t [1:0] s6_weight;
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      s6_weight[k] = $signed({{(BLEND_W - SCALED_W) {1'b0}}, s6_w_new_r[k]}) +
          (s6_blend_r[k] >>> 10);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s7_valid_r <= 1'b0;
    end else begin
      s7_valid_r <= s6_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    s7_count_r <= s6_count_r;
    for (int k = 0; k < 2; k++) begin
      s7_weight_r[k] <= $unsigned(s6_weight[k][SCALED_W-1:0]);
    end
  end

  // Multiply counts by weights
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s8_valid_r <= 1'b0;
    end else begin
      s8_valid_r <= s7_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      s8_term_r[k] <= term_t'(s7_count_r[k]) * term_t'(s7_weight_r[k]);
    end
  end

  // Accumulate both events of the beat
  // Both terms go into one three-input add, without a pair stage, so that the
  // scaling stage fits and the result keeps its cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dyn_acc_r <= '0;
    end else if (i_epoch_start) begin
      dyn_acc_r <= '0;
    end else if (s8_valid_r) begin
      dyn_acc_r <= dyn_acc_r + dyn_acc_t'(s8_term_r[0]) + dyn_acc_t'(s8_term_r[1]);
    end
  end

  // Scale the dynamic sum with three partial products
  // The scaling stages have no reset. They follow the reset sums within three
  // cycles, long before the first result loads.
  always_ff @(posedge i_clk) begin
    dyn_pp0_r <= dyn_acc_r[SCALE_W-1:0] * i_cfg.dyn_scale;
    dyn_pp1_r <= dyn_acc_r[2*SCALE_W-1:SCALE_W] * i_cfg.dyn_scale;
    dyn_pp2_r <= (DYN_ACC_W - SCALE_W)'(dyn_acc_r[DYN_ACC_W-1:2*SCALE_W])
        * (DYN_ACC_W - SCALE_W)'(i_cfg.dyn_scale);
  end

  // Fold the partial products around bit 32
  logic [2*SCALE_W-24:0] dyn_low_sum;
  assign dyn_low_sum = (2 * SCALE_W - 23)'(({1'b0, dyn_pp0_r}
      + {1'b0, dyn_pp1_r[SCALE_W-1:0], {SCALE_W{1'b0}}}) >> 24);

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    dyn_low_r  <= dyn_low_sum;
    dyn_high_r <= {1'b0, dyn_pp2_r} + (DYN_ACC_W - SCALE_W + 1)'(dyn_pp1_r[2*SCALE_W-1:SCALE_W]);
  end

  // Shift by 24 and saturate
  logic [DYN_ACC_W-SCALE_W+8:0] dyn_shifted;
  assign dyn_shifted = {dyn_high_r, 8'd0} + (DYN_ACC_W - SCALE_W + 9)'(dyn_low_r);

  // Saturated result, no reset
  always_ff @(posedge i_clk) begin
    if (|dyn_shifted[DYN_ACC_W-SCALE_W+8:MW_W]) begin
      dyn_mw_r <= MW_MAX;
    end else begin
      dyn_mw_r <= dyn_shifted[MW_W-1:0];
    end
  end

  // Count epochs since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epochs_seen_r <= '0;
    end else if (i_epoch_start && epochs_seen_r != 2'd2) begin
      epochs_seen_r <= epochs_seen_r + 2'd1;
    end
  end

  // Leakage of the present cores
  always_comb begin
    for (int d = 0; d < NV; d++) begin
      vcode[d] = i_vrep[d].vcode;
    end
  end

  lat_est_leak u_leak (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_leak       (i_cfg.leak),
      .i_leak_scale (i_cfg.leak_scale),
      .i_epoch_start(i_epoch_start),
      .i_epoch_cycle(i_epoch_cycle),
      .i_vcode      (vcode),
      .i_therm_code (i_therm_code),
      .i_core_pg    (i_core_pg),
      .o_leak_mw    (leak_mw)
  );

  // Publish the results, skipping the first epoch after reset
  logic result_load;
  logic [MW_W:0] total_sum;
  assign result_load = (i_epoch_cycle == epoch_cycle_t'(RESULT_CYCLE - 1)) && (epochs_seen_r == 2'd2);
  assign total_sum = {1'b0, dyn_mw_r} + {1'b0, leak_mw};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      total_mw_r <= '0;
      dyn_out_r <= '0;
      leak_out_r <= '0;
    end else begin
      valid_r <= result_load;
      if (result_load) begin
        total_mw_r <= total_sum[MW_W] ? MW_MAX : total_sum[MW_W-1:0];
        dyn_out_r  <= dyn_mw_r;
        leak_out_r <= leak_mw;
      end
    end
  end

  assign o_valid = valid_r;
  assign o_total_mw = total_mw_r;
  assign o_dyn_mw = dyn_out_r;
  assign o_leak_mw = leak_out_r;

`ifndef SYNTHESIS
  // Check the epoch strobe against the epoch cycle
  a_epoch_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_epoch_start == (i_epoch_cycle == '0));

  // Beat chain idle after the accumulator is final
  a_beat_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_epoch_cycle > epoch_cycle_t'(ACC_DONE)) |->
      !(s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r
        || s5_valid_r || s6_valid_r || s7_valid_r || s8_valid_r));

  // Accumulator never wraps
  logic [DYN_ACC_W:0] acc_check;
  assign acc_check = {1'b0, dyn_acc_r} + (DYN_ACC_W + 1)'(s8_term_r[0])
      + (DYN_ACC_W + 1)'(s8_term_r[1]);
  a_acc_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s8_valid_r && !i_epoch_start) |-> !acc_check[DYN_ACC_W]);

  // Blended weight stays inside the scaled table range
  localparam blend_t SCALED_MAX =
      blend_t'(((2 ** WEIGHT_W - 1) * (2 ** GB_SCALE_W - 1)) >> GB_SCALE_FRAC);
  a_weight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s6_valid_r |-> (s6_weight[0] >= 0) && (s6_weight[0] <= SCALED_MAX)
      && (s6_weight[1] >= 0) && (s6_weight[1] <= SCALED_MAX));

  // Guardband scales held while the beats are weighed
  gb_scale_tab_t scale_last_r;
  always_ff @(posedge i_clk) begin
    scale_last_r <= i_gb_scale;
  end
  a_scale_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_epoch_cycle >= epoch_cycle_t'(2)) && (i_epoch_cycle <= epoch_cycle_t'(RESULT_CYCLE - 1))
      |-> (i_gb_scale == scale_last_r));

  // Results only at the fixed cycle
  a_valid_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (i_epoch_cycle == epoch_cycle_t'(RESULT_CYCLE)));
`endif

endmodule
