// Allocator P-state price table
module lat_alloc_ptab
  import lat_pkg::*;
  import lat_alloc_pkg::*;
#(
    parameter int NMAX = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tables, held while the run is in progress
    input logic                            i_start,
    input logic [NPSTATE-1:0][PRICE_W-1:0] i_pcoef,
    input logic [NPSTATE-1:0][PRICE_W-1:0] i_vsq,

    // Price of n cores at P(q, q) in row n-1, held until the next start
    output logic                                  o_done,
    output domain_price_t [NMAX-1:0][NPSTATE-1:0] o_price
);

  localparam int NMUL = 4;
  localparam int ROUNDS = NPSTATE / NMUL;
  localparam int PRODUCT_W = 2 * PRICE_W;
  localparam int CNT_W = 3;
  localparam logic [CNT_W-1:0] SCALE_CNT = CNT_W'(ROUNDS);
  localparam logic [CNT_W-1:0] DONE_CNT = CNT_W'(ROUNDS + 1);

  logic                                     busy_r;
  logic          [  CNT_W-1:0]              cnt_r;
  price_t        [NPSTATE-1:0]              price_r;
  domain_price_t [   NMAX-1:0][NPSTATE-1:0] multiple_r;

  // Count the rounds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      cnt_r  <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      cnt_r  <= '0;
    end else if (busy_r) begin
      cnt_r <= cnt_r + 1'b1;
      if (cnt_r == DONE_CNT) begin
        busy_r <= 1'b0;
      end
    end
  end

  // Price four P-states a cycle on shared multipliers
  always_ff @(posedge i_clk) begin
    if (busy_r && cnt_r < SCALE_CNT) begin
      for (int j = 0; j < NMUL; j++) begin
        logic [3:0] q;
        q = {cnt_r[1:0], 2'(j)};
        price_r[q] <= PRICE_W'((PRODUCT_W'(i_pcoef[q]) * PRODUCT_W'(i_vsq[q])) >> PRICE_W);
      end
    end
  end

  // Scale by each possible core count
  always_ff @(posedge i_clk) begin
    if (busy_r && cnt_r == SCALE_CNT) begin
      for (int n = 0; n < NMAX; n++) begin
        for (int q = 0; q < NPSTATE; q++) begin
          multiple_r[n][q] <= domain_price_t'(price_r[q]) * domain_price_t'(n + 1);
        end
      end
    end
  end

  assign o_done  = busy_r && (cnt_r == DONE_CNT);
  assign o_price = multiple_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
`endif

endmodule
