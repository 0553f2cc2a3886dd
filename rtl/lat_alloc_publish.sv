// Allocator promotion and publish
module lat_alloc_publish
  import lat_pkg::*;
  import lat_alloc_pkg::*;
#(
    parameter int N = 16,
    parameter int LANES = 4,
    parameter int INC_W = RAIL_COST_W,
    parameter int CHECK_READY = 5,
    parameter int HANDOVER_CYCLES = 248,
    parameter int PTR_W = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Epoch strobe and grant, for the schedule checks
    input logic i_epoch_start,
    input logic i_grant_valid,

    // Run start and hand-over from the front phases
    input  logic             i_start,
    input  logic             i_handover,
    input  logic [PTR_W-1:0] i_ptr,
    output logic             o_idle,

    // Front results, held from the hand-over to the publish
    input logic       [N-1:0]            i_present,
    input pstate_t    [N-1:0]            i_pstate,
    input logic       [N-1:0]            i_cand,
    input logic       [N-1:0][INC_W-1:0] i_inc,
    input alloc_sum_t                    i_effective,
    input alloc_sum_t                    i_total,
    input alloc_sum_t                    i_floor_sum,
    input logic                          i_floor_limit,

    // Manual targets
    input logic            i_manual,
    input pstate_t [N-1:0] i_manual_target,

    // Pricing of the promoted targets
    output logic               o_check,
    output pstate_t    [N-1:0] o_check_pstate,
    input  alloc_sum_t         i_check_total,

    // Published targets and floor status
    output logic            o_valid,
    output pstate_t [N-1:0] o_target,
    output mw_t             o_floor_sum,
    output logic            o_floor_limit
);

  localparam int RUN_W = 9;
  localparam int CNT_W = 6;

  localparam logic [RUN_W-1:0] RUN_LOAD = RUN_W'(ALLOC_LATENCY - 1);
  localparam logic [RUN_W-1:0] RUN_END = RUN_W'(ALLOC_LATENCY);
  localparam logic [CNT_W-1:0] CHECK_END = CNT_W'(CHECK_READY);
  localparam alloc_sum_t FLOOR_SUM_MAX = alloc_sum_t'({$bits(mw_t) {1'b1}});

  typedef logic signed [ALLOC_SUM_W:0] remain_t;

  typedef enum logic [2:0] {
    PH_IDLE    = 3'd0,
    PH_FRONT   = 3'd1,
    PH_PROMOTE = 3'd2,
    PH_CHECK   = 3'd3,
    PH_HOLD    = 3'd4
  } phase_e;

  if (CHECK_READY < 1 || CHECK_READY >= (1 << CNT_W)) begin : g_bad_check
    $error("lat_alloc_publish needs CHECK_READY from 1 to %0d", (1 << CNT_W) - 1);
  end

  // Run control
  phase_e              phase_r;
  logic    [RUN_W-1:0] run_r;
  logic    [CNT_W-1:0] cnt_r;

  // Promotion and check
  pstate_t [    N-1:0] target_r;
  logic                check_ok_r;
  logic                remain_neg_r;
  remain_t             remain;
  logic                promote_start;
  logic                promote_done;
  logic    [    N-1:0] promote;

  // Outputs
  logic                valid_r;
  pstate_t [    N-1:0] out_target_r;
  mw_t                 out_floor_sum_r;
  logic                out_floor_limit_r;

  // Sequence the run at fixed cycles from the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
      run_r   <= '0;
      cnt_r   <= '0;
    end else begin
      if (phase_r != PH_IDLE) begin
        run_r <= run_r + 1'b1;
      end
      case (phase_r)
        PH_IDLE: begin
          if (i_start) begin
            phase_r <= PH_FRONT;
            run_r   <= RUN_W'(1);
          end
        end
        PH_FRONT: begin
          if (i_handover) begin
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
          if (cnt_r == CHECK_END) begin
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

  assign o_idle = (phase_r == PH_IDLE);

  // Hand out the remainder from the rotating pointer
  assign remain = remain_t'({1'b0, i_effective}) - remain_t'({1'b0, i_total});
  assign promote_start = (phase_r == PH_PROMOTE) && (cnt_r == '0);

  lat_alloc_promote #(
      .N    (N),
      .LANES(LANES),
      .INC_W(INC_W)
  ) u_promote (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (promote_start),
      .i_enable (!i_floor_limit && !i_manual),
      .i_cand   (i_cand),
      .i_inc    (i_inc),
      .i_remain (remain),
      .i_ptr    (i_ptr),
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
        for (int k = 0; k < N; k++) begin
          target_r[k] <= i_pstate[k] + pstate_t'(promote[k]);
        end
        remain_neg_r <= (remain < 0);
      end
      if (phase_r == PH_CHECK && cnt_r == CHECK_END) begin
        check_ok_r <= (i_check_total <= i_effective);
      end
    end
  end

  assign o_check = (phase_r == PH_CHECK);
  assign o_check_pstate = target_r;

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
        out_floor_sum_r   <= (i_floor_sum > FLOOR_SUM_MAX) ? '1 : mw_t'(i_floor_sum);
        out_floor_limit_r <= i_floor_limit;
        for (int k = 0; k < N; k++) begin
          if (!i_present[k]) begin
            out_target_r[k] <= '0;
          end else if (i_manual) begin
            out_target_r[k] <= i_manual_target[k];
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
  epoch_cycle_t epoch_cycle;
  logic [RUN_W-1:0] since_start_r;
  logic rst_n_prev_r;
  logic [$bits({o_target, o_floor_sum, o_floor_limit})-1:0] outputs_prev_r;

  // Count epoch cycles, 0 in the strobe cycle
  assign epoch_cycle = i_epoch_start ? '0 : epoch_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_cycle_r <= '0;
    end else begin
      epoch_cycle_r <= epoch_cycle + 1'b1;
    end
  end

  // Keep the previous outputs and the cycles since the last start
  always_ff @(posedge i_clk) begin
    rst_n_prev_r   <= i_rst_n;
    outputs_prev_r <= {o_target, o_floor_sum, o_floor_limit};
    if (!i_rst_n) begin
      since_start_r <= '0;
    end else if (i_start) begin
      since_start_r <= RUN_W'(1);
    end else if (since_start_r != '1) begin
      since_start_r <= since_start_r + 1'b1;
    end
  end

  a_start_in_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> epoch_cycle <= epoch_cycle_t'(CAP_READY_CYCLE));

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##ALLOC_LATENCY o_valid);

  a_valid_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> since_start_r == RUN_END);

  a_valid_in_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> epoch_cycle <= epoch_cycle_t'(ALLOC_READY_CYCLE));

  // Outputs change only when published, apart from the reset itself
  a_outputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_prev_r && !o_valid |-> {o_target, o_floor_sum, o_floor_limit} == outputs_prev_r);

  a_idle_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_epoch_start |-> phase_r == PH_IDLE);

  a_no_grant_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> phase_r == PH_IDLE);

  a_handover_in_front :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_handover |-> phase_r == PH_FRONT);

  // Take the front results at the specified cycle of the build
  a_handover_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##HANDOVER_CYCLES i_handover);

  a_handover_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_handover |-> int'(since_start_r) == HANDOVER_CYCLES);

  // Start the promotion in the cycle after the hand-over
  a_promote_after_handover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_handover |=> promote_start);

  a_done_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r == RUN_LOAD && phase_r != PH_IDLE |-> phase_r == PH_HOLD);

  for (genvar k = 0; k < N; k++) begin : g_gated_check
    a_gated_target_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && !i_present[k] |-> o_target[k] == '0);
  end

  a_total_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_manual && !out_floor_limit_r && !remain_neg_r |-> check_ok_r);

  // The check phase samples the priced total CHECK_READY cycles after it starts
  a_check_enter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PH_PROMOTE && promote_done |=> phase_r == PH_CHECK && cnt_r == '0);

  a_check_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PH_CHECK && cnt_r != CHECK_END
      |=> phase_r == PH_CHECK && cnt_r == $past(
      cnt_r
  ) + 1'b1);

  a_check_leave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PH_CHECK && cnt_r == CHECK_END |=> phase_r == PH_HOLD);
`endif

endmodule
