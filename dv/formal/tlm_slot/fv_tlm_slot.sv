// Telemetry slot proof wrapper
module fv_tlm_slot
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free core inputs
    input logic [NCORE-1:0]       i_tlm_valid,
    input logic [NCORE-1:0][31:0] i_tlm_data,
    input logic [NCORE-1:0]       i_core_pg,

    // Slot whose delivery is counted, latched in the first cycle
    input logic [7:0] i_watch
);

  localparam int SLOT_LAST = TLM_SLOT_BASE + NSLOT - 1;
  localparam int ROOT_FIRST = TLM_SLOT_BASE + TLM_TREE_LATENCY;

  typedef logic [7:0] slot_t;
  typedef logic [3:0] cluster_id_t;
  typedef logic [1:0] group_id_t;
  typedef logic [5:0] core_id_t;

  // Full-length epoch counter, reset with the tree as the timebase is
  epoch_cycle_t epoch_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_cycle_r <= '0;
    end else begin
      epoch_cycle_r <= epoch_cycle_r + 1'b1;
    end
  end

  tlm_beat_t             beat;
  logic      [NCORE-1:0] missing;
  logic      [NCORE-1:0] oos;

  lat_tlm_tree u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_epoch_cycle(epoch_cycle_r),
      .i_tlm_valid  (i_tlm_valid),
      .i_tlm_data   (i_tlm_data),
      .i_core_pg    (i_core_pg),
      .o_beat       (beat),
      .o_missing    (missing),
      .o_oos        (oos)
  );

  // Start with reset, the only use of initial values here
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Latch the watched slot once
  slot_t watch_r;

  always_ff @(posedge i_clk) begin
    if (first_r) watch_r <= i_watch;
  end

  // Capture what the owner of the watched slot presents in its slot cycle
  core_id_t        owner;
  logic            leaf_cycle;
  logic            exp_absent_r;
  logic     [31:0] exp_data_r;

  assign owner = watch_r[7:2];
  assign leaf_cycle = epoch_cycle_r == epoch_cycle_t'(TLM_SLOT_BASE) + epoch_cycle_t'(watch_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_absent_r <= 1'b0;
      exp_data_r   <= '0;
    end else if (leaf_cycle) begin
      exp_absent_r <= i_core_pg[owner];
      exp_data_r   <= (!i_core_pg[owner] && i_tlm_valid[owner]) ? i_tlm_data[owner] : '0;
    end
  end

  // Expect the error pulses of every core one cycle after their cause
  logic [NCORE-1:0] exp_missing_r;
  logic [NCORE-1:0] exp_oos_r;

  for (genvar c = 0; c < NCORE; c++) begin : g_flags
    logic own;

    assign own = epoch_cycle_r >= epoch_cycle_t'(TLM_SLOT_BASE + 4 * c)
        && epoch_cycle_r <= epoch_cycle_t'(TLM_SLOT_BASE + 4 * c + 3);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        exp_missing_r[c] <= 1'b0;
        exp_oos_r[c]     <= 1'b0;
      end else begin
        exp_missing_r[c] <= own && !i_core_pg[c] && !i_tlm_valid[c];
        exp_oos_r[c]     <= i_tlm_valid[c] && !own;
      end
    end
  end

  // Count deliveries of the watched slot and track the order of all slots
  logic        hit;
  logic  [1:0] count_r;
  logic        seen_r;
  slot_t       last_slot_r;
  logic        epoch_last;

  assign hit = beat.valid && beat.slot == watch_r;
  assign epoch_last = epoch_cycle_r == epoch_cycle_t'(EPOCH_CYCLES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || epoch_last) begin
      count_r     <= '0;
      seen_r      <= 1'b0;
      last_slot_r <= '0;
    end else begin
      if (hit && count_r != 2'd3) count_r <= count_r + 1'b1;
      if (beat.valid) begin
        seen_r      <= 1'b1;
        last_slot_r <= beat.slot;
      end
    end
  end

  // Exactly once per epoch, in order, with the data of its slot cycle
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (!epoch_last || (count_r + 2'(hit)) == 2'd1);
      assert (!(beat.valid && seen_r) || beat.slot > last_slot_r);
      assert (!hit || (beat.absent == exp_absent_r && beat.data == exp_data_r));
      assert (!beat.valid || epoch_cycle_r == epoch_cycle_t'(ROOT_FIRST) + epoch_cycle_t'(beat.slot));
      assert (beat.valid || beat == '0);
      assert (missing == exp_missing_r);
      assert (oos == exp_oos_r);
    end
  end

  // Invariants that make the schedule inductive
  localparam int LEVELS = TLM_TREE_LATENCY;

  epoch_cycle_t hit_cycle;
  logic [LEVELS-1:0] level_live;
  slot_t [LEVELS-1:0] level_slot;
  logic [LEVELS-1:0] level_watch;
  logic [LEVELS-1:0][33:0] level_beat;
  logic [LEVELS-1:0] level_others_idle;

  assign hit_cycle = epoch_cycle_t'(ROOT_FIRST) + epoch_cycle_t'(watch_r);

  // Expected slot tag at each register level, from the epoch counter
  for (genvar i = 0; i < LEVELS; i++) begin : g_level
    epoch_cycle_t leaf;

    assign leaf = epoch_cycle_r - epoch_cycle_t'(i + 1);
    assign level_live[i] = leaf >= epoch_cycle_t'(TLM_SLOT_BASE)
        && leaf <= epoch_cycle_t'(SLOT_LAST);
    assign level_slot[i] = level_live[i] ? slot_t'(leaf - epoch_cycle_t'(TLM_SLOT_BASE)) : '0;
    assign level_watch[i] = level_live[i] && level_slot[i] == watch_r;
  end

  // Node of each level that holds the beat of its slot
  always_comb begin
    level_beat[0] = u_dut.s1a_r[level_slot[0][7:4]];
    level_beat[1] = u_dut.s1b_r[level_slot[1][7:4]];
    level_beat[2] = u_dut.s2a_r[level_slot[2][7:6]];
    level_beat[3] = u_dut.s2b_r[level_slot[3][7:6]];
    level_beat[4] = u_dut.root_a_r;
    level_beat[5] = u_dut.root_b_r;
    for (int i = 0; i < LEVELS; i++) level_others_idle[i] = 1'b1;
    for (int k = 0; k < NCLUSTER; k++) begin
      if (!(level_live[0] && level_slot[0][7:4] == cluster_id_t'(k)) && u_dut.s1a_r[k] != '0)
        level_others_idle[0] = 1'b0;
      if (!(level_live[1] && level_slot[1][7:4] == cluster_id_t'(k)) && u_dut.s1b_r[k] != '0)
        level_others_idle[1] = 1'b0;
    end
    for (int g = 0; g < NGROUP; g++) begin
      if (!(level_live[2] && level_slot[2][7:6] == group_id_t'(g)) && u_dut.s2a_r[g] != '0)
        level_others_idle[2] = 1'b0;
      if (!(level_live[3] && level_slot[3][7:6] == group_id_t'(g)) && u_dut.s2b_r[g] != '0)
        level_others_idle[3] = 1'b0;
    end
  end

  always_comb begin
    if (!first_r) begin
      assert (count_r == 2'(epoch_cycle_r > hit_cycle));
      assert (seen_r == (epoch_cycle_r > epoch_cycle_t'(ROOT_FIRST)));
      assert (!seen_r || last_slot_r == ((epoch_cycle_r > epoch_cycle_t'(ROOT_FIRST + NSLOT))
          ? slot_t'(NSLOT - 1) : slot_t'(epoch_cycle_r - epoch_cycle_t'(ROOT_FIRST + 1))));
      for (int i = 0; i < LEVELS; i++) begin
        assert (u_dut.tag_r[i].live == level_live[i]);
        assert (u_dut.tag_r[i].slot == level_slot[i]);
        assert (level_beat[i][33] == level_live[i]);
        assert (level_others_idle[i]);
        assert (!level_watch[i] || level_beat[i] == {1'b1, exp_absent_r, exp_data_r});
      end
    end
  end

endmodule
