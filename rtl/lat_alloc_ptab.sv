// Allocator P-state price table
module lat_alloc_ptab
  import lat_pkg::*;
  import lat_alloc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tables, held while the run is in progress
    input logic                            i_start,
    input logic [NPSTATE-1:0][PRICE_W-1:0] i_pcoef,
    input logic [NPSTATE-1:0][PRICE_W-1:0] i_vsq,
    input gb_vsq_tab_t                     i_gb_vsq,

    // Per-core price P(q, q) at every guardband level, held until the next start
    output logic                                 o_done,
    output price_t [GB_LEVELS-1:0][NPSTATE-1:0] o_price
);

  localparam int PRODUCT_W = 2 * PRICE_W;
  localparam int ENTRIES = GB_LEVELS * NPSTATE;
  localparam int PSTATE_W = $clog2(NPSTATE);

  // Select, multiply and store, one entry a cycle, level by level
  localparam int STORE_CNT = 2;
  localparam int DONE_CNT = STORE_CNT + ENTRIES;
  localparam int CNT_W = $clog2(DONE_CNT + 1);
  localparam int LATENCY = 1 + DONE_CNT;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [GB_LEVELS-1:0][NPSTATE-1:0][PRICE_W-1:0] vsq_levels_t;

  logic                                busy_r;
  cnt_t                                cnt_r;
  logic                                select_valid;
  logic                                store_valid;
  cnt_t                                store_entry;
  pstate_t                             select_pstate;
  gb_level_t                           select_level;
  pstate_t                             store_pstate;
  gb_level_t                           store_level;
  vsq_levels_t                         vsq_levels;

  price_t                              pcoef_r;
  price_t                              vsq_r;
  price_t                              product_r;
  price_t      [GB_LEVELS-1:0][NPSTATE-1:0] price_r;

  // Count the entries through the pipeline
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

  assign select_valid = (cnt_r < cnt_t'(ENTRIES));
  assign store_valid  = busy_r && (cnt_r >= cnt_t'(STORE_CNT)) && (cnt_r < cnt_t'(DONE_CNT));
  assign store_entry  = cnt_r - cnt_t'(STORE_CNT);

  // Force entry 0 outside the stream so that no index leaves the tables
  always_comb begin
    select_pstate = '0;
    select_level  = '0;
    store_pstate  = '0;
    store_level   = '0;
    if (select_valid) begin
      select_pstate = cnt_r[PSTATE_W-1:0];
      select_level  = gb_level_t'(cnt_r >> PSTATE_W);
    end
    if (store_valid) begin
      store_pstate = store_entry[PSTATE_W-1:0];
      store_level  = gb_level_t'(store_entry >> PSTATE_W);
    end
  end

  // Stack the level 0 voltage terms under those of the guardband levels
  assign vsq_levels = {i_gb_vsq, i_vsq};

  // Register the operands, then the product, on the shared multiplier
  // They have no reset, because a price is stored only from the third cycle of a run, when they
  // hold the run's own entries.
  always_ff @(posedge i_clk) begin
    pcoef_r   <= i_pcoef[select_pstate];
    vsq_r     <= vsq_levels[select_level][select_pstate];
    product_r <= PRICE_W'((PRODUCT_W'(pcoef_r) * PRODUCT_W'(vsq_r)) >> PRICE_W);
  end

  // Store the price
  // The table has no reset, because a run stores every entry by o_done and the allocator reads
  // it only after its level search.
  always_ff @(posedge i_clk) begin
    if (store_valid) begin
      price_r[store_level][store_pstate] <= product_r;
    end
  end

  assign o_price = price_r;

  if (ENTRIES != (GB_LEVELS << PSTATE_W)) begin : g_bad_entries
    $error("lat_alloc_ptab needs a power-of-two P-state count");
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
      store_valid |-> int'(store_level) * NPSTATE + int'(store_pstate) == int'(cnt_r) - STORE_CNT);

  a_price_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !store_valid |=> $stable(price_r));
`endif

endmodule
