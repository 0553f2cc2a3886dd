// DVFS frequency domain
module lat_dvfs_fdom
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings of this cycle
    input logic                    i_enable,
    input vf_entry_t [NPSTATE-1:0] i_vf,
    input pstate_t                 i_boot_pstate,
    input fcode_t                  i_boot_fcode,
    input logic      [       15:0] i_timeout,
    input logic      [       15:0] i_gap,

    // Allocator target
    input logic    i_target_valid,
    input pstate_t i_target,

    // Regulator of this domain
    input  fcode_t  i_ceiling,
    input  logic    i_vnormal,
    input  logic    i_vstart,
    output fcode_t  o_fhb,
    output logic    o_boot,
    output pstate_t o_target,

    // Error clear and status
    input  logic i_err_clr,
    output logic o_err,
    output logic o_busy,
    output logic o_unexpected,

    // PLL port, acknowledge already synchronized
    output logic   o_req,
    output fcode_t o_code,
    input  logic   i_ack,

    // Locked P-state and its command
    output pstate_t o_fidx,
    output logic    o_ps_req,
    output pstate_t o_ps_pstate,
    input  logic    i_ps_gnt
);

  // Target and mode
  pstate_t target_r;
  logic    target_loaded_r;
  pstate_t target;
  logic    boot_r;
  logic    known_r;
  logic    fresh;

  // Bounds and locked state
  fcode_t  fhb_r;
  fcode_t  fhb_nxt;
  pstate_t fidx_r;
  pstate_t req_idx_r;

  // P-state command
  logic    ps_req_r;
  pstate_t ps_pstate_r;

  // Request choice
  fcode_t  zero_code;
  fcode_t  target_code;
  pstate_t fresh_idx;
  fcode_t  fresh_code;
  logic    boot_ok;
  logic    zero_fits;
  logic    target_fits;
  logic    fresh_fits;
  logic    below;
  pstate_t want_idx;
  fcode_t  want_code;
  logic    fits;
  logic    want;
  logic    start;

  // Engine
  logic    hs_idle;
  logic    hs_busy;
  logic    hs_err;
  logic    hs_acked;

  // Use the boot P-state until the allocator speaks
  assign target      = target_loaded_r ? target_r : i_boot_pstate;
  assign fresh       = !boot_r && !known_r;

  // Look up the code of every candidate index
  // The boot P-state can be written in any cycle and arrives late, so the boot and target codes
  // are compared with the ceiling on their own and the mode only selects among the results. The
  // fresh lookup stays behind its index select, because a table select on the locked P-state
  // loads the flop that also drives the P-state command.
  assign zero_code   = i_vf[0].fcode;
  assign target_code = target_loaded_r ? i_vf[target_r].fcode : i_boot_fcode;
  assign below       = target < fidx_r;
  assign fresh_idx   = below ? target : fidx_r;
  assign fresh_code  = i_vf[fresh_idx].fcode;

  // Compare every candidate with the ceiling
  assign boot_ok     = i_boot_fcode <= i_ceiling;
  assign zero_fits   = zero_code <= i_ceiling;
  assign target_fits = target_code <= i_ceiling;
  assign fresh_fits  = fresh_code <= i_ceiling;

  // Choose the next request
  // Boot at P-state 0 while the boot P-state is above the ceiling, which at reset is vf[0].fcode.
  always_comb begin
    if (boot_r) begin
      want_idx  = boot_ok ? i_boot_pstate : '0;
      want_code = boot_ok ? i_boot_fcode : zero_code;
      fits      = boot_ok || zero_fits;
    end else if (fresh) begin
      want_idx  = fresh_idx;
      want_code = fresh_code;
      fits      = fresh_fits;
    end else begin
      want_idx  = target;
      want_code = target_code;
      fits      = target_fits;
    end
  end

  // Raise only with a known regulator, lower at once
  always_comb begin
    if (boot_r || fresh) begin
      want = fits;
    end else begin
      want = (target != fidx_r) && fits && (below || i_vnormal);
    end
  end

  assign start = i_enable && hs_idle && !ps_req_r && !i_vstart && want;

  // Widen the bound at a start, tighten it at a lock
  always_comb begin
    fhb_nxt = fhb_r;
    if (start && (want_code > fhb_r)) begin
      fhb_nxt = want_code;
    end
    if (hs_acked) begin
      fhb_nxt = o_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r        <= '0;
      target_loaded_r <= 1'b0;
      boot_r          <= 1'b1;
      known_r         <= 1'b0;
      fhb_r           <= '1;
      fidx_r          <= '0;
      req_idx_r       <= '0;
      ps_req_r        <= 1'b0;
      ps_pstate_r     <= '0;
    end else begin
      // Load the target
      if (i_target_valid) begin
        target_r        <= i_target;
        target_loaded_r <= 1'b1;
      end

      // Record the request
      fhb_r <= fhb_nxt;
      if (start) begin
        req_idx_r <= want_idx;
      end

      // Leave boot or fresh mode on a lock, fall back on an error
      if (hs_acked) begin
        fidx_r  <= req_idx_r;
        boot_r  <= 1'b0;
        known_r <= 1'b1;
      end else if (hs_err) begin
        boot_r  <= 1'b0;
        known_r <= 1'b0;
      end

      // Send the locked P-state, a new lock wins over a grant
      if (hs_acked) begin
        ps_req_r    <= 1'b1;
        ps_pstate_r <= req_idx_r;
      end else if (i_ps_gnt) begin
        ps_req_r <= 1'b0;
      end
    end
  end

  // Handshake engine
  lat_dvfs_hs #(
      .CODE_W ($bits(fcode_t)),
      .COUNT_W(16)
  ) u_hs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_timeout   (i_timeout),
      .i_gap       (i_gap),
      .i_start     (start),
      .i_code      (want_code),
      .i_err_clr   (i_err_clr),
      .o_idle      (hs_idle),
      .o_busy      (hs_busy),
      .o_err       (hs_err),
      .o_acked     (hs_acked),
      .o_unexpected(o_unexpected),
      .o_req       (o_req),
      .o_code      (o_code),
      .i_ack       (i_ack)
  );

  // Outputs
  assign o_fhb       = fhb_r;
  assign o_boot      = boot_r;
  assign o_target    = target;
  assign o_err       = hs_err;
  assign o_busy      = hs_busy || ps_req_r;
  assign o_fidx      = fidx_r;
  assign o_ps_req    = ps_req_r;
  assign o_ps_pstate = ps_pstate_r;

  // Assertions
