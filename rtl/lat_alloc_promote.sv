// Allocator remainder promotion
module lat_alloc_promote
  import lat_alloc_pkg::*;
#(
    parameter int N = 16,
    parameter int INC_W = RAIL_COST_W,
    parameter int PTR_W = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Candidates and increments, sampled with i_start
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

  localparam int LEVELS = PTR_W;
  localparam int CNT_W = $clog2(LEVELS + 1);
  localparam logic [CNT_W-1:0] LAST = CNT_W'(LEVELS);

  typedef logic [PREFIX_W-1:0] prefix_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  logic                        busy_r;
  logic        [    CNT_W-1:0] cnt_r;
  logic                        done_r;
  logic                        enable_r;
  logic signed [ALLOC_SUM_W:0] remain_r;
  ptr_t                        ptr_r;
  logic        [        N-1:0] cand_r;
  prefix_t     [        N-1:0] acc_r;
  logic        [        N-1:0] promote_r;

  prefix_t     [        N-1:0] masked;
  prefix_t     [        N-1:0] rotated;
  logic        [        N-1:0] cand_rotated;
  prefix_t     [        N-1:0] addend;
  logic        [        N-1:0] fits;
  logic        [        N-1:0] fits_back;

  // Drop the increments of non-candidates
  always_comb begin
    for (int k = 0; k < N; k++) begin
      masked[k] = i_cand[k] ? prefix_t'(i_inc[k]) : '0;
    end
  end

  // Rotate so the pointer domain comes first
  always_comb begin
    rotated = masked;
    cand_rotated = i_cand;
    for (int s = 0; s < PTR_W; s++) begin
      if (i_ptr[s]) begin
        rotated = (rotated >> ((1 << s) * PREFIX_W)) | (rotated << ((N - (1 << s)) * PREFIX_W));
        cand_rotated = (cand_rotated >> (1 << s)) | (cand_rotated << (N - (1 << s)));
      end
    end
  end

  // Select the addend of the current prefix level
  always_comb begin
    for (int j = 0; j < N; j++) begin
      addend[j] = '0;
      for (int s = 0; s < LEVELS; s++) begin
        if (cnt_r == cnt_t'(s) && j >= (1 << s)) begin
          addend[j] = acc_r[j-(1<<s)];
        end
      end
    end
  end

  // Compare each prefix with the remainder and rotate back
  always_comb begin
    for (int j = 0; j < N; j++) begin
      fits[j] = enable_r && !remain_r[ALLOC_SUM_W] && cand_r[j]
          && (acc_r[j] <= prefix_t'(remain_r[ALLOC_SUM_W-1:0]));
    end
    fits_back = fits;
    for (int s = 0; s < PTR_W; s++) begin
      if (ptr_r[s]) begin
        fits_back = (fits_back << (1 << s)) | (fits_back >> (N - (1 << s)));
      end
    end
  end

  // Run one prefix level a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      cnt_r     <= '0;
      done_r    <= 1'b0;
      enable_r  <= 1'b0;
      remain_r  <= '0;
      ptr_r     <= '0;
      cand_r    <= '0;
      promote_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r   <= 1'b1;
        cnt_r    <= '0;
        enable_r <= i_enable;
        remain_r <= i_remain;
        ptr_r    <= i_ptr;
        cand_r   <= cand_rotated;
      end else if (busy_r) begin
        cnt_r <= cnt_r + 1'b1;
        if (cnt_r == LAST) begin
          busy_r    <= 1'b0;
          done_r    <= 1'b1;
          promote_r <= fits_back;
        end
      end
    end
  end

  // Accumulate the prefix sums
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      acc_r <= rotated;
    end else if (busy_r && cnt_r != LAST) begin
      for (int j = 0; j < N; j++) begin
        acc_r[j] <= acc_r[j] + addend[j];
      end
    end
  end

  assign o_done = done_r;
  assign o_promote = promote_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(LEVELS+2) o_done);
`endif

endmodule
