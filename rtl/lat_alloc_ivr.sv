// Budget allocator, per-core regulator build
module lat_alloc_ivr
  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_alloc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Active tables
    input alloc_cfg_t i_cfg,

    // Epoch strobe and grant
    input logic i_epoch_start,
    input logic i_grant_valid,
    input mw_t  i_grant_mw,

    // Core power gating
    input logic [NCORE-1:0] i_core_pg,

    // P-state targets and floor status
    output logic             o_valid,
    output pstate_t [NA-1:0] o_target,
    output mw_t              o_floor_sum,
    output logic             o_floor_limit
);

  localparam int PTR_W = $clog2(NCORE);
  localparam int RUN_W = 9;
  localparam int CNT_W = 3;
  localparam int SUM_STAGES = 3;

  // Domain prices one cycle and their sum four cycles after the P-states
  localparam logic [CNT_W-1:0] SUM_READY = CNT_W'(SUM_STAGES + 1);

  localparam logic [RUN_W-1:0] RUN_LOAD = RUN_W'(ALLOC_LATENCY - 1);
  localparam logic [RUN_W-1:0] RUN_END = RUN_W'(ALLOC_LATENCY);
  localparam alloc_sum_t FLOOR_SUM_MAX = alloc_sum_t'({$bits(mw_t) {1'b1}});
  localparam pstate_t TOP_PSTATE = pstate_t'(NPSTATE - 1);

  typedef logic signed [ALLOC_SUM_W:0] remain_t;

  typedef enum logic [2:0] {
    PH_IDLE    = 3'd0,
    PH_LEVEL   = 3'd1,
    PH_TOTAL   = 3'd2,
    PH_PROMOTE = 3'd3,
    PH_CHECK   = 3'd4,
    PH_HOLD    = 3'd5
  } phase_e;

  if (NA != NCORE) begin : g_bad_build
    $error("lat_alloc_ivr needs one allocation domain per core");
  end

  // Run control
  phase_e                                 phase_r;
  logic          [RUN_W-1:0]              run_r;
  logic          [CNT_W-1:0]              cnt_r;
  logic          [PTR_W-1:0]              ptr_r;
  logic          [PTR_W-1:0]              run_ptr_r;
  mw_t                                    budget_r;
  logic          [NCORE-1:0]              present_r;
  logic                                   start;

  // Results
  alloc_sum_t                             floor_sum_r;
  logic                                   floor_limit_r;
  alloc_sum_t                             effective_r;
  alloc_sum_t                             total_r;
  pstate_t       [NCORE-1:0]              pstate_r;
  domain_price_t [NCORE-1:0]              dprice_r;
  logic          [NCORE-1:0]              cand_r;
  domain_price_t [NCORE-1:0]              inc_r;
  pstate_t       [NCORE-1:0]              target_r;
  logic                                   check_ok_r;
  logic                                   remain_neg_r;

  // Outputs
  logic                                   valid_r;
  pstate_t       [NCORE-1:0]              out_target_r;
  mw_t                                    out_floor_sum_r;
  logic                                   out_floor_limit_r;

  // Submodule results
  logic                                   level_done;
  logic          [NCORE-1:0][       15:0] alloc;
  alloc_sum_t                             level_floor_sum;
  logic                                   ptab_done;
  domain_price_t [      0:0][NPSTATE-1:0] own_price;
  pstate_t       [NCORE-1:0]              quant;
  alloc_sum_t                             price_sum;
  logic                                   promote_start;
  logic                                   promote_done;
  logic          [NCORE-1:0]              promote;

  // Per-domain terms
  logic          [NCORE-1:0][       15:0] ceil_eff;
  pstate_t       [NCORE-1:0]              price_pstate;
  logic          [NCORE-1:0]              cand;
  domain_price_t [NCORE-1:0]              inc;
  logic                                   floor_limit_nxt;
  remain_t                                remain;

  assign start = i_grant_valid && (phase_r == PH_IDLE);

  // Sequence the run at fixed cycles from the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PH_IDLE;
      run_r     <= '0;
      cnt_r     <= '0;
      ptr_r     <= '0;
      run_ptr_r <= '0;
      budget_r  <= '0;
      present_r <= '0;
    end else begin
      if (phase_r != PH_IDLE) begin
        run_r <= run_r + 1'b1;
      end
      case (phase_r)
        PH_IDLE: begin
          if (start) begin
            phase_r   <= PH_LEVEL;
            run_r     <= RUN_W'(1);
            ptr_r     <= ptr_r + 1'b1;
            run_ptr_r <= ptr_r;
            budget_r  <= i_grant_mw;
            present_r <= ~i_core_pg;
          end
        end
        PH_LEVEL: begin
          if (level_done) begin
            phase_r <= PH_TOTAL;
            cnt_r   <= '0;
          end
        end
        PH_TOTAL: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == SUM_READY) begin
            phase_r <= PH_PROMOTE;
            cnt_r   <= '0;
          end
        end
        PH_PROMOTE: begin
          cnt_r <= CNT_W'(1);
          if (promote_done) begin
            phase_r <= PH_CHECK;
            cnt_r   <= '0;
          end
        end
        PH_CHECK: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == SUM_READY) begin
            phase_r <= PH_HOLD;
          end
        end
        PH_HOLD: begin
          if (run_r == RUN_END) begin
            phase_r <= PH_IDLE;
          end
        end
        default: phase_r <= PH_IDLE;
      endcase
    end
  end

  // Search the water level
  lat_alloc_level #(
      .N(NCORE)
  ) u_level (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (start),
      .i_budget   (budget_r),
      .i_present  (present_r),
      .i_weight   (i_cfg.weight),
      .i_floor    (i_cfg.floor_mw),
      .i_ceil     (i_cfg.ceil_mw),
      .o_done     (level_done),
      .o_alloc    (alloc),
      .o_floor_sum(level_floor_sum)
  );

  // Price the P-states
  lat_alloc_ptab #(
      .NMAX(1)
  ) u_ptab (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .i_pcoef(i_cfg.pcoef),
      .i_vsq  (i_cfg.vsq),
      .o_done (ptab_done),
      .o_price(own_price)
  );

  // Quantize every core at once
  for (genvar k = 0; k < NCORE; k++) begin : g_quant
    lat_alloc_quant #(
        .NMAX(1)
    ) u_quant (
        .i_alloc (alloc[k]),
        .i_count (present_r[k]),
        .i_price (own_price),
        .o_pstate(quant[k])
    );
  end

  assign floor_limit_nxt = (level_floor_sum > alloc_sum_t'(budget_r));

  // Form the candidates and increments
  always_comb begin
    for (int k = 0; k < NCORE; k++) begin
      domain_price_t price_now;
      domain_price_t price_up;
      ceil_eff[k] = (i_cfg.ceil_mw[k] < i_cfg.floor_mw[k]) ? i_cfg.floor_mw[k] : i_cfg.ceil_mw[k];
      price_now = own_price[0][pstate_r[k]];
      price_up = own_price[0][pstate_r[k]+1'b1];
      cand[k] = present_r[k] && (pstate_r[k] != TOP_PSTATE)
          && (price_up <= domain_price_t'(ceil_eff[k]));
      inc[k] = (price_up > price_now) ? price_up - price_now : '0;
      price_pstate[k] = (phase_r == PH_CHECK) ? target_r[k] : pstate_r[k];
    end
  end

  // Price every present core and sum
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NCORE; k++) begin
      dprice_r[k] <= present_r[k] ? own_price[0][price_pstate[k]] : '0;
    end
  end

  lat_alloc_sum #(
      .N (NCORE),
      .IW(DOMAIN_PRICE_W),
      .OW(ALLOC_SUM_W)
  ) u_sum (
      .i_clk (i_clk),
      .i_data(dprice_r),
      .o_sum (price_sum)
  );

  // Quantize, then take the total and the candidates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_sum_r   <= '0;
      floor_limit_r <= 1'b0;
      effective_r   <= '0;
      total_r       <= '0;
      pstate_r      <= '0;
      cand_r        <= '0;
      inc_r         <= '0;
    end else begin
      if (phase_r == PH_LEVEL && level_done) begin
        floor_sum_r   <= level_floor_sum;
        floor_limit_r <= floor_limit_nxt;
        effective_r   <= floor_limit_nxt ? level_floor_sum : alloc_sum_t'(budget_r);
        pstate_r      <= quant;
      end
      if (phase_r == PH_TOTAL && cnt_r == '0) begin
        cand_r <= cand;
        inc_r  <= inc;
      end
      if (phase_r == PH_TOTAL && cnt_r == SUM_READY) begin
        total_r <= price_sum;
      end
    end
  end

  // Hand out the remainder from the rotating pointer
  assign remain = remain_t'({1'b0, effective_r}) - remain_t'({1'b0, total_r});
  assign promote_start = (phase_r == PH_PROMOTE) && (cnt_r == '0);

  lat_alloc_promote #(
      .N    (NCORE),
      .INC_W(DOMAIN_PRICE_W)
  ) u_promote (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (promote_start),
      .i_enable (!floor_limit_r && !i_cfg.manual),
      .i_cand   (cand_r),
      .i_inc    (inc_r),
      .i_remain (remain),
      .i_ptr    (run_ptr_r),
      .o_done   (promote_done),
      .o_promote(promote)
  );

  // Apply the promotion and check the final total
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r     <= '0;
      check_ok_r   <= 1'b1;
      remain_neg_r <= 1'b0;
    end else begin
      if (phase_r == PH_PROMOTE && promote_done) begin
        for (int k = 0; k < NCORE; k++) begin
          target_r[k] <= pstate_r[k] + pstate_t'(promote[k]);
        end
        remain_neg_r <= (remain < 0);
      end
      if (phase_r == PH_CHECK && cnt_r == SUM_READY) begin
        check_ok_r <= (price_sum <= effective_r);
      end
    end
  end

  // Publish at the fixed cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r           <= 1'b0;
      out_target_r      <= '0;
      out_floor_sum_r   <= '0;
      out_floor_limit_r <= 1'b0;
    end else begin
      valid_r <= 1'b0;
      if (phase_r == PH_HOLD && run_r == RUN_LOAD) begin
        valid_r           <= 1'b1;
        out_floor_sum_r   <= (floor_sum_r > FLOOR_SUM_MAX) ? '1 : mw_t'(floor_sum_r);
        out_floor_limit_r <= floor_limit_r;
        for (int k = 0; k < NCORE; k++) begin
          if (!present_r[k]) begin
            out_target_r[k] <= '0;
          end else if (i_cfg.manual) begin
            out_target_r[k] <= i_cfg.manual_target[k];
          end else begin
            out_target_r[k] <= target_r[k];
          end
        end
      end
    end
  end

  assign o_valid       = valid_r;
  assign o_target      = out_target_r;
  assign o_floor_sum   = out_floor_sum_r;
  assign o_floor_limit = out_floor_limit_r;

  // Assertions
`ifndef SYNTHESIS
  epoch_cycle_t epoch_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_epoch_start) begin
      epoch_cycle_r <= '0;
    end else begin
      epoch_cycle_r <= epoch_cycle_r + 1'b1;
    end
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> ##ALLOC_LATENCY o_valid);

  a_valid_in_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> epoch_cycle_r <= epoch_cycle_t'(ALLOC_READY_CYCLE));

  a_idle_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_epoch_start |-> phase_r == PH_IDLE);

  a_no_grant_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> phase_r == PH_IDLE);

  a_tables_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptab_done |-> phase_r == PH_LEVEL);

  a_done_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r == RUN_LOAD && phase_r != PH_IDLE |-> phase_r == PH_HOLD);

  for (genvar k = 0; k < NCORE; k++) begin : g_gated_check
    a_gated_target_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && !present_r[k] |-> o_target[k] == '0);
  end

  a_total_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_cfg.manual && !out_floor_limit_r && !remain_neg_r |-> check_ok_r);
`endif

endmodule
