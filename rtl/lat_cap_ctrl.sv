// Capping controller
module lat_cap_ctrl
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cap_cfg_t i_cfg,
    // Only the current and thermal limits are read. The trip counts and
    // levels belong to the limiter.
    /* verilator lint_off UNUSEDSIGNAL */
    input ct_cfg_t  i_ct_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                       i_avg_valid,
    input mw_t                        i_fast_mw,
    input mw_t                        i_short_mw,
    input mw_t                        i_long_mw,
    input cur_code_t   [   NRAIL-1:0] i_cur_latest,
    input therm_code_t [NCLUSTER-1:0] i_therm_latest,
    input mw_t                        i_floor_sum,

    output logic            o_valid,
    output mw_t             o_grant_mw,
    output integ_t          o_integ,
    output headroom_t       o_headroom,
    output logic      [4:0] o_bind,
    output logic            o_sat_hi,
    output logic            o_sat_lo
);

  // Sequence steps after the start cycle
  localparam int STEP_W = 6;
  localparam int STEP_HEAD_LAST = NLIMIT;
  localparam int STEP_KP = NLIMIT + 4;
  localparam int STEP_KI = STEP_KP + 1;
  localparam int STEP_PROP = STEP_KP + 2;
  localparam int STEP_CLAMP = STEP_KP + 3;
  localparam int STEP_LAST = STEP_KP + 4;

  // Check the latency against the epoch budget
  if (AVG_READY_CYCLE + STEP_LAST + 1 > CAP_READY_CYCLE) begin : g_schedule_check
    $error("capping controller later than the epoch budget");
  end

  // Widths
  localparam int MW_W = $bits(mw_t);
  localparam int DIFF_W = MW_W + 1;
  localparam int GAIN_W = $bits(gain_t);
  localparam int PROD_W = HEADROOM_W + GAIN_W + 1;
  localparam int SCALED_W = PROD_W - 8;
  localparam int SUM_W = PROD_W + 1;
  localparam int GRANT_CMP_W = SUM_W - CAP_FRAC;
  localparam int BIND_NONE = 31;

  localparam headroom_t HEADROOM_MAX = $signed({1'b0, {(HEADROOM_W - 1) {1'b1}}});
  localparam headroom_t HEADROOM_MIN = $signed({1'b1, {(HEADROOM_W - 1) {1'b0}}});

  typedef logic [STEP_W-1:0] step_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [GRANT_CMP_W-1:0] grant_cmp_t;
  typedef logic [4:0] limit_idx_t;

  // Sequencer
  step_t step_r;
  logic start;

  // Snapshot
  diff_t [NLIMIT-1:0] diff_r;
  gain_t [NLIMIT-1:0] gain_r;
  logic [NLIMIT-1:0] enable_r;
  logic [15:0] kp_r;
  logic [15:0] ki_r;
  mw_t lo_r;
  mw_t hi_r;

  // Shared multiplier pipeline
  headroom_t op_a_r;
  gain_t op_b_r;
  logic op_valid_r;
  limit_idx_t op_idx_r;
  prod_t prod_r;
  logic prod_valid_r;
  limit_idx_t prod_idx_r;
  headroom_t scaled_r;
  logic scaled_valid_r;
  limit_idx_t scaled_idx_r;

  // Minimum over the limits
  headroom_t min_r;
  limit_idx_t bind_r;
  logic any_r;

  // PI arithmetic
  sum_t prop_r;
  sum_t integ_sum_r;
  mw_t grant_r;
  logic sat_hi_r;
  logic sat_lo_r;
  logic hold_r;

  // Outputs
  logic valid_r;
  mw_t grant_out_r;
  integ_t integ_r;
  headroom_t headroom_out_r;
  limit_idx_t bind_out_r;
  logic sat_hi_out_r;
  logic sat_lo_out_r;

  // Start only when idle
  assign start = i_avg_valid && (step_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (start) begin
      step_r <= step_t'(1);
    end else if (step_r == step_t'(STEP_LAST)) begin
      step_r <= '0;
    end else if (step_r != '0) begin
      step_r <= step_r + step_t'(1);
    end
  end

  // Form the signed differences of every limit
  diff_t [NLIMIT-1:0] diff;
  always_comb begin
    diff[LIMIT_FAST]  = $signed({1'b0, i_cfg.limit_mw[0]}) - $signed({1'b0, i_fast_mw});
    diff[LIMIT_SHORT] = $signed({1'b0, i_cfg.limit_mw[1]}) - $signed({1'b0, i_short_mw});
    diff[LIMIT_LONG]  = $signed({1'b0, i_cfg.limit_mw[2]}) - $signed({1'b0, i_long_mw});
    for (int r = 0; r < NRAIL; r++) begin
      diff[LIMIT_CUR0+r] = diff_t'($signed({1'b0, i_ct_cfg.cur_limit[r]})) -
          diff_t'($signed({1'b0, i_cur_latest[r]}));
    end
    for (int k = 0; k < NCLUSTER; k++) begin
      diff[LIMIT_THERM0+k] = diff_t'($signed({1'b0, i_ct_cfg.therm_limit[k]})) -
          diff_t'($signed({1'b0, i_therm_latest[k]}));
    end
  end

  // Find the grant range, pulling the bottom down to the top when they cross
  mw_t lo_raw;
  mw_t hi_raw;
  assign lo_raw = (i_cfg.min_mw > i_floor_sum) ? i_cfg.min_mw : i_floor_sum;
  assign hi_raw = (i_cfg.max_mw < i_cfg.limit_mw[0]) ? i_cfg.max_mw : i_cfg.limit_mw[0];

  // Sample inputs and settings
  // These have no reset, because a run loads them in its start cycle and only the steps after it
  // read them.
  always_ff @(posedge i_clk) begin
    if (start) begin
      diff_r   <= diff;
      gain_r   <= i_cfg.gain;
      enable_r <= i_cfg.limit_en;
      kp_r     <= i_cfg.kp;
      ki_r     <= i_cfg.ki;
      hi_r     <= hi_raw;
      lo_r     <= (lo_raw > hi_raw) ? hi_raw : lo_raw;
    end
  end

  // Select the multiplier operands for this step
  limit_idx_t head_idx;
  logic head_step;
  assign head_step = (step_r != '0) && (step_r <= step_t'(STEP_HEAD_LAST));
  assign head_idx  = limit_idx_t'(step_r - step_t'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= head_step && enable_r[head_idx];
    end
  end

  // The operands have no reset, because only op_valid_r and the later steps of a run use them.
  always_ff @(posedge i_clk) begin
    op_idx_r <= head_idx;
    if (step_r == step_t'(STEP_KP)) begin
      op_a_r <= min_r;
      op_b_r <= kp_r;
    end else if (step_r == step_t'(STEP_KI)) begin
      op_a_r <= min_r;
      op_b_r <= ki_r;
    end else begin
      op_a_r <= headroom_t'(diff_r[head_idx]);
      op_b_r <= gain_r[head_idx];
    end
  end

  // Multiply, signed by unsigned
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= op_valid_r;
    end
  end

  // The product has no reset, because only prod_valid_r and the later steps of a run use it.
  always_ff @(posedge i_clk) begin
    prod_idx_r <= op_idx_r;
    prod_r <= prod_t'(op_a_r) * prod_t'($signed({1'b0, op_b_r}));
  end

  // Drop the Q8.8 fraction and saturate
  scaled_t prod_scaled;
  assign prod_scaled = scaled_t'(prod_r >>> 8);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scaled_valid_r <= 1'b0;
    end else begin
      scaled_valid_r <= prod_valid_r;
    end
  end

  // The scaled headroom has no reset, because the minimum takes it only under scaled_valid_r.
  always_ff @(posedge i_clk) begin
    scaled_idx_r <= prod_idx_r;
    if (prod_scaled > scaled_t'(HEADROOM_MAX)) begin
      scaled_r <= HEADROOM_MAX;
    end else if (prod_scaled < scaled_t'(HEADROOM_MIN)) begin
      scaled_r <= HEADROOM_MIN;
    end else begin
      scaled_r <= headroom_t'(prod_scaled);
    end
  end

  // Keep the smallest headroom, the first one on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_r  <= HEADROOM_MAX;
      bind_r <= limit_idx_t'(BIND_NONE);
      any_r  <= 1'b0;
    end else if (start) begin
      min_r  <= HEADROOM_MAX;
      bind_r <= limit_idx_t'(BIND_NONE);
      any_r  <= 1'b0;
    end else if (scaled_valid_r && (!any_r || (scaled_r < min_r))) begin
      min_r  <= scaled_r;
      bind_r <= scaled_idx_r;
      any_r  <= 1'b1;
    end
  end

  // Form the proportional sum, then the integral sum and the grant
  grant_cmp_t grant_raw;
  logic grant_above;
  logic grant_below;
  assign grant_raw   = grant_cmp_t'(prop_r >>> CAP_FRAC);
  assign grant_above = grant_raw > grant_cmp_t'($signed({1'b0, hi_r}));
  assign grant_below = grant_raw < grant_cmp_t'($signed({1'b0, lo_r}));

  // The sums, flags and grant of a run have no reset, because its proportional and clamp steps
  // load them before its publish step reads them.
  always_ff @(posedge i_clk) begin
    if (step_r == step_t'(STEP_PROP)) begin
      prop_r <= sum_t'(integ_r) + sum_t'(prod_r);
    end
    if (step_r == step_t'(STEP_CLAMP)) begin
      integ_sum_r <= sum_t'(integ_r) + sum_t'(prod_r);
      sat_hi_r <= grant_above;
      sat_lo_r <= grant_below;
      hold_r <= (grant_above && (min_r > 0)) || (grant_below && (min_r < 0));
      if (grant_above) begin
        grant_r <= hi_r;
      end else if (grant_below) begin
        grant_r <= lo_r;
      end else begin
        grant_r <= $unsigned(grant_raw[MW_W-1:0]);
      end
    end
  end

  // Clamp the integrator to the grant range
  sum_t   integ_next;
  sum_t   integ_lo;
  sum_t   integ_hi;
  integ_t integ_new;
  assign integ_next = hold_r ? sum_t'(integ_r) : integ_sum_r;
  assign integ_lo   = sum_t'({1'b0, lo_r, {CAP_FRAC{1'b0}}});
  assign integ_hi   = sum_t'({1'b0, hi_r, {CAP_FRAC{1'b0}}});

  always_comb begin
    if (integ_next > integ_hi) begin
      integ_new = integ_t'(integ_hi);
    end else if (integ_next < integ_lo) begin
      integ_new = integ_t'(integ_lo);
    end else begin
      integ_new = integ_t'(integ_next);
    end
  end

  // Publish the run
  logic publish;
  assign publish = (step_r == step_t'(STEP_LAST));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      grant_out_r <= '0;
      integ_r <= '0;
      headroom_out_r <= '0;
      bind_out_r <= limit_idx_t'(BIND_NONE);
      sat_hi_out_r <= 1'b0;
      sat_lo_out_r <= 1'b0;
    end else begin
      valid_r <= publish;
      if (publish) begin
        grant_out_r <= grant_r;
        integ_r <= integ_new;
        headroom_out_r <= min_r;
        bind_out_r <= bind_r;
        sat_hi_out_r <= sat_hi_r;
        sat_lo_out_r <= sat_lo_r;
      end
    end
  end

  assign o_valid = valid_r;
  assign o_grant_mw = grant_out_r;
  assign o_integ = integ_r;
  assign o_headroom = headroom_out_r;
  assign o_bind = bind_out_r;
  assign o_sat_hi = sat_hi_out_r;
  assign o_sat_lo = sat_lo_out_r;

`ifndef SYNTHESIS
  // Grant inside the range of its run
  a_grant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_grant_mw >= lo_r) && (o_grant_mw <= hi_r));

  // Integrator inside its clamp
  a_integ_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_integ >= integ_t'(integ_lo)) && (o_integ <= integ_t'(integ_hi)));

  // Integrator never negative
  a_integ_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_integ >= 0);

  // Grant ready a fixed time after the start
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> ##(STEP_LAST+1) o_valid);

  // Idle again once the run is published
  a_idle_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (step_r == '0) && !prod_valid_r && !scaled_valid_r && !op_valid_r);

  // Range never inverted
  a_range_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (step_r != '0) |-> (lo_r <= hi_r));
`endif

endmodule
