// Allocator water level search
module lat_alloc_level
  import lat_pkg::*;
  import lat_alloc_pkg::*;
#(
    parameter int N = 16,
    parameter int LANES = 16,
    parameter int CYCLE_BUDGET = 128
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

  localparam int BEATS = N / LANES;
  localparam int ROW_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // Register the weight row ahead of the multiply when there is a row to pick
  localparam int ROW_DELAY = (BEATS > 1) ? 1 : 0;

  // Pass schedule, counted from the row select of the first beat
  localparam int MUL_CNT = ROW_DELAY;
  localparam int CLAMP_CNT = MUL_CNT + 1;
  localparam int SUM_CNT = CLAMP_CNT + 1 + sum_stages(LANES);
  localparam int PASS_LEN = SUM_CNT + BEATS;
  localparam int DONE_CNT = CLAMP_CNT + BEATS;
  localparam int CNT_W = $clog2(PASS_LEN + 1);

  // Floor pass, one pass per trial bit, final pass
  localparam int FINAL_PASS = LEVEL_W + 1;
  localparam int LATENCY = 1 + FINAL_PASS * PASS_LEN + DONE_CNT;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [ALLOC_SUM_W-1:0] sum_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [4:0] pass_t;
  typedef logic [BEATS-1:0][LANES-1:0] present_rows_t;
  typedef logic [BEATS-1:0][LANES-1:0][7:0] weight_rows_t;
  typedef logic [BEATS-1:0][LANES-1:0][15:0] mw_rows_t;
  typedef logic [N-1:0][15:0] alloc_t;

  logic                            busy_r;
  pass_t                           pass_r;
  cnt_t                            cnt_r;
  logic          [      4:0]       bit_r;
  level_t                          level_r;
  level_t                          trial_r;
  sum_t                            acc_r;
  sum_t                            floor_sum_r;
  mw_rows_t                        alloc_r;

  present_rows_t                   present_rows;
  weight_rows_t                    weight_rows;
  mw_rows_t                        floor_rows;
  mw_rows_t                        ceil_rows;

  logic                            select_valid;
  logic                            clamp_valid;
  logic                            sum_first;
  logic                            pass_end;
  logic                            final_pass;
  row_t                            select_row;
  row_t                            clamp_row;

  logic          [LANES-1:0][ 7:0] weight_lane;
  logic          [LANES-1:0][15:0] scaled_r;
  logic          [LANES-1:0]       over_r;
  logic          [LANES-1:0][15:0] lane_alloc;
  logic          [LANES-1:0][15:0] lane_alloc_r;
  sum_t                            beat_sum;
  sum_t                            total;
  logic                            keep;
  level_t                          level_nxt;

  // View the per-domain inputs as aligned rows of lanes
  assign present_rows = present_rows_t'(i_present);
  assign weight_rows = weight_rows_t'(i_weight);
  assign floor_rows = mw_rows_t'(i_floor);
  assign ceil_rows = mw_rows_t'(i_ceil);

  // Step through the passes and their beats
  assign final_pass = (pass_r == pass_t'(FINAL_PASS));
  assign pass_end = busy_r && (cnt_r == cnt_t'(PASS_LEN - 1));
  assign o_done = busy_r && final_pass && (cnt_r == cnt_t'(DONE_CNT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      pass_r <= '0;
      cnt_r  <= '0;
    end else if (!busy_r) begin
      if (i_start) begin
        busy_r <= 1'b1;
        pass_r <= '0;
        cnt_r  <= '0;
      end
    end else if (o_done) begin
      busy_r <= 1'b0;
      cnt_r  <= '0;
    end else if (pass_end) begin
      pass_r <= pass_r + 1'b1;
      cnt_r  <= '0;
    end else begin
      cnt_r <= cnt_r + 1'b1;
    end
  end

  // Find the row of each stage
  assign select_valid = (cnt_r < cnt_t'(BEATS));
  assign clamp_valid = (cnt_r >= cnt_t'(CLAMP_CNT)) && (cnt_r < cnt_t'(CLAMP_CNT + BEATS));
  assign sum_first = (cnt_r == cnt_t'(SUM_CNT));

  // Force row 0 outside the beats so that no index leaves the arrays
  always_comb begin
    select_row = '0;
    clamp_row  = '0;
    if (BEATS > 1 && select_valid) begin
      select_row = row_t'(cnt_r);
    end
    if (BEATS > 1 && clamp_valid) begin
      clamp_row = row_t'(cnt_r - cnt_t'(CLAMP_CNT));
    end
  end

  // Pick the weight row
  if (BEATS > 1) begin : g_weight_row
    logic [LANES-1:0][7:0] weight_row_r;

    // The weight row has no reset, because a pass keeps its total only from the rows it selected
    always_ff @(posedge i_clk) begin
      weight_row_r <= weight_rows[select_row];
    end

    assign weight_lane = weight_row_r;
  end else begin : g_weight_wire
    assign weight_lane = weight_rows[0];
  end

  // Scale the trial level by each weight
  // Keep the low 16 bits and a flag for the bits above them, because every bound is a 16-bit
  // value. The products have no reset, because a pass keeps its total only from its own rows.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      level_t scaled;
      scaled = LEVEL_W'((PRODUCT_W'(trial_r) * PRODUCT_W'(weight_lane[i])) >> WEIGHT_SHIFT);
      scaled_r[i] <= scaled[15:0];
      over_r[i]   <= |scaled[LEVEL_W-1:16];
    end
  end

  // Clamp to the ceiling, then the floor
  // The three compares run side by side to keep the clamp, which follows the row select, one
  // compare deep.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [15:0] floor_mw;
      logic [15:0] ceil_mw;
      logic        below_ceil;
      logic        below_floor;
      logic        ceil_below_floor;
      floor_mw = floor_rows[clamp_row][i];
      ceil_mw = ceil_rows[clamp_row][i];
      below_ceil = !over_r[i] && (scaled_r[i] < ceil_mw);
      below_floor = !over_r[i] && (scaled_r[i] < floor_mw);
      ceil_below_floor = (ceil_mw < floor_mw);
      if (!present_rows[clamp_row][i]) begin
        lane_alloc[i] = '0;
      end else if (below_ceil ? below_floor : ceil_below_floor) begin
        lane_alloc[i] = floor_mw;
      end else if (below_ceil) begin
        lane_alloc[i] = scaled_r[i];
      end else begin
        lane_alloc[i] = ceil_mw;
      end
    end
  end

  // The clamped lanes have no reset, because the sum of a pass starts from its own first row
  always_ff @(posedge i_clk) begin
    lane_alloc_r <= lane_alloc;
  end

  // Write the final allocations one row a beat
  // They have no reset, because the final pass writes every row before o_done and the
  // allocator reads them only after o_done.
  always_ff @(posedge i_clk) begin
    if (busy_r && final_pass && clamp_valid) begin
      alloc_r[clamp_row] <= lane_alloc;
    end
  end

  // Sum the lanes
  lat_alloc_sum #(
      .N (LANES),
      .IW(16),
      .OW(ALLOC_SUM_W)
  ) u_sum (
      .i_clk (i_clk),
      .i_data(lane_alloc_r),
      .o_sum (beat_sum)
  );

  // Accumulate the beats and compare the pass total
  assign total = ((BEATS == 1 || sum_first) ? '0 : acc_r) + beat_sum;
  assign keep = (total <= sum_t'(i_budget));
  assign level_nxt = keep ? trial_r : level_r;

  // Reset the running sum although the first beat of each pass replaces it, because the
  // synthesized adder can carry an unknown power-up value past the first-beat select in a
  // gate-level simulation from X.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= total;
    end
  end

  // Keep or drop the trial bit at the end of each pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_r       <= '0;
      level_r     <= '0;
      trial_r     <= '0;
      floor_sum_r <= '0;
    end else if (!busy_r) begin
      if (i_start) begin
        level_r <= '0;
        trial_r <= '0;
      end
    end else if (pass_end) begin
      if (pass_r == '0) begin
        bit_r       <= 5'(LEVEL_W - 1);
        trial_r     <= level_t'(1) << (LEVEL_W - 1);
        floor_sum_r <= total;
      end else begin
        level_r <= level_nxt;
        if (bit_r == '0) begin
          trial_r <= level_nxt;
        end else begin
          bit_r   <= bit_r - 1'b1;
          trial_r <= level_nxt | (level_t'(1) << (bit_r - 1'b1));
        end
      end
    end
  end

  assign o_alloc = alloc_t'(alloc_r);
  assign o_floor_sum = floor_sum_r;

  // Reject lane counts that leave a partial row
  if (LANES < 1 || N % LANES != 0) begin : g_bad_lanes
    $error("lat_alloc_level: N must be a multiple of LANES");
  end

  if (ALLOC_SUM_W < 16 + $clog2(N)) begin : g_bad_width
    $error("lat_alloc_level: ALLOC_SUM_W cannot hold the sum of N allocations");
  end

  // Assertions
`ifndef SYNTHESIS
  // Sum the held allocations for the fit check
  function automatic sum_t alloc_total(logic [N-1:0][15:0] alloc);
    sum_t acc;
    acc = '0;
    for (int k = 0; k < N; k++) begin
      acc = acc + sum_t'(alloc[k]);
    end
    return acc;
  endfunction

  // Count the cycles since the last start
  int run_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_cycles_r <= 0;
    end else if (i_start) begin
      run_cycles_r <= 1;
    end else if (run_cycles_r != 0) begin
      run_cycles_r <= run_cycles_r + 1;
    end
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##LATENCY o_done);

  a_done_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> run_cycles_r == LATENCY);

  // Finish within the specified search cycles of the build
  a_done_in_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##[1:CYCLE_BUDGET] o_done);

  a_pass_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> pass_r <= pass_t'(FINAL_PASS) && cnt_r < cnt_t'(PASS_LEN));

  a_select_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && select_valid |-> int'(select_row) == int'(cnt_r) && int'(select_row) < BEATS);

  a_clamp_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && clamp_valid |-> int'(clamp_row) == int'(cnt_r) - CLAMP_CNT && int'(clamp_row) < BEATS);

  a_final_pass_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_end |-> !final_pass);

  a_trial_bit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> int'(bit_r) < LEVEL_W);

  a_level_below_trial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && pass_r != '0 && !final_pass |-> (trial_r & level_r) == level_r);

  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(busy_r && final_pass) |=> $stable(
      o_alloc
  ));

  a_floor_sum_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && pass_r != '0 |=> $stable(
      o_floor_sum
  ));

  a_alloc_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && (floor_sum_r <= sum_t'(i_budget)) |-> alloc_total(
      o_alloc
  ) <= sum_t'(i_budget));

  a_alloc_at_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && (floor_sum_r > sum_t'(i_budget)) |-> alloc_total(
      o_alloc
  ) == floor_sum_r);
`endif

endmodule
