// Allocator water level search
module lat_alloc_level
  import lat_pkg::*;
  import lat_alloc_pkg::*;
#(
    parameter int N = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run request, inputs held until done
    input logic               i_start,
    input mw_t                i_budget,
    input logic [N-1:0]       i_present,
    input logic [N-1:0][ 7:0] i_weight,
    input logic [N-1:0][15:0] i_floor,
    input logic [N-1:0][15:0] i_ceil,

    // Allocation at the final level, held until the next start
    output logic                         o_done,
    output logic [          N-1:0][15:0] o_alloc,
    output logic [ALLOC_SUM_W-1:0]       o_floor_sum
);

  localparam int LEVEL_W = 24;
  localparam int WEIGHT_SHIFT = 8;
  localparam int PRODUCT_W = LEVEL_W + 8;
  localparam int CNT_W = 3;

  // Match the stage count of the adder tree
  function automatic int sum_stages(int count);
    int stages;
    stages = 0;
    while (count > 1 || stages == 0) begin
      count  = (count + 3) / 4;
      stages = stages + 1;
    end
    return stages;
  endfunction

  // A step is the multiply, the clamp, the tree and the compare
  localparam int STEP = sum_stages(N) + 3;
  localparam logic [CNT_W-1:0] LAST = CNT_W'(STEP - 1);
  localparam logic [CNT_W-1:0] ALLOC_READY = CNT_W'(2);

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [ALLOC_SUM_W-1:0] sum_t;

  typedef enum logic [1:0] {
    LV_IDLE   = 2'd0,
    LV_FLOOR  = 2'd1,
    LV_SEARCH = 2'd2,
    LV_FINAL  = 2'd3
  } level_state_e;

  level_state_e                   state_r;
  logic         [CNT_W-1:0]       cnt_r;
  logic         [      4:0]       bit_r;
  level_t                         level_r;
  level_t                         trial_r;
  sum_t                           floor_sum_r;

  level_t       [    N-1:0]       scaled_r;
  logic         [    N-1:0][15:0] alloc_r;
  sum_t                           sum;

  logic                           step_end;
  logic                           keep;
  level_t                         level_nxt;

  // Sequence the floor pass, the 24 trial bits and the final pass
  assign step_end = (cnt_r == LAST);
  assign keep = (sum <= sum_t'(i_budget));
  assign level_nxt = keep ? trial_r : level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= LV_IDLE;
      cnt_r       <= '0;
      bit_r       <= '0;
      level_r     <= '0;
      trial_r     <= '0;
      floor_sum_r <= '0;
    end else begin
      case (state_r)
        LV_IDLE: begin
          if (i_start) begin
            state_r <= LV_FLOOR;
            cnt_r   <= '0;
            level_r <= '0;
            trial_r <= '0;
          end
        end
        LV_FLOOR: begin
          cnt_r <= cnt_r + 1'b1;
          if (step_end) begin
            state_r     <= LV_SEARCH;
            cnt_r       <= '0;
            bit_r       <= 5'(LEVEL_W - 1);
            trial_r     <= level_t'(1) << (LEVEL_W - 1);
            floor_sum_r <= sum;
          end
        end
        LV_SEARCH: begin
          cnt_r <= cnt_r + 1'b1;
          if (step_end) begin
            cnt_r   <= '0;
            level_r <= level_nxt;
            if (bit_r == '0) begin
              state_r <= LV_FINAL;
              trial_r <= level_nxt;
            end else begin
              bit_r   <= bit_r - 1'b1;
              trial_r <= level_nxt | (level_t'(1) << (bit_r - 1'b1));
            end
          end
        end
        LV_FINAL: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == ALLOC_READY) begin
            state_r <= LV_IDLE;
            cnt_r   <= '0;
          end
        end
        default: state_r <= LV_IDLE;
      endcase
    end
  end

  // Scale the trial level by each weight
  always_ff @(posedge i_clk) begin
    if (state_r != LV_IDLE) begin
      for (int k = 0; k < N; k++) begin
        scaled_r[k] <= LEVEL_W'((PRODUCT_W'(trial_r) * PRODUCT_W'(i_weight[k])) >> WEIGHT_SHIFT);
      end
    end
  end

  // Clamp to ceiling then floor, so the floor wins
  always_ff @(posedge i_clk) begin
    if (state_r != LV_IDLE) begin
      for (int k = 0; k < N; k++) begin
        logic [15:0] capped;
        capped = (scaled_r[k] < level_t'(i_ceil[k])) ? scaled_r[k][15:0] : i_ceil[k];
        if (!i_present[k]) begin
          alloc_r[k] <= '0;
        end else if (capped < i_floor[k]) begin
          alloc_r[k] <= i_floor[k];
        end else begin
          alloc_r[k] <= capped;
        end
      end
    end
  end

  // Sum the allocations
  lat_alloc_sum #(
      .N (N),
      .IW(16),
      .OW(ALLOC_SUM_W)
  ) u_sum (
      .i_clk (i_clk),
      .i_data(alloc_r),
      .o_sum (sum)
  );

  assign o_done = (state_r == LV_FINAL) && (cnt_r == ALLOC_READY);
  assign o_alloc = alloc_r;
  assign o_floor_sum = floor_sum_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == LV_IDLE);

  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(25*STEP+3) o_done);

  a_alloc_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && (floor_sum_r <= sum_t'(i_budget)) |-> ##(sum_stages(
      N
  )) sum <= sum_t'(i_budget));
`endif

endmodule
