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

  localparam int PRODUCT_W = 2 * PRICE_W;

  // Select, multiply and store, one P-state a cycle
  localparam int STORE_CNT = 2;
  localparam int DONE_CNT = STORE_CNT + NPSTATE;
  localparam int CNT_W = $clog2(DONE_CNT + 1);
  localparam int LATENCY = 1 + DONE_CNT;

  typedef logic [CNT_W-1:0] cnt_t;

  logic                        busy_r;
  cnt_t                        cnt_r;
  logic                        select_valid;
  logic                        store_valid;
  pstate_t                     select_pstate;
  pstate_t                     store_pstate;

  price_t                      pcoef_r;
  price_t                      vsq_r;
  price_t                      product_r;
  price_t        [NPSTATE-1:0] price_r;
  domain_price_t [NPSTATE-1:0] triple_r;

  // Count the P-states through the pipeline
  assign o_done = busy_r && (cnt_r == cnt_t'(DONE_CNT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      cnt_r  <= '0;
    end else if (!busy_r) begin
      if (i_start) begin
        busy_r <= 1'b1;
        cnt_r  <= '0;
      end
    end else if (o_done) begin
      busy_r <= 1'b0;
      cnt_r  <= '0;
    end else begin
      cnt_r <= cnt_r + 1'b1;
    end
  end

  assign select_valid = (cnt_r < cnt_t'(NPSTATE));
  assign store_valid  = busy_r && (cnt_r >= cnt_t'(STORE_CNT)) && (cnt_r < cnt_t'(DONE_CNT));

  // Force P0 outside the stream so that no index leaves the tables
  always_comb begin
    select_pstate = '0;
    store_pstate  = '0;
    if (select_valid) begin
      select_pstate = pstate_t'(cnt_r);
    end
    if (store_valid) begin
      store_pstate = pstate_t'(cnt_r - cnt_t'(STORE_CNT));
    end
  end

  // Register the operands, then the product, on the shared multiplier
  // They have no reset, because a price is stored only from the third cycle of a run, when they
  // hold the run's own P-states.
  always_ff @(posedge i_clk) begin
    pcoef_r   <= i_pcoef[select_pstate];
    vsq_r     <= i_vsq[select_pstate];
    product_r <= PRICE_W'((PRODUCT_W'(pcoef_r) * PRODUCT_W'(vsq_r)) >> PRICE_W);
  end

  // Store the price and its triple
  // The tables have no reset, because a run stores every P-state by o_done and the allocator
  // reads them only after its level search.
  always_ff @(posedge i_clk) begin
    if (store_valid) begin
      price_r[store_pstate]  <= product_r;
      triple_r[store_pstate] <= domain_price_t'({product_r, 1'b0}) + domain_price_t'(product_r);
    end
  end

  // Form two and four cores by shifting
  always_comb begin
    for (int n = 0; n < NMAX; n++) begin
      for (int q = 0; q < NPSTATE; q++) begin
        case (n)
          0: o_price[n][q] = domain_price_t'(price_r[q]);
          1: o_price[n][q] = domain_price_t'({price_r[q], 1'b0});
          2: o_price[n][q] = triple_r[q];
          default: o_price[n][q] = domain_price_t'({price_r[q], 2'b00});
        endcase
      end
    end
  end

  if (NMAX < 1 || NMAX > 4) begin : g_bad_nmax
    $error("lat_alloc_ptab: NMAX must be 1 to 4");
  end

  // Assertions
`ifndef SYNTHESIS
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

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> cnt_r <= cnt_t'(DONE_CNT));

  a_store_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_valid |-> int'(store_pstate) == int'(cnt_r) - STORE_CNT && int'(store_pstate) < NPSTATE);

  a_price_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !store_valid |=> $stable(price_r));
`endif

endmodule
