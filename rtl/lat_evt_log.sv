// Droop event log
module lat_evt_log
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Front end crossings, two cycles after the sample
    input logic      [NCLUSTER-1:0] i_cross,
    input drp_code_t [NCLUSTER-1:0] i_code,
    input timebase_t                i_time,

    // Register block
    input  logic                       i_pop,
    input  logic                       i_drop_clear,
    output drp_evt_t                   o_head,
    output evt_fill_t                  o_fill,
    output logic      [EVT_DROP_W-1:0] o_dropped,
    output logic                       o_overflow
);

  localparam int PTR_W = $clog2(EVT_LOG_DEPTH);
  localparam int RANK_W = $clog2(NCLUSTER) + 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [EVT_DROP_W-1:0] drop_t;

  // Input stage
  logic      [     NCLUSTER-1:0] cross_r;
  drp_code_t [     NCLUSTER-1:0] code_r;
  timebase_t                     time_r;

  // Placement of this cycle's crossings
  rank_t     [     NCLUSTER-1:0] rank;
  rank_t                         total;
  evt_fill_t                     free;
  logic      [     NCLUSTER-1:0] accept;
  evt_fill_t                     written;
  rank_t                         dropped;

  // Entry writes
  logic      [EVT_LOG_DEPTH-1:0][NCLUSTER-1:0] match;
  cluster_t  [EVT_LOG_DEPTH-1:0]               match_cluster;
  drp_code_t [EVT_LOG_DEPTH-1:0]               match_code;

  // Storage
  drp_evt_t  [EVT_LOG_DEPTH-1:0] entry_r;
  drp_evt_t  [EVT_LOG_DEPTH-1:0] entry_nxt;
  ptr_t                          head_r;
  ptr_t                          tail_r;
  evt_fill_t                     fill_r;
  evt_fill_t                     fill_nxt;
  drop_t                         drop_count_r;
  drop_t                         drop_count_nxt;

  // Register the crossings off the front end. This stage keeps the log
  // out of the droop path, which then sees one extra load per bit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cross_r <= '0;
      code_r  <= '0;
      time_r  <= '0;
    end else begin
      cross_r <= i_cross;
      code_r  <= i_code;
      time_r  <= i_time;
    end
  end

  // Rank each crossing among the lower clusters
  always_comb begin
    rank_t count;
    count = '0;
    for (int k = 0; k < NCLUSTER; k++) begin
      rank[k] = count;
      count   = count + rank_t'(cross_r[k]);
    end
    total = count;
  end

  // Keep the lowest clusters that fit the free space at the start of the cycle
  assign free = evt_fill_t'(EVT_LOG_DEPTH) - fill_r;

  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      accept[k] = cross_r[k] && (evt_fill_t'(rank[k]) < free);
    end
  end

  always_comb begin
    if (evt_fill_t'(total) > free) begin
      written = free;
      dropped = rank_t'(evt_fill_t'(total) - free);
    end else begin
      written = evt_fill_t'(total);
      dropped = '0;
    end
  end

  // Match each entry to the crossing ranked at its distance from the tail.
  // The distance comes straight from the tail flops, so only the rank and one
  // small compare sit on the path to the entry write enables.
  always_comb begin
    ptr_t distance;
    for (int e = 0; e < EVT_LOG_DEPTH; e++) begin
      distance = ptr_t'(e) - tail_r;
      for (int k = 0; k < NCLUSTER; k++) begin
        match[e][k] = accept[k] && (ptr_t'(rank[k]) == distance);
      end
    end
  end

  // Select cluster and code of the matching crossing
  always_comb begin
    for (int e = 0; e < EVT_LOG_DEPTH; e++) begin
      match_cluster[e] = '0;
      match_code[e]    = '0;
      for (int k = 0; k < NCLUSTER; k++) begin
        match_cluster[e] = match_cluster[e] | (cluster_t'(k) & {$bits(cluster_t){match[e][k]}});
        match_code[e]    = match_code[e] | (code_r[k] & {$bits(drp_code_t){match[e][k]}});
      end
    end
  end

  // Write the cycle's timestamp into every matched entry
  always_comb begin
    entry_nxt = entry_r;
    for (int e = 0; e < EVT_LOG_DEPTH; e++) begin
      if (match[e] != '0) begin
        entry_nxt[e] = '{stamp: time_r, cluster: match_cluster[e], code: match_code[e]};
      end
    end
  end

  // Count the held entries, a pop freeing its slot for the next cycle
  assign fill_nxt = fill_r + written - evt_fill_t'(i_pop);

  // Count the drops, after a clear in the same cycle. The clear settles late
  // in the cycle, so it selects the cycle's drops alone behind the adder and
  // its saturation instead of zeroing the adder input.
  always_comb begin
    logic [EVT_DROP_W:0] sum;
    drop_t               counted;
    sum            = {1'b0, drop_count_r} + (EVT_DROP_W + 1)'(dropped);
    counted        = sum[EVT_DROP_W] ? '1 : sum[EVT_DROP_W-1:0];
    drop_count_nxt = i_drop_clear ? drop_t'(dropped) : counted;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      tail_r       <= '0;
      fill_r       <= '0;
      drop_count_r <= '0;
    end else begin
      head_r       <= head_r + ptr_t'(i_pop);
      tail_r       <= tail_r + ptr_t'(written);
      fill_r       <= fill_nxt;
      drop_count_r <= drop_count_nxt;
    end
  end

  // Entries carry no control state, so they keep their contents through reset
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_head     = entry_r[head_r];
  assign o_fill     = fill_r;
  assign o_dropped  = drop_count_r;
  assign o_overflow = dropped != '0;

  // Reject a drop count narrower than the drops of one cycle
  if (RANK_W > EVT_DROP_W) begin : g_bad_drop_width
    $error("lat_evt_log: EVT_DROP_W cannot hold the drops of one cycle");
  end

  // Assertions
`ifndef SYNTHESIS
  // Model the counts from the crossings that reached the log a cycle ago
  localparam int DROP_MAX = (1 << EVT_DROP_W) - 1;

  int        crossings_r;
  int        fitted;
  int        drop_total;
  evt_fill_t fill_expect;
  drop_t     drop_expect;

  always_ff @(posedge i_clk) begin
    crossings_r <= i_rst_n ? $countones(i_cross) : 0;
  end

  always_comb begin
    fitted = EVT_LOG_DEPTH - int'(fill_r);
    if (crossings_r < fitted) fitted = crossings_r;
    fill_expect = evt_fill_t'(int'(fill_r) + fitted - int'(i_pop));
    drop_total  = (i_drop_clear ? 0 : int'(o_dropped)) + crossings_r - fitted;
    drop_expect = drop_t'((drop_total > DROP_MAX) ? DROP_MAX : drop_total);
  end

  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= evt_fill_t'(EVT_LOG_DEPTH));

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> fill_r != '0);

  a_drop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_overflow |-> fill_r + written == evt_fill_t'(EVT_LOG_DEPTH));

  a_fill_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_fill == $past(fill_expect));

  a_drop_count_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> o_dropped == $past(drop_expect));

  a_ring_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_t'(fill_r) == tail_r - head_r);

  a_drop_count_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_drop_clear |=> o_dropped >= $past(o_dropped));

  // Every held entry is older than the one behind it, or from the same cycle
  // and a lower cluster.
  for (genvar d = 0; d < EVT_LOG_DEPTH - 1; d++) begin : g_order_check
    a_order_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fill_r > evt_fill_t'(d + 1) |->
        {entry_r[head_r+ptr_t'(d)].stamp, entry_r[head_r+ptr_t'(d)].cluster}
        < {entry_r[head_r+ptr_t'(d+1)].stamp, entry_r[head_r+ptr_t'(d+1)].cluster});
  end

  // Accepted crossings have distinct ranks below the depth, so the AND-OR
  // select of cluster and code sees at most one match per entry.
  for (genvar e = 0; e < EVT_LOG_DEPTH; e++) begin : g_match_check
    a_one_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match[e]));
  end
`endif

endmodule
