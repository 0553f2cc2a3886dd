// Telemetry collection tree
module lat_tlm_tree
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Epoch position
    input epoch_cycle_t i_epoch_cycle,

    // Core beats
    input logic [NCORE-1:0]       i_tlm_valid,
    input logic [NCORE-1:0][31:0] i_tlm_data,
    input logic [NCORE-1:0]       i_core_pg,

    // Root and errors
    output tlm_beat_t             o_beat,
    output logic      [NCORE-1:0] o_missing,
    output logic      [NCORE-1:0] o_oos
);

  localparam int RADIX = 4;
  localparam int NODES1 = NCLUSTER;
  localparam int NODES2 = NGROUP;
  localparam int SLOT_W = $clog2(NSLOT);
  localparam int SLOT_LAST = TLM_SLOT_BASE + NSLOT - 1;
  localparam int ROOT_FIRST = TLM_SLOT_BASE + TLM_TREE_LATENCY;
  localparam int ROOT_LAST = SLOT_LAST + TLM_TREE_LATENCY;
  localparam int DATA_W = 32;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [5:0] core_id_t;
  typedef logic [3:0] cluster_id_t;

  // Beat held in a node register
  typedef struct packed {
    logic              live;
    logic              absent;
    logic [DATA_W-1:0] data;
  } node_beat_t;

  // Slot tag that travels beside the beats, one entry per register level
  typedef struct packed {
    logic  live;
    slot_t slot;
  } slot_tag_t;

  logic                              slot_live;
  slot_t                             slot;
  core_id_t                          owner;

  slot_tag_t  [TLM_TREE_LATENCY-1:0] tag_r;
  node_beat_t [          NODES1-1:0] s1a_r;
  node_beat_t [          NODES1-1:0] s1b_r;
  node_beat_t [          NODES2-1:0] s2a_r;
  node_beat_t [          NODES2-1:0] s2b_r;
  node_beat_t                        root_a_r;
  node_beat_t                        root_b_r;
  logic       [           NCORE-1:0] missing_r;
  logic       [           NCORE-1:0] oos_r;

  // Decode the slot of this cycle
  assign slot_live = (i_epoch_cycle >= epoch_cycle_t'(TLM_SLOT_BASE))
      && (i_epoch_cycle <= epoch_cycle_t'(SLOT_LAST));
  assign slot = slot_t'(i_epoch_cycle - epoch_cycle_t'(TLM_SLOT_BASE));
  assign owner = slot[SLOT_W-1:2];

  // Carry the slot tag down the six register levels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r[0].live <= slot_live;
      tag_r[0].slot <= slot_live ? slot : '0;
      for (int i = 1; i < TLM_TREE_LATENCY; i++) begin
        tag_r[i] <= tag_r[i-1];
      end
    end
  end

  // Flag missing and out-of-slot beats
  for (genvar c = 0; c < NCORE; c++) begin : g_core
    logic own_slot;

    assign own_slot = slot_live && (owner == core_id_t'(c));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        missing_r[c] <= 1'b0;
        oos_r[c]     <= 1'b0;
      end else begin
        missing_r[c] <= own_slot && !i_core_pg[c] && !i_tlm_valid[c];
        oos_r[c]     <= i_tlm_valid[c] && !own_slot;
      end
    end
  end

  // Stage 1, one node per cluster picks the core of the slot
  for (genvar k = 0; k < NODES1; k++) begin : g_stage1
    core_id_t   core;
    node_beat_t leaf;

    assign core = {cluster_id_t'(k), slot[3:2]};
    assign leaf.live = slot_live && (slot[7:4] == cluster_id_t'(k));
    assign leaf.absent = i_core_pg[core];
    assign leaf.data = (!i_core_pg[core] && i_tlm_valid[core]) ? i_tlm_data[core] : '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1a_r[k] <= '0;
        s1b_r[k] <= '0;
      end else begin
        s1a_r[k] <= leaf.live ? leaf : '0;
        s1b_r[k] <= s1a_r[k];
      end
    end
  end

  // Stage 2, one node per group picks the cluster of the slot
  for (genvar g = 0; g < NODES2; g++) begin : g_stage2
    localparam int FIRST = g * RADIX;
    logic [1:0] child;

    assign child = tag_r[1].slot[5:4];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s2a_r[g] <= '0;
        s2b_r[g] <= '0;
      end else begin
        s2a_r[g] <= s1b_r[FIRST+int'(child)];
        s2b_r[g] <= s2a_r[g];
      end
    end
  end

  // Root picks the group of the slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_a_r <= '0;
      root_b_r <= '0;
    end else begin
      root_a_r <= s2b_r[tag_r[3].slot[7:6]];
      root_b_r <= root_a_r;
    end
  end

  assign o_beat.valid = root_b_r.live;
  assign o_beat.slot = tag_r[TLM_TREE_LATENCY-1].slot;
  assign o_beat.absent = root_b_r.absent;
  assign o_beat.data = root_b_r.data;
  assign o_missing = missing_r;
  assign o_oos = oos_r;

  // Assertions
`ifndef SYNTHESIS
  a_epoch_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_epoch_cycle == $past(
      i_epoch_cycle
  ) + 1'b1);

  a_root_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat.valid |-> i_epoch_cycle >= epoch_cycle_t'(ROOT_FIRST)
      && i_epoch_cycle <= epoch_cycle_t'(ROOT_LAST));

  a_root_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat.valid |-> o_beat.slot == slot_t'(i_epoch_cycle - epoch_cycle_t'(ROOT_FIRST)));

  a_root_every_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_live |-> ##TLM_TREE_LATENCY o_beat.valid);

  a_root_tag_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat.valid == tag_r[TLM_TREE_LATENCY-1].live);

  a_root_idle_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_beat.valid |-> o_beat == '0);

  a_absent_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat.absent |-> o_beat.data == '0);

  a_error_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_missing & o_oos) == '0);
`endif

endmodule
