// Allocator P-state quantizer
module lat_alloc_quant
  import lat_pkg::*;
  import lat_alloc_pkg::*;
#(
    parameter int NMAX = 4,
    parameter int COUNT_W = $clog2(NMAX + 1)
) (
    input  logic          [       15:0]              i_alloc,
    input  logic          [COUNT_W-1:0]              i_count,
    input  domain_price_t [   NMAX-1:0][NPSTATE-1:0] i_price,
    output pstate_t                                  o_pstate
);

  typedef logic [COUNT_W-1:0] count_t;

  domain_price_t [NPSTATE-1:0] row;
  logic          [NPSTATE-1:0] fits;

  // Pick the price row of the present core count
  always_comb begin
    row = '0;
    for (int n = 1; n <= NMAX; n++) begin
      if (i_count == count_t'(n)) begin
        row = i_price[n-1];
      end
    end
  end

  // Compare every P-state at once
  always_comb begin
    for (int q = 0; q < NPSTATE; q++) begin
      fits[q] = (i_count != '0) && (row[q] <= domain_price_t'(i_alloc));
    end
  end

  // Take the highest P-state that fits
  assign o_pstate = highest_pstate(fits);

endmodule
