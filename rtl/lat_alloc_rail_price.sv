// Rail-voltage pricing of the cluster P-states
module lat_alloc_rail_price
  import lat_pkg::*;
  import lat_alloc_pkg::*;
(
    input logic i_clk,

    // Cluster P-states and present core counts
    input pstate_t [NCLUSTER-1:0]      i_pstate,
    input logic    [NCLUSTER-1:0][2:0] i_count,

    // P-state coefficients, and the voltage terms of each rail at its level
    input logic [NPSTATE-1:0][PRICE_W-1:0] i_pcoef,
    input logic [NRAIL-1:0][NPSTATE-1:0][PRICE_W-1:0] i_vsq,

    // Prices three cycles, rail costs four and the total five after the inputs
    output domain_price_t [NCLUSTER-1:0]                  o_price,
    output logic          [   NRAIL-1:0][RAIL_COST_W-1:0] o_cost,
    output alloc_sum_t                                    o_total
);

  localparam int PRODUCT_W = 2 * PRICE_W;
  localparam int PER_RAIL = NCLUSTER / NRAIL;

  typedef logic [RAIL_COST_W-1:0] rail_cost_t;

  pstate_t       [   NRAIL-1:0]      rail_pstate;
  price_t        [NCLUSTER-1:0]      coef_r;
  price_t        [   NRAIL-1:0]      volt_r;
  price_t        [NCLUSTER-1:0]      unit_r;
  logic          [NCLUSTER-1:0][2:0] count_d1_r;
  logic          [NCLUSTER-1:0][2:0] count_d2_r;
  domain_price_t [NCLUSTER-1:0]      price_r;
  rail_cost_t    [   NRAIL-1:0]      cost_r;
  alloc_sum_t                        total_r;

  // Find the highest P-state of the present clusters of each rail
  always_comb begin
    for (int g = 0; g < NRAIL; g++) begin
      logic [NPSTATE-1:0] used;
      for (int q = 0; q < NPSTATE; q++) begin
        logic [PER_RAIL-1:0] at_level;
        for (int i = 0; i < PER_RAIL; i++) begin
          at_level[i] = (i_count[g*PER_RAIL+i] != '0) && (i_pstate[g*PER_RAIL+i] == pstate_t'(q));
        end
        used[q] = |at_level;
      end
      rail_pstate[g] = highest_pstate(used);
    end
  end

  // Select the coefficient of each cluster and the voltage term of each rail
  // The pipeline has no reset. Its inputs are reset flops, so it holds known values five cycles
  // after reset, and the allocator takes a result only after holding its inputs for that depth.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NCLUSTER; k++) begin
      coef_r[k]     <= i_pcoef[i_pstate[k]];
      count_d1_r[k] <= i_count[k];
    end
    for (int g = 0; g < NRAIL; g++) begin
      volt_r[g] <= i_vsq[g][rail_pstate[g]];
    end
  end

  // Multiply to the per-core price, no reset
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NCLUSTER; k++) begin
      unit_r[k] <= PRICE_W'((PRODUCT_W'(coef_r[k]) * PRODUCT_W'(volt_r[k/PER_RAIL])) >> PRICE_W);
      count_d2_r[k] <= count_d1_r[k];
    end
  end

  // Scale by the present cores, no reset
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NCLUSTER; k++) begin
      price_r[k] <= domain_price_t'(unit_r[k]) * domain_price_t'(count_d2_r[k]);
    end
  end

  // Sum each rail, then the four rails, no reset
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NRAIL; g++) begin
      rail_cost_t acc;
      acc = '0;
      for (int i = 0; i < PER_RAIL; i++) begin
        acc = acc + rail_cost_t'(price_r[g*PER_RAIL+i]);
      end
      cost_r[g] <= acc;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_sum_t acc;
    acc = '0;
    for (int g = 0; g < NRAIL; g++) begin
      acc = acc + alloc_sum_t'(cost_r[g]);
    end
    total_r <= acc;
  end

  assign o_price = price_r;
  assign o_cost  = cost_r;
  assign o_total = total_r;

endmodule
