// Throttle tree proof wrapper
module fv_thr_tree
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free inputs of the tree
    input thr_lane_t                       i_thr_level,
    input logic                            i_epoch,
    input logic      [lat_cfg_pkg::NF-1:0] i_ps_req,
    input ps_cmd_t   [lat_cfg_pkg::NF-1:0] i_ps_cmd,

    // Requester whose wait is bounded, latched in the first cycle
    input logic [$clog2(lat_cfg_pkg::NF)-1:0] i_watch
);

  localparam int NREQ = lat_cfg_pkg::NF;
  localparam int REQ_W = $clog2(NREQ);
  localparam int DEPTH = 3;
  localparam logic [NREQ-1:0] ONE = NREQ'(1'b1);

  typedef logic [REQ_W-1:0] req_id_t;
  typedef logic [REQ_W+1:0] wait_t;

  // Command as it entered the tree
  typedef struct packed {
    logic    valid;
    ps_cmd_t cmd;
  } entry_t;

  logic       [ NREQ-1:0] ps_gnt;
  thr_level_t [NCORE-1:0] core_level;
  logic       [NCORE-1:0] core_level_update;
  pstate_t    [NCORE-1:0] core_pstate;
  logic       [NCORE-1:0] core_pstate_update;
  logic       [NCORE-1:0] core_epoch;

  lat_thr_tree #(
      .NREQ(NREQ)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_thr_level         (i_thr_level),
      .i_epoch             (i_epoch),
      .i_ps_req            (i_ps_req),
      .i_ps_cmd            (i_ps_cmd),
      .o_ps_gnt            (ps_gnt),
      .o_core_thr_level    (core_level),
      .o_core_thr_update   (core_level_update),
      .o_core_pstate       (core_pstate),
      .o_core_pstate_update(core_pstate_update),
      .o_core_epoch        (core_epoch)
  );

  // Start with reset, the only use of initial values here
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Latch the watched requester once
  req_id_t watch_r;

  always_ff @(posedge i_clk) begin
    if (first_r) watch_r <= i_watch;
  end

  // Record last cycle's requests for the hold rule
  logic               rst_q;
  ps_cmd_t [NREQ-1:0] cmd_q;
  logic    [NREQ-1:0] req_all_q;
  logic    [NREQ-1:0] gnt_all_q;

  always_ff @(posedge i_clk) begin
    rst_q     <= i_rst_n;
    req_all_q <= i_ps_req;
    gnt_all_q <= ps_gnt;
    cmd_q     <= i_ps_cmd;
  end


  // Requesters hold request and command until granted
  for (genvar r = 0; r < NREQ; r++) begin : g_hold
    always_comb begin
      if (!first_r && rst_q && i_rst_n && req_all_q[r] && !gnt_all_q[r]) begin
        assume (i_ps_req[r]);
        assume (i_ps_cmd[r] == cmd_q[r]);
      end
    end
  end

  // Select the granted command independently of the arbiter
  entry_t entered;

  always_comb begin
    entered = '0;
    for (int r = 0; r < NREQ; r++) begin
      if (ps_gnt[r]) begin
        entered.valid = 1'b1;
        entered.cmd   = i_ps_cmd[r];
      end
    end
  end

  // Keep three cycles of tree inputs
  entry_t    [DEPTH-1:0] cmd_hist;
  thr_lane_t [DEPTH-1:0] level_hist;
  logic      [DEPTH-1:0] epoch_hist;
  thr_lane_t             level_oldest_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_hist       <= '0;
      level_hist     <= '0;
      epoch_hist     <= '0;
      level_oldest_q <= '0;
    end else begin
      cmd_hist[0]   <= entered;
      level_hist[0] <= i_thr_level;
      for (int i = 1; i < DEPTH; i++) begin
        cmd_hist[i]   <= cmd_hist[i-1];
        level_hist[i] <= level_hist[i-1];
      end
      epoch_hist     <= {epoch_hist[DEPTH-2:0], i_epoch};
      level_oldest_q <= level_hist[DEPTH-1];
    end
  end

  // Count the cycles the watched request has waited
  wait_t wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || first_r) begin
      wait_r <= '0;
    end else if (i_ps_req[watch_r] && !ps_gnt[watch_r]) begin
      wait_r <= wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end
  end

  // Model the round-robin pointer from the grants seen
  req_id_t ptr_r;
  req_id_t gnt_id;
  req_id_t rr_id;
  logic    rr_any;

  always_comb begin
    gnt_id = '0;
    for (int r = 0; r < NREQ; r++) begin
      if (ps_gnt[r]) gnt_id = req_id_t'(r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (ps_gnt != '0) begin
      ptr_r <= gnt_id + 1'b1;
    end
  end

  // Find the first request at or after the pointer, by walking the ring
  always_comb begin
    rr_id  = '0;
    rr_any = 1'b0;
    for (int k = NREQ - 1; k >= 0; k--) begin
      if (i_ps_req[ptr_r+req_id_t'(k)]) begin
        rr_id  = ptr_r + req_id_t'(k);
        rr_any = 1'b1;
      end
    end
  end

  // Steps from the pointer to the watched requester, modulo NREQ
  req_id_t distance;

  assign distance = watch_r - ptr_r;

  // Pointer as the tree holds it, a mask of the requesters at or after it
  logic [NREQ-1:0] mask_from_ptr;

  assign mask_from_ptr = ~((ONE << ptr_r) - ONE);

  // Decode the cores a command addresses, by core number
  function automatic logic addressed(ps_cmd_t cmd, logic [5:0] core);
    addressed = (cmd.mode == PS_MODE_CORE && cmd.dest == core)
        || (cmd.mode == PS_MODE_CLUSTER && cmd.dest[5:2] == core[5:2])
        || (cmd.mode == PS_MODE_GROUP && cmd.group_mask[core[5:4]])
        || (cmd.mode == PS_MODE_BCAST);
  endfunction

  // Arbiter properties
  always_comb begin
    if (!first_r) begin
      assert ((ps_gnt & (ps_gnt - ONE)) == '0);
      assert ((ps_gnt & ~i_ps_req) == '0);
      assert (i_rst_n || ps_gnt == '0);
      assert (wait_r < wait_t'(NREQ));
      assert (!i_rst_n || ps_gnt == (rr_any ? ONE << rr_id : '0));
      // Inductive invariants, each waiting cycle moves the pointer closer
      assert (wait_r + wait_t'(distance) <= wait_t'(NREQ - 1));
      assert (u_dut.rr_mask_r == mask_from_ptr || (ptr_r == '0 && u_dut.rr_mask_r == '0));
    end
  end

  // Delivery at t+3 to exactly the addressed ports
  for (genvar c = 0; c < NCORE; c++) begin : g_port
    logic hit;
    logic level_changed;

    assign hit = cmd_hist[DEPTH-1].valid && addressed(cmd_hist[DEPTH-1].cmd, 6'(c));
    assign level_changed = level_hist[DEPTH-1][c/16] != level_oldest_q[c/16];

    always_comb begin
      if (!first_r) begin
        assert (core_pstate_update[c] == hit);
        assert (!hit || core_pstate[c] == cmd_hist[DEPTH-1].cmd.pstate);
        assert (core_level[c] == level_hist[DEPTH-1][c/16]);
        assert (core_level_update[c] == level_changed);
        assert (core_epoch[c] == epoch_hist[DEPTH-1]);
      end
    end
  end

endmodule
