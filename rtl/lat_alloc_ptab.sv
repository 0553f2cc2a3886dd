// Allocator P-state price table
module lat_alloc_ptab
  import lat_pkg::*;
  import lat_alloc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tables and row levels, held while the run is in progress
    input logic                                     i_start,
    input logic        [  NPSTATE-1:0][PRICE_W-1:0] i_pcoef,
    input logic        [  NPSTATE-1:0][PRICE_W-1:0] i_vsq,
    input gb_vsq_tab_t                              i_gb_vsq,
    input gb_level_t   [GB_LEVELS-1:0]              i_row_level,

    // Step to the next row at the end of the next cycle, once the table is done
    input logic i_rotate,

    // Per-core price P(q, q) of every row, the front row first, held until the next start or step
    output logic                                o_done,
    output price_t [GB_LEVELS-1:0][NPSTATE-1:0] o_price
);

  localparam int PRODUCT_W = 2 * PRICE_W;
  localparam int ROWS = GB_LEVELS;
  localparam int ENTRIES = ROWS * NPSTATE;

  // Select, multiply and store, one entry a cycle, row by row
  localparam int STORE_CNT = 2;
  localparam int DONE_CNT = STORE_CNT + ENTRIES;
  localparam int CNT_W = $clog2(DONE_CNT + 1);
  localparam int LATENCY = 1 + DONE_CNT;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [GB_LEVELS-1:0][NPSTATE-1:0][PRICE_W-1:0] vsq_levels_t;

  logic                                     busy_r;
  cnt_t                                     cnt_r;
  logic                                     select_valid;
  vsq_levels_t                              vsq_levels;

  // One-hot stream position and row controls
  logic        [  NPSTATE-1:0]              pstate_sel_r;
  logic        [     ROWS-1:0]              row_sel_r;
  logic        [GB_LEVELS-1:0]              level_sel;
  logic        [  NPSTATE-1:0]              issue_r;
  logic        [  NPSTATE-1:0]              store_r;
  logic        [  NPSTATE-1:0]              back_step_r;
  logic        [  NPSTATE-1:0]              back_hold_r;
  logic                                     step_r;
  logic                                     hold_r;
  logic                                     step_next;

  price_t                                   pcoef_r;
  price_t                                   vsq_r;
  price_t                                   product_r;
  price_t      [     ROWS-1:0][NPSTATE-1:0] price_r;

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

  assign select_valid = busy_r && (cnt_r < cnt_t'(ENTRIES));

  // Walk the P-state and row of the selected entry as one-hot flops
  // One-hot selects turn every table read below into one AND-OR tree per bit, which takes about
  // a quarter of the cells of a multiplexer tree.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pstate_sel_r <= NPSTATE'(1);
      row_sel_r    <= ROWS'(1);
    end else if (!busy_r) begin
      pstate_sel_r <= NPSTATE'(1);
      row_sel_r    <= ROWS'(1);
    end else begin
      pstate_sel_r <= {pstate_sel_r[NPSTATE-2:0], pstate_sel_r[NPSTATE-1]};
      if (pstate_sel_r[NPSTATE-1]) begin
        row_sel_r <= {row_sel_r[ROWS-2:0], row_sel_r[ROWS-1]};
      end
    end
  end

  // Find the level of the selected row
  always_comb begin
    level_sel = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int level = 0; level < GB_LEVELS; level++) begin
        if (row_sel_r[r] && i_row_level[r] == gb_level_t'(level)) begin
          level_sel[level] = 1'b1;
        end
      end
    end
  end

  // Stack the level 0 voltage terms under those of the guardband levels
  assign vsq_levels = vsq_levels_t'({i_gb_vsq, i_vsq});

  // Register the operands, then the product, on the shared multiplier
  // They have no reset, because a price is stored only from the third cycle of a run, when they
  // hold the run's own entries.
  always_ff @(posedge i_clk) begin
    price_t pcoef;
    price_t vsq;
    pcoef = '0;
    vsq   = '0;
    for (int q = 0; q < NPSTATE; q++) begin
      pcoef = pcoef | (i_pcoef[q] & {PRICE_W{pstate_sel_r[q]}});
      for (int level = 0; level < GB_LEVELS; level++) begin
        vsq = vsq | (vsq_levels[level][q] & {PRICE_W{pstate_sel_r[q] && level_sel[level]}});
      end
    end
    pcoef_r   <= pcoef;
    vsq_r     <= vsq;
    product_r <= PRICE_W'((PRODUCT_W'(pcoef_r) * PRODUCT_W'(vsq_r)) >> PRICE_W);
  end

  // Plan the store and the row step of the next cycle
  // A new row starts in the back row, and the rows step towards the front as each later row
  // starts, so the first row computed ends at the front. A reader steps the rows after each row
  // it has used.
  assign step_next = (issue_r[0] && !row_sel_r[0]) || (!busy_r && i_rotate);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r     <= '0;
      store_r     <= '0;
      step_r      <= 1'b0;
      hold_r      <= 1'b1;
      back_step_r <= '0;
      back_hold_r <= '1;
    end else begin
      issue_r     <= pstate_sel_r & {NPSTATE{select_valid}};
      store_r     <= issue_r;
      step_r      <= step_next;
      hold_r      <= !step_next;
      back_step_r <= {NPSTATE{step_next}} & ~issue_r;
      back_hold_r <= ~({NPSTATE{step_next}} | issue_r);
    end
  end

  // Store into the back row and step the rows towards the front
  // Each entry takes one AND-OR gate, because its controls are one-hot flops. The table has no
  // reset, because a run stores every entry by o_done and the allocator reads it only after its
  // level search.
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < ROWS - 1; r++) begin
      for (int q = 0; q < NPSTATE; q++) begin
        price_r[r][q] <= (price_r[r+1][q] & {PRICE_W{step_r}})
            | (price_r[r][q] & {PRICE_W{hold_r}});
      end
    end
    for (int q = 0; q < NPSTATE; q++) begin
      price_r[ROWS-1][q] <= (product_r & {PRICE_W{store_r[q]}})
          | (price_r[0][q] & {PRICE_W{back_step_r[q]}})
          | (price_r[ROWS-1][q] & {PRICE_W{back_hold_r[q]}});
    end
  end

  assign o_price = price_r;

  if (ROWS < 2 || NPSTATE < 2) begin : g_bad_rows
    $error("lat_alloc_ptab needs two rows and two P-states at least");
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

  // Select the entry that the count names, and store it two cycles later
  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select_valid |-> pstate_sel_r == NPSTATE'(1'b1) << (int'(cnt_r) % NPSTATE)
      && row_sel_r == ROWS'(1'b1) << (int'(cnt_r) / NPSTATE));

  a_store_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      store_r
  ) && (store_r != '0) == (busy_r && cnt_r >= cnt_t'(STORE_CNT) && cnt_r < cnt_t'(DONE_CNT)));

  a_controls_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_r == !step_r && (store_r | back_step_r | back_hold_r) == '1
      && (store_r & back_step_r) == '0 && (store_r & back_hold_r) == '0
      && (back_step_r & back_hold_r) == '0);

  a_rotate_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rotate |-> !busy_r);

  a_price_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_r == '0 && !step_r |=> $stable(
      price_r
  ));
`endif

endmodule
