// Throttle distribution tree
module lat_thr_tree
  import lat_pkg::*;
#(
    parameter int NREQ = lat_cfg_pkg::NF
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tree inputs
    input thr_lane_t i_thr_level,
    input logic      i_epoch,

    // P-state requesters
    input  logic    [NREQ-1:0] i_ps_req,
    input  ps_cmd_t [NREQ-1:0] i_ps_cmd,
    output logic    [NREQ-1:0] o_ps_gnt,

    // Core ports
    output thr_level_t [NCORE-1:0] o_core_thr_level,
    output logic       [NCORE-1:0] o_core_thr_update,
    output pstate_t    [NCORE-1:0] o_core_pstate,
    output logic       [NCORE-1:0] o_core_pstate_update,
    output logic       [NCORE-1:0] o_core_epoch
);

  localparam int RADIX = 4;
  localparam int TAG_W = 2;
  localparam int NODES1 = NGROUP;
  localparam int NODES2 = NCLUSTER;
  localparam int CMD_W = $bits(ps_cmd_t);

  typedef logic [TAG_W-1:0] tag_t;

  // P-state word below stage 1, routed on the two tags still unused
  typedef struct packed {
    logic               valid;
    logic               route2;
    logic               route3;
    logic [2*TAG_W-1:0] dest;
    pstate_t            pstate;
  } ps_node1_t;

  // P-state word below stage 2
  typedef struct packed {
    logic    valid;
    logic    route3;
    tag_t    dest;
    pstate_t pstate;
  } ps_node2_t;

  // Arbiter, the mask marks the requesters at or after the pointer
  logic       [  NREQ-1:0] rr_mask_r;
  logic       [  NREQ-1:0] rr_mask_nxt;
  logic       [  NREQ-1:0] req_masked;
  logic       [  NREQ-1:0] first_masked;
  logic       [  NREQ-1:0] first_any;
  logic       [  NREQ-1:0] gnt;
  logic                    gnt_any;
  logic       [ CMD_W-1:0] gnt_bits;

  // The request bit qualifies a command, so its valid field is never read
  /* verilator lint_off UNUSEDSIGNAL */
  ps_cmd_t                 gnt_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    gnt_route2;
  logic                    gnt_route3;

  // Tree registers
  thr_level_t [NODES1-1:0] s1_level_r;
  logic       [NODES1-1:0] s1_epoch_r;
  ps_node1_t  [NODES1-1:0] s1_ps_r;
  thr_level_t [NODES2-1:0] s2_level_r;
  logic       [NODES2-1:0] s2_epoch_r;
  ps_node2_t  [NODES2-1:0] s2_ps_r;
  thr_level_t [ NCORE-1:0] port_level_r;
  logic       [ NCORE-1:0] port_level_update_r;
  pstate_t    [ NCORE-1:0] port_pstate_r;
  logic       [ NCORE-1:0] port_pstate_update_r;
  logic       [ NCORE-1:0] port_epoch_r;

  // Mark the bits above the lowest set bit, by a log-depth prefix OR
  function automatic logic [NREQ-1:0] above(logic [NREQ-1:0] vec);
    logic [NREQ-1:0] marks;
    marks = vec << 1;
    for (int step = 1; step < NREQ; step = step * 2) begin
      marks = marks | (marks << step);
    end
    return marks;
  endfunction

  // Grant the first request at or after the pointer, else the first request
  assign req_masked = i_ps_req & rr_mask_r;
  assign first_masked = req_masked & ~above(req_masked);
  assign first_any = i_ps_req & ~above(i_ps_req);
  assign gnt = ((|req_masked) ? first_masked : first_any) & {NREQ{i_rst_n}};
  assign gnt_any = |gnt;

  // Move the pointer to one past the granted requester
  assign rr_mask_nxt = gnt_any ? above(gnt) : rr_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '1;
    end else begin
      rr_mask_r <= rr_mask_nxt;
    end
  end

  // Select the granted command
  always_comb begin
    gnt_bits = '0;
    for (int r = 0; r < NREQ; r++) begin
      gnt_bits |= CMD_W'(i_ps_cmd[r]) & {CMD_W{gnt[r]}};
    end
  end

  assign gnt_cmd = ps_cmd_t'(gnt_bits);

  assign gnt_route2 = gnt_cmd.mode inside {PS_MODE_CORE, PS_MODE_CLUSTER};
  assign gnt_route3 = gnt_cmd.mode == PS_MODE_CORE;
  assign o_ps_gnt = gnt;

  // Stage 1, one node per throttle group
  for (genvar g = 0; g < NODES1; g++) begin : g_stage1
    logic hit;

    // Match the group tag or the group mask
    assign hit = (gnt_route2 && (gnt_cmd.dest[5:4] == tag_t'(g)))
        || (gnt_cmd.mode == PS_MODE_GROUP && gnt_cmd.group_mask[g])
        || (gnt_cmd.mode == PS_MODE_BCAST);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_level_r[g] <= '0;
        s1_epoch_r[g] <= 1'b0;
        s1_ps_r[g]    <= '0;
      end else begin
        s1_level_r[g]     <= i_thr_level[g];
        s1_epoch_r[g]     <= i_epoch;
        s1_ps_r[g].valid  <= gnt_any & hit;
        s1_ps_r[g].route2 <= gnt_route2;
        s1_ps_r[g].route3 <= gnt_route3;
        s1_ps_r[g].dest   <= gnt_cmd.dest[3:0];
        s1_ps_r[g].pstate <= gnt_cmd.pstate;
      end
    end
  end

  // Stage 2, one node per cluster
  for (genvar k = 0; k < NODES2; k++) begin : g_stage2
    localparam int PARENT = k / RADIX;
    localparam tag_t TAG = tag_t'(k % RADIX);
    ps_node1_t parent;
    logic      hit;

    // Match the cluster tag unless the word broadcasts from here
    assign parent = s1_ps_r[PARENT];
    assign hit = !parent.route2 || (parent.dest[3:2] == TAG);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s2_level_r[k] <= '0;
        s2_epoch_r[k] <= 1'b0;
        s2_ps_r[k]    <= '0;
      end else begin
        s2_level_r[k]     <= s1_level_r[PARENT];
        s2_epoch_r[k]     <= s1_epoch_r[PARENT];
        s2_ps_r[k].valid  <= parent.valid & hit;
        s2_ps_r[k].route3 <= parent.route3;
        s2_ps_r[k].dest   <= parent.dest[1:0];
        s2_ps_r[k].pstate <= parent.pstate;
      end
    end
  end

  // Stage 3, the core port registers
  for (genvar c = 0; c < NCORE; c++) begin : g_stage3
    localparam int PARENT = c / RADIX;
    localparam tag_t TAG = tag_t'(c % RADIX);
    ps_node2_t parent;
    logic      hit;

    // Match the core tag unless the word broadcasts from here
    assign parent = s2_ps_r[PARENT];
    assign hit = !parent.route3 || (parent.dest == TAG);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_level_r[c]         <= '0;
        port_level_update_r[c]  <= 1'b0;
        port_pstate_r[c]        <= '0;
        port_pstate_update_r[c] <= 1'b0;
        port_epoch_r[c]         <= 1'b0;
      end else begin
        port_level_r[c]         <= s2_level_r[PARENT];
        port_level_update_r[c]  <= s2_level_r[PARENT] != port_level_r[c];
        port_pstate_update_r[c] <= parent.valid & hit;
        port_epoch_r[c]         <= s2_epoch_r[PARENT];
        if (parent.valid && hit) begin
          port_pstate_r[c] <= parent.pstate;
        end
      end
    end
  end

  assign o_core_thr_level = port_level_r;
  assign o_core_thr_update = port_level_update_r;
  assign o_core_pstate = port_pstate_r;
  assign o_core_pstate_update = port_pstate_update_r;
  assign o_core_epoch = port_epoch_r;

  // Assertions
`ifndef SYNTHESIS
  // Decode the cores a command addresses, by core number rather than by stage
  function automatic logic addressed(ps_mode_e mode, logic [5:0] dest, logic [3:0] mask,
                                     logic [5:0] core);
    addressed = (mode == PS_MODE_CORE && dest == core)
        || (mode == PS_MODE_CLUSTER && dest[5:2] == core[5:2])
        || (mode == PS_MODE_GROUP && mask[core[5:4]])
        || (mode == PS_MODE_BCAST);
  endfunction

  a_gnt_onehot :
  assert property (@(posedge i_clk) $onehot0(o_ps_gnt));

  a_gnt_to_requester :
  assert property (@(posedge i_clk) (o_ps_gnt & ~i_ps_req) == '0);

  a_gnt_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_ps_gnt == '0);

  for (genvar r = 0; r < NREQ; r++) begin : g_req_sva
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ps_req[r] && !o_ps_gnt[r] |=> i_ps_req[r] && $stable(
        i_ps_cmd[r]
    ));

    a_req_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ps_req[r] && !o_ps_gnt[r] |-> ##[1:NREQ-1] o_ps_gnt[r]);
  end

  for (genvar c = 0; c < NCORE; c++) begin : g_port_sva
    a_level_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> o_core_thr_update[c] == (o_core_thr_level[c] != $past(
        o_core_thr_level[c]
    )));

    a_level_follows_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        1'b1 |-> ##3 o_core_thr_level[c] == $past(
        i_thr_level[c/(NCORE/NGROUP)], 3
    ));

    a_epoch_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |-> ##3 o_core_epoch[c] == $past(
        i_epoch, 3
    ));

    a_pstate_lands :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_any && addressed(
        gnt_cmd.mode, gnt_cmd.dest, gnt_cmd.group_mask, 6'(c)
    ) |-> ##3 o_core_pstate_update[c] && o_core_pstate[c] == $past(
        gnt_cmd.pstate, 3
    ));

    a_pstate_elsewhere :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gnt_any && addressed(
        gnt_cmd.mode, gnt_cmd.dest, gnt_cmd.group_mask, 6'(c)
    )) |-> ##3 !o_core_pstate_update[c]);

    a_pstate_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && !o_core_pstate_update[c] |-> $stable(
        o_core_pstate[c]
    ));
  end
`endif

endmodule
