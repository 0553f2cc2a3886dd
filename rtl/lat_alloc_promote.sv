// Allocator remainder promotion
module lat_alloc_promote
  import lat_alloc_pkg::*;
#(
    parameter int N = 16,
    parameter int LANES = 4,
    parameter int INC_W = RAIL_COST_W,
    parameter int PTR_W = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Remainder, enable and pointer sampled with i_start, candidates and
    // increments held from i_start to o_done
    input logic                                   i_start,
    input logic                                   i_enable,
    input logic        [        N-1:0]            i_cand,
    input logic        [        N-1:0][INC_W-1:0] i_inc,
    input logic signed [ALLOC_SUM_W:0]            i_remain,
    input logic        [    PTR_W-1:0]            i_ptr,

    // Promotion mask, held until the next start
    output logic         o_done,
    output logic [N-1:0] o_promote
);

  localparam int ROWS = N / LANES;
  localparam int BEATS = ROWS + 1;
  localparam int LEVELS = $clog2(LANES);
  localparam int STAGES = (LEVELS > 2) ? (LEVELS + 1) / 2 : 1;
  localparam int LATENCY = BEATS + STAGES + 1;

  localparam int LANE_W = (LANES > 1) ? LEVELS : 1;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int LANE_SUM_W = INC_W + LEVELS;
  localparam int SLACK_W = ((PREFIX_W > ALLOC_SUM_W) ? PREFIX_W : ALLOC_SUM_W) + 2;

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  if (LANES < 1 || (LANES & (LANES - 1)) != 0) begin : g_bad_lanes
    $error("lat_alloc_promote needs LANES to be a power of two, got %0d", LANES);
  end

  if (N % LANES != 0) begin : g_bad_rows
    $error("lat_alloc_promote needs N (%0d) to be a multiple of LANES (%0d)", N, LANES);
  end

  if (INC_W + $clog2(N) > PREFIX_W) begin : g_bad_prefix
    $error(
        "lat_alloc_promote needs PREFIX_W of at least %0d for the full prefix", INC_W + $clog2(N)
    );
  end

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef logic [LANE_SUM_W-1:0] lane_sum_t;
  typedef lane_sum_t [LANES-1:0] row_sum_t;
  typedef logic [SLACK_W-1:0] slack_t;
  typedef lane_mask_t [ROWS-1:0] mask_rows_t;
  typedef logic [ROWS-1:0][LANES-1:0][INC_W-1:0] inc_rows_t;

  // Add two Sklansky levels of the in-beat prefix, from level first
  function automatic row_sum_t add_levels(row_sum_t sums, int first);
    row_sum_t result;
    result = sums;
    for (int level = first; level < first + 2 && level < LEVELS; level++) begin
      for (int i = 0; i < LANES; i++) begin
        if ((i & (1 << level)) != 0) begin
          result[i] = result[i] + result[(i&~((1<<level)-1))-1];
        end
      end
    end
    return result;
  endfunction

  // Walk control
  logic                    busy_r;
  logic                    reading_r;
  logic       [BEAT_W-1:0] beat_r;
  row_t                    row_r;
  lane_t                   lane0_r;
  logic                    enable_r;
  slack_t                  slack_r;
  logic                    done_r;

  // Row view of the per-domain arrays
  mask_rows_t              cand_rows;
  inc_rows_t               inc_rows;
  mask_rows_t              promote_rows_r;

  // Read beat
  lane_mask_t              lane_on;
  lane_mask_t              lane_cand;
  row_sum_t                lane_inc;

  // Prefix stages
  logic       [STAGES-1:0] stage_valid_r;
  logic       [STAGES-1:0] stage_last_r;
  row_t       [STAGES-1:0] stage_row_r;
  lane_mask_t [STAGES-1:0] stage_on_r;
  lane_mask_t [STAGES-1:0] stage_cand_r;
  row_sum_t   [STAGES-1:0] stage_sum_r;

  // Compare beat
  logic                    tail_valid;
  logic                    tail_last;
  row_t                    tail_row;
  lane_mask_t              tail_on;
  lane_mask_t              tail_cand;
  row_sum_t                tail_sum;
  lane_mask_t              fits;
  slack_t                  slack_nxt;

  assign cand_rows = mask_rows_t'(i_cand);
  assign inc_rows  = inc_rows_t'(i_inc);

  // Step through the rows from the one holding the pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
      beat_r    <= '0;
      row_r     <= '0;
      lane0_r   <= '0;
      enable_r  <= 1'b0;
    end else if (i_start) begin
      reading_r <= 1'b1;
      beat_r    <= '0;
      row_r     <= row_t'(i_ptr >> LEVELS);
      lane0_r   <= (LANES > 1) ? lane_t'(i_ptr) : '0;
      enable_r  <= i_enable;
    end else if (reading_r) begin
      beat_r <= beat_r + 1'b1;
      row_r  <= (row_r == LAST_ROW) ? '0 : row_r + 1'b1;
      if (beat_r == LAST_BEAT) begin
        reading_r <= 1'b0;
      end
    end
  end

  // Mask the lanes before the pointer in the first beat and from it in the last
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (beat_r == '0) begin
        lane_on[i] = (lane_t'(i) >= lane0_r);
      end else if (beat_r == LAST_BEAT) begin
        lane_on[i] = (lane_t'(i) < lane0_r);
      end else begin
        lane_on[i] = 1'b1;
      end
      lane_cand[i] = lane_on[i] && cand_rows[row_r][i];
      lane_inc[i]  = lane_cand[i] ? lane_sum_t'(inc_rows[row_r][i]) : '0;
    end
  end

  // Run the in-beat prefix, two adder levels a stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_last_r  <= '0;
      stage_row_r   <= '0;
      stage_on_r    <= '0;
    end else begin
      stage_valid_r[0] <= reading_r;
      stage_last_r[0]  <= (beat_r == LAST_BEAT);
      stage_row_r[0]   <= row_r;
      stage_on_r[0]    <= lane_on;
      for (int s = 1; s < STAGES; s++) begin
        stage_valid_r[s] <= stage_valid_r[s-1];
        stage_last_r[s]  <= stage_last_r[s-1];
        stage_row_r[s]   <= stage_row_r[s-1];
        stage_on_r[s]    <= stage_on_r[s-1];
      end
    end
  end

  // Candidates and prefix sums have no reset, because they reach the slack and the flags only
  // under the stage valid.
  always_ff @(posedge i_clk) begin
    stage_cand_r[0] <= lane_cand;
    stage_sum_r[0]  <= add_levels(lane_inc, 0);
    for (int s = 1; s < STAGES; s++) begin
      stage_cand_r[s] <= stage_cand_r[s-1];
      stage_sum_r[s]  <= add_levels(stage_sum_r[s-1], 2 * s);
    end
  end

  assign tail_valid = stage_valid_r[STAGES-1];
  assign tail_last  = stage_last_r[STAGES-1];
  assign tail_row   = stage_row_r[STAGES-1];
  assign tail_on    = stage_on_r[STAGES-1];
  assign tail_cand  = stage_cand_r[STAGES-1];
  assign tail_sum   = stage_sum_r[STAGES-1];

  // Compare each lane prefix with what the earlier beats left of the remainder
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      fits[i] = enable_r && tail_cand[i] && !slack_r[SLACK_W-1]
          && (slack_t'(tail_sum[i]) <= slack_r);
    end
    slack_nxt = slack_r - slack_t'(tail_sum[LANES-1]);
  end

  // Carry the remainder from beat to beat and write the flags of the active lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      done_r         <= 1'b0;
      slack_r        <= '0;
      promote_rows_r <= '0;
    end else begin
      done_r <= tail_valid && tail_last;
      if (i_start) begin
        busy_r  <= 1'b1;
        slack_r <= slack_t'(i_remain);
      end else if (tail_valid) begin
        slack_r <= slack_nxt;
        if (tail_last) begin
          busy_r <= 1'b0;
        end
      end
      if (tail_valid) begin
        for (int i = 0; i < LANES; i++) begin
          if (tail_on[i]) begin
            promote_rows_r[tail_row][i] <= fits[i];
          end
        end
      end
    end
  end

  assign o_done    = done_r;
  assign o_promote = N'(promote_rows_r);

  // Assertions
`ifndef SYNTHESIS
  logic [N-1:0] written_r;
  row_t         first_row_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      first_row_r <= row_t'(i_ptr >> LEVELS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      written_r <= '0;
    end else if (tail_valid) begin
      for (int i = 0; i < LANES; i++) begin
        if (tail_on[i]) begin
          written_r[int'(tail_row)*LANES+i] <= 1'b1;
        end
      end
    end
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##LATENCY o_done);

  a_done_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> $past(i_start, LATENCY));

  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reading_r |-> beat_r <= LAST_BEAT);

  a_last_beat_first_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reading_r && beat_r == LAST_BEAT |-> row_r == first_row_r);

  a_rows_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reading_r |-> $stable({i_cand, i_inc}));

  a_lane_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_valid |-> (written_r[int'(tail_row)*LANES+:LANES] & tail_on) == '0);

  a_every_lane_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> &written_r);

  // The staged row and last flag of the final beat point back at the first row
  a_tail_last_first_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_valid && tail_last |-> tail_row == first_row_r);
`endif

endmodule
