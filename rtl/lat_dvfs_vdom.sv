// DVFS voltage domain
module lat_dvfs_vdom
  import lat_pkg::*;
#(
    parameter int FPV      = 4,
    parameter int OFFSET_W = $bits(gb_step_t) + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings of this cycle
    input logic                    i_enable,
    input vf_entry_t [NPSTATE-1:0] i_vf,
    input pstate_t                 i_boot_pstate,
    input vf_entry_t               i_boot_entry,
    input logic      [       15:0] i_timeout,
    input logic      [       15:0] i_gap,
    input gb_step_t                i_gb_step,

    // Guardband offset of every level, level times GB_STEP
    input logic [GB_LEVELS-1:0][OFFSET_W-1:0] i_gb_offset,

    // Epoch position
    input logic         i_epoch_start,
    input epoch_cycle_t i_epoch_cycle,

    // Level target, loaded with the allocator targets
    input logic      i_target_valid,
    input gb_level_t i_gb_level,

    // Frequency domains on this regulator
    input  pstate_t [FPV-1:0] i_alloc_target,
    input  pstate_t [FPV-1:0] i_target,
    input  fcode_t  [FPV-1:0] i_fhb,
    input  logic    [FPV-1:0] i_fboot,
    output fcode_t            o_ceiling,
    output logic              o_normal,
    output logic              o_start,

    // Error clear and status
    input  logic i_err_clr,
    output logic o_err,
    output logic o_busy,
    output logic o_unexpected,

    // Regulator port, acknowledge already synchronized
    output logic   o_req,
    output vcode_t o_code,
    input  logic   i_ack,

    // Acknowledged index, level and epoch report
    output pstate_t   o_vidx,
    output gb_level_t o_vlevel,
    output vrep_t     o_vrep
);

  localparam epoch_span_t NO_CHANGE = epoch_span_t'(EPOCH_CYCLES);
  localparam epoch_cycle_t EPOCH_LAST = epoch_cycle_t'(EPOCH_CYCLES - 1);

  // Mode
  logic        boot_r;
  logic        known_r;
  logic        fresh;

  // Bounds and acknowledged state
  pstate_t     vlb_r;
  pstate_t     vidx_r;
  pstate_t     req_idx_r;
  gb_level_t   level_target_r;
  gb_level_t   req_level_r;
  gb_level_t   vlevel_r;
  vcode_t      vcode_acked_r;
  logic        ack_seen_r;
  logic        hold_r;
  fcode_t      pend_fcode_r;

  // Epoch report
  pstate_t     start_idx_r;
  pstate_t     vidx_prev_r;
  gb_level_t   start_level_r;
  gb_level_t   vlevel_prev_r;
  vcode_t      vcode_prev_r;
  vcode_t      vcode_now;
  logic        pair_moved;
  logic        changed_r;
  epoch_span_t change_at_r;
  vrep_t       vrep_r;

  // Voltage target
  pstate_t     load_max;
  pstate_t     vtarget_r;
  logic        loaded_r;
  pstate_t     vtarget;

  // Request choice
  vf_entry_t   zero_entry;
  vf_entry_t   vlb_entry;
  vf_entry_t   target_entry;
  vf_entry_t   want_entry;
  pstate_t     want_idx;
  gb_level_t   want_level;
  fcode_t      want_fcode;
  logic        boot_fits;
  logic        zero_fits;
  logic        vlb_fits;
  logic        target_fits;
  logic        fits;
  logic        want;
  logic        start;

  // Engine
  logic        hs_idle;
  logic        hs_busy;
  logic        hs_err;
  logic        hs_acked;

  assign fresh = !boot_r && !known_r;

  // Find the highest of the frequency domains' targets
  function automatic pstate_t highest(pstate_t [FPV-1:0] targets);
    highest = '0;
    for (int j = 0; j < FPV; j++) begin
      if (targets[j] > highest) begin
        highest = targets[j];
      end
    end
  endfunction

  // Take the highest allocator target at each load
  assign load_max = highest(i_alloc_target);

  // Use the boot P-state until the allocator speaks
  // Every PLL of the regulator loads its target in the same cycle, so the highest of their
  // targets is the loaded maximum, and the late boot P-state passes only one select.
  assign vtarget  = loaded_r ? vtarget_r : i_boot_pstate;

  // Check every frequency high bound against a frequency code
  function automatic logic all_fit(fcode_t [FPV-1:0] fhb, fcode_t fcode);
    all_fit = 1'b1;
    for (int j = 0; j < FPV; j++) begin
      if (fhb[j] > fcode) begin
        all_fit = 1'b0;
      end
    end
  endfunction

  // Look up the entry of every candidate index
  assign zero_entry   = i_vf[0];
  assign vlb_entry    = i_vf[vlb_r];
  assign target_entry = loaded_r ? i_vf[vtarget_r] : i_boot_entry;

  // Compare the boot, P0, low bound and target choices side by side to keep the start shallow
  assign boot_fits   = all_fit(i_fhb, i_boot_entry.fcode);
  assign zero_fits   = all_fit(i_fhb, zero_entry.fcode);
  assign vlb_fits    = all_fit(i_fhb, vlb_entry.fcode);
  assign target_fits = all_fit(i_fhb, target_entry.fcode);

  // Boot at P-state 0 while a PLL runs above the boot P-state's frequency
  always_comb begin
    if (boot_r) begin
      want_idx   = boot_fits ? i_boot_pstate : '0;
      want_entry = boot_fits ? i_boot_entry : zero_entry;
      fits       = boot_fits || zero_fits;
    end else if (fresh) begin
      want_idx   = vlb_r;
      want_entry = vlb_entry;
      fits       = vlb_fits;
    end else begin
      want_idx   = vtarget;
      want_entry = target_entry;
      fits       = target_fits;
    end
  end

  assign want_fcode = want_entry.fcode;

  // Repeat the level of the failed move in a recovery, otherwise take the level target
  assign want_level = fresh ? req_level_r : level_target_r;

  // Add the guardband to the table code and saturate
  logic   [8:0] code_sum;
  vcode_t       want_code;

  assign code_sum  = {1'b0, i_vf[want_idx].vcode} + 9'(i_gb_offset[want_level]);
  assign want_code = code_sum[8] ? '1 : code_sum[7:0];

  // Boot after every PLL, refresh after a clear, otherwise follow the target
  always_comb begin
    if (boot_r) begin
      want = !(|i_fboot);
    end else if (fresh) begin
      want = 1'b1;
    end else begin
      want = (vtarget != vidx_r) || (level_target_r != vlevel_r);
    end
  end

  assign start = i_enable && hs_idle && !hold_r && fits && want;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boot_r         <= 1'b1;
      known_r        <= 1'b0;
      vtarget_r      <= '0;
      loaded_r       <= 1'b0;
      vlb_r          <= '0;
      vidx_r         <= '0;
      req_idx_r      <= '0;
      level_target_r <= '0;
      req_level_r    <= '0;
      vlevel_r       <= '0;
      vcode_acked_r  <= '0;
      ack_seen_r     <= 1'b0;
      hold_r         <= 1'b0;
      pend_fcode_r   <= '1;
    end else begin
      // Load the voltage and level targets with the index targets
      if (i_target_valid) begin
        vtarget_r      <= load_max;
        loaded_r       <= 1'b1;
        level_target_r <= i_gb_level;
      end

      // Widen the low bound and fold the new frequency into the ceiling at a start
      if (start) begin
        req_idx_r    <= want_idx;
        req_level_r  <= want_level;
        pend_fcode_r <= (want_fcode < o_ceiling) ? want_fcode : o_ceiling;
        if (want_idx < vlb_r) begin
          vlb_r <= want_idx;
        end
      end

      // Tighten both at an acknowledge, fall back on an error
      // The pending code survives an error and a clear, because an abandoned move can leave
      // the regulator anywhere up to its code until a later acknowledge.
      if (hs_acked) begin
        vlb_r         <= req_idx_r;
        vidx_r        <= req_idx_r;
        vlevel_r      <= req_level_r;
        vcode_acked_r <= o_code;
        ack_seen_r    <= 1'b1;
        boot_r        <= 1'b0;
        known_r       <= 1'b1;
        pend_fcode_r  <= '1;
      end else if (hs_err) begin
        boot_r  <= 1'b0;
        known_r <= 1'b0;
      end

      // Hold the next start until the epoch of the change has ended, an
      // acknowledge in the last cycle takes effect in the next epoch and holds it
      if (hs_acked) begin
        hold_r <= 1'b1;
      end else if (i_epoch_cycle == EPOCH_LAST) begin
        hold_r <= 1'b0;
      end
    end
  end

  // Track the first change of the acknowledged pair in each epoch
  assign vcode_now  = ack_seen_r ? vcode_acked_r : i_vf[0].vcode;
  assign pair_moved = (vidx_r != vidx_prev_r) || (vlevel_r != vlevel_prev_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_idx_r   <= '0;
      vidx_prev_r   <= '0;
      start_level_r <= '0;
      vlevel_prev_r <= '0;
      vcode_prev_r  <= '0;
      changed_r     <= 1'b0;
      change_at_r   <= NO_CHANGE;
      vrep_r        <= '{
          old_idx: '0,
          new_idx: '0,
          old_level: '0,
          new_level: '0,
          n_old: NO_CHANGE,
          vcode: '0
      };
    end else begin
      vidx_prev_r   <= vidx_r;
      vlevel_prev_r <= vlevel_r;
      vcode_prev_r  <= vcode_now;
      if (i_epoch_start) begin
        vrep_r.old_idx   <= start_idx_r;
        vrep_r.new_idx   <= vidx_prev_r;
        vrep_r.n_old     <= changed_r ? change_at_r : NO_CHANGE;
        vrep_r.vcode     <= vcode_prev_r;
        vrep_r.old_level <= start_level_r;
        vrep_r.new_level <= vlevel_prev_r;
        start_idx_r      <= vidx_r;
        start_level_r    <= vlevel_r;
        changed_r        <= 1'b0;
      end else if (!changed_r && pair_moved) begin
        changed_r   <= 1'b1;
        change_at_r <= epoch_span_t'(i_epoch_cycle);
      end
    end
  end

  // Handshake engine
  lat_dvfs_hs #(
      .CODE_W ($bits(vcode_t)),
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
  assign o_ceiling = (pend_fcode_r < i_vf[vlb_r].fcode) ? pend_fcode_r : i_vf[vlb_r].fcode;
  assign o_normal  = known_r;
  assign o_start   = start;
  assign o_err     = hs_err;
  assign o_busy    = hs_busy;
  assign o_vidx    = vidx_r;
  assign o_vlevel  = vlevel_r;
  assign o_vrep    = vrep_r;

  // Assertions
`ifndef SYNTHESIS
  // Low bound never above the acknowledged index
  a_vlb_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vlb_r <= vidx_r);

  // Low bound never above the request in flight
  a_vlb_below_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vlb_r <= req_idx_r);

  // At most one change of the acknowledged pair per epoch
  a_one_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      changed_r && !i_epoch_start |-> !pair_moved);

  a_no_change_after_boundary_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_epoch_start && pair_moved |-> hold_r);

  // Ceiling never falls at an acknowledge, whatever the table
  a_ceiling_kept_at_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_acked ##1 $stable(i_vf) |-> o_ceiling >= $past(o_ceiling));

  // Ceiling never above the code of a start
  a_ceiling_below_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |=> o_ceiling <= $past(want_fcode));

  // Ceiling never rises at a start
  a_ceiling_kept_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start ##1 $stable(i_vf) |-> o_ceiling <= $past(o_ceiling));

  // Boot start as soon as the engine is idle once every PLL has left boot and fits P-state 0
  a_boot_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      boot_r && i_enable && hs_idle && !(|i_fboot) && zero_fits |-> start);

  // Compute a guardband code straight from GB_STEP
  function automatic vcode_t guard_code(vcode_t vcode, gb_level_t level, gb_step_t step);
    int sum;
    sum = int'(vcode) + int'(level) * int'(step);
    guard_code = (sum > 255) ? 8'hFF : vcode_t'(sum);
  endfunction

  // Regulator code is the table code of its move plus the move's guardband, saturated
  a_move_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req |-> o_code == guard_code(i_vf[req_idx_r].vcode, req_level_r, i_gb_step));

  // Voltage target is the highest target of the frequency domains
  a_vtarget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vtarget == highest(i_target));

  // Candidate entry and fit are those of the chosen index
  a_want_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (want_entry == i_vf[want_idx]) && (fits == all_fit(i_fhb, i_vf[want_idx].fcode)));

  // Boot request above P-state 0 only when every PLL fits it
  a_boot_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && boot_r |-> ((want_idx == i_boot_pstate) ? boot_fits : (want_idx == '0)));
`endif

  // Inductive invariants for the frequency proof
`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (vlb_r <= req_idx_r);
      assert (vlb_r <= vidx_r);
    end
  end
`endif

endmodule