`ifndef SYNTHESIS
  // Every start fits the ceiling, the boot start included
  a_start_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> want_code <= i_ceiling);

  // Request code is the table code of its index
  a_want_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (want_code == i_vf[want_idx].fcode) && (fits == (want_code <= i_ceiling)));

  // PLL code never above the ceiling
  a_code_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |-> o_code <= i_ceiling);

  // Boot below the boot P-state only at P-state 0 and only when the boot P-state does not fit
  a_boot_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && boot_r && (want_idx != i_boot_pstate)
      |-> (want_idx == '0) && (i_vf[i_boot_pstate].fcode > i_ceiling));

  // High bound covers the engine's code
  a_fhb_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_code <= fhb_r);

  // Table rewrites that void the ceiling rule
  // The register block may take a table that puts the ceiling below the held bound. The design
  // cannot keep the ceiling rule under it, so such a write suspends the ceiling checks until
  // the next lock.
  vf_entry_t [NPSTATE-1:0] vf_prev_r;
  logic                    vf_written;
  logic                    vf_unsafe;
  logic                    vf_unsafe_r;

  // Judge a write in the cycle it arrives
  assign vf_written = i_vf != vf_prev_r;
  assign vf_unsafe  = vf_unsafe_r || (vf_written && (fhb_r > i_ceiling));

  // Hold the verdict until a lock
  always_ff @(posedge i_clk) begin
    vf_prev_r <= i_vf;
    if (!i_rst_n || hs_acked) begin
      vf_unsafe_r <= 1'b0;
    end else begin
      vf_unsafe_r <= vf_unsafe;
    end
  end

  // Record a start since reset
  // The engine's code is not reset, so the code it holds after a reset is that of a move before
  // the reset, or unknown after power-up. The ceiling binds it again from the first start.
  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (start) begin
      started_r <= 1'b1;
    end
  end

  // Held code at or below the ceiling once started, whatever the order of the table
  a_code_ceiling_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && !vf_unsafe |-> o_code <= i_ceiling);

  // No request before the first start after reset
  a_req_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |-> started_r);

  // Locked frequency fits a known regulator
  a_locked_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      known_r && i_vnormal && !vf_unsafe |-> fhb_r <= i_ceiling);

  // P-state command held until granted
  a_ps_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ps_req && !i_ps_gnt |=> o_ps_req && $stable(
      o_ps_pstate
  ));
`endif

  // Inductive invariants for the frequency proof
`ifdef FORMAL
  logic   started_fv_r;
  logic   locked_once_r;
  fcode_t locked_code_r;

  // Record a start since reset and the code of the last lock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_fv_r  <= 1'b0;
      locked_once_r <= 1'b0;
      locked_code_r <= '0;
    end else begin
      if (start) begin
        started_fv_r <= 1'b1;
      end
      if (hs_acked) begin
        locked_once_r <= 1'b1;
        locked_code_r <= o_code;
      end
    end
  end

  // Bound the code by the ceiling from the first start after reset
  // The code is not reset, so until that start it may take any value, and the engine holds no
  // request that could raise it.
  always_comb begin
    if (i_rst_n) begin
      assert (o_code <= fhb_r);
      if (started_fv_r) begin
        assert (o_code <= i_ceiling);
      end else begin
        assert (!o_req && !u_hs.held_r);
      end
      if (locked_once_r) begin
        assert (fhb_r <= i_ceiling);
        assert (locked_code_r <= fhb_r);
        assert (locked_code_r <= i_ceiling);
      end else begin
        assert (!known_r);
        assert (fidx_r == '0);
      end
    end
  end
`endif

endmodule
