// Frequency ceiling proof on one regulator with two PLLs
module lat_dvfs_freq_fv
  import lat_pkg::*;
#(
    parameter int FPV_FV = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Free settings, and table writes that carry a new set of frequency codes
    input logic                 i_enable,
    input logic                 i_vf_write,
    input fcode_t [NPSTATE-1:0] i_fcode,

    // Free epoch position and targets
    input logic                      i_epoch_start,
    input epoch_cycle_t              i_epoch_cycle,
    input logic                      i_target_valid,
    input pstate_t      [FPV_FV-1:0] i_target,

    // Free devices, clears and grants
    input logic              i_vreg_ack,
    input logic [FPV_FV-1:0] i_pll_ack,
    input logic              i_vreg_err_clr,
    input logic [FPV_FV-1:0] i_pll_err_clr,
    input logic [FPV_FV-1:0] i_ps_gnt
);

  logic init_r = 1'b0;
  logic rst_n;
  fcode_t [NPSTATE-1:0] fcode_r;
  vf_entry_t [NPSTATE-1:0] vf;

  // Table writes as the register block answers them
  logic any_err;
  logic vf_busy;
  logic vf_accept;
  logic vf_refused_err;
  logic [FPV_FV:0] err_prev_r;
  logic refused_r;
  logic cleared_r;

  // Regulator to PLL links
  fcode_t ceiling;
  logic vnormal;
  logic vstart;
  fcode_t [FPV_FV-1:0] fhb;
  logic [FPV_FV-1:0] fboot;
  pstate_t [FPV_FV-1:0] ftarget;

  // Ports
  logic vreg_req;
  vcode_t vreg_code;
  logic [FPV_FV-1:0] pll_req;
  fcode_t [FPV_FV-1:0] pll_code;
  logic [FPV_FV-1:0] ps_req;
  pstate_t [FPV_FV-1:0] ps_pstate;
  pstate_t vidx;
  vrep_t vrep;
  pstate_t [FPV_FV-1:0] fidx;
  logic vreg_err;
  logic [FPV_FV-1:0] pll_err;
  logic vbusy;
  logic vunexpected;
  logic [FPV_FV-1:0] fbusy;
  logic [FPV_FV-1:0] funexpected;

  // Locked codes seen at the ports, for the cover
  logic [FPV_FV-1:0] locked_r;
  fcode_t [FPV_FV-1:0] locked_code_r;

  // Force reset in the first cycle, free afterwards
  always_ff @(posedge i_clk) begin
    init_r <= 1'b1;
  end

  assign rst_n = init_r && i_rst_n;

  // Refuse a table write while enabled, busy or in error
  // This wrapper stands in for the register block, so it applies the DVFS_VF rule itself: a write
  // is taken only with the enable low, no domain busy and no regulator or PLL error flag set.
  assign any_err = vreg_err || (|pll_err);
  assign vf_busy = vbusy || (|fbusy);
  assign vf_accept = i_vf_write && !i_enable && !vf_busy && !any_err;
  assign vf_refused_err = i_vf_write && any_err;

  always_ff @(posedge i_clk) begin
    if (!init_r || vf_accept) begin
      fcode_r <= i_fcode;
    end
  end

  // Table with fixed voltage codes and the written frequency codes
  always_comb begin
    for (int q = 0; q < NPSTATE; q++) begin
      vf[q].vcode = vcode_t'(q * 8);
      vf[q].fcode = fcode_r[q];
    end
  end

  // Track an error, a refused write and the clear, for the cover
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      err_prev_r <= '0;
      refused_r  <= 1'b0;
      cleared_r  <= 1'b0;
    end else begin
      err_prev_r <= {vreg_err, pll_err};
      if (vf_refused_err) begin
        refused_r <= 1'b1;
      end
      if (refused_r && !any_err && (err_prev_r != '0)) begin
        cleared_r <= 1'b1;
      end
    end
  end

  lat_dvfs_vdom #(
      .FPV(FPV_FV)
  ) u_vdom (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_enable     (i_enable),
      .i_vf         (vf),
      .i_boot_pstate('0),
      .i_timeout    (16'd3),
      .i_gap        (16'd2),
      .i_epoch_start(i_epoch_start),
      .i_epoch_cycle(i_epoch_cycle),
      .i_target     (ftarget),
      .i_fhb        (fhb),
      .i_fboot      (fboot),
      .o_ceiling    (ceiling),
      .o_normal     (vnormal),
      .o_start      (vstart),
      .i_err_clr    (i_vreg_err_clr),
      .o_err        (vreg_err),
      .o_busy       (vbusy),
      .o_unexpected (vunexpected),
      .o_req        (vreg_req),
      .o_code       (vreg_code),
      .i_ack        (i_vreg_ack),
      .o_vidx       (vidx),
      .o_vrep       (vrep)
  );

  for (genvar f = 0; f < FPV_FV; f++) begin : g_fdom
    lat_dvfs_fdom u_fdom (
        .i_clk         (i_clk),
        .i_rst_n       (rst_n),
        .i_enable      (i_enable),
        .i_vf          (vf),
        .i_boot_pstate ('0),
        .i_timeout     (16'd2),
        .i_gap         (16'd2),
        .i_target_valid(i_target_valid),
        .i_target      (i_target[f]),
        .i_ceiling     (ceiling),
        .i_vnormal     (vnormal),
        .i_vstart      (vstart),
        .o_fhb         (fhb[f]),
        .o_boot        (fboot[f]),
        .o_target      (ftarget[f]),
        .i_err_clr     (i_pll_err_clr[f]),
        .o_err         (pll_err[f]),
        .o_busy        (fbusy[f]),
        .o_unexpected  (funexpected[f]),
        .o_req         (pll_req[f]),
        .o_code        (pll_code[f]),
        .i_ack         (i_pll_ack[f]),
        .o_fidx        (fidx[f]),
        .o_ps_req      (ps_req[f]),
        .o_ps_pstate   (ps_pstate[f]),
        .i_ps_gnt      (i_ps_gnt[f])
    );

    // Record the code of the last lock, whose bound the frequency domain asserts
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        locked_r[f]      <= 1'b0;
        locked_code_r[f] <= '0;
      end else if (pll_req[f] && i_pll_ack[f]) begin
        locked_r[f]      <= 1'b1;
        locked_code_r[f] <= pll_code[f];
      end
    end

    // A requested code is at most the ceiling
    a_request_ceiling :
    assert property (@(posedge i_clk) disable iff (!rst_n) !pll_req[f] || (pll_code[f] <= ceiling));

    // Tie the recorded lock to the domain's own record, for k-induction
    a_lock_record :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        (locked_r[f] == u_fdom.locked_once_r) && (locked_code_r[f] == u_fdom.locked_code_r));

    // A locked frequency fits the acknowledged voltage
    a_locked_fits :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        !(vnormal && locked_r[f]) || (locked_code_r[f] <= vf[vidx].fcode));

    // A raise above the lowest entry is reached
    c_raise :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        locked_r[f] && (locked_code_r[f] > vf[0].fcode) && (fidx[f] > 4'd1));

    // A lock follows an error, a refused table write and the clear
    c_lock_after_clear :
    cover property (@(posedge i_clk) disable iff (!rst_n) cleared_r && pll_req[f] && i_pll_ack[f]);
  end

  // A written table changes the frequency codes
  c_table_written :
  cover property (@(posedge i_clk) disable iff (!rst_n) vf_accept && (i_fcode != fcode_r));

  // Keep the held table in order, which k-induction needs as a fact
  always_comb begin
    if (init_r) begin
      for (int q = 1; q < NPSTATE; q++) begin
        assert (fcode_r[q-1] <= fcode_r[q]);
      end
    end
  end

  // Environment: frequency codes that do not decrease
  always_comb begin
    for (int q = 1; q < NPSTATE; q++) begin
      assume (i_fcode[q-1] <= i_fcode[q]);
    end
  end

  // Environment: software writes only a table that is safe for the bounds in force
  // A taken write keeps entry 0, which a PLL in boot mode may hold, and keeps the ceiling at or
  // above every PLL high bound, so the bounds stay valid under the new table.
  always_comb begin
    if (init_r && vf_accept) begin
      assume (i_fcode[0] == fcode_r[0]);
      for (int f = 0; f < FPV_FV; f++) begin
        assume (fhb[f] <= i_fcode[u_vdom.vlb_r]);
      end
    end
  end

endmodule
