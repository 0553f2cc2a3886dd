// Frequency ceiling proof on the DVFS sequencer
module lat_dvfs_freq_fv
  import lat_pkg::*;
#(
    parameter int NVD_FV     = 1,
    parameter int FPV_FV     = 2,
    parameter int PS_MODE_FV = int'(PS_MODE_CLUSTER),
    parameter bit ERR_REFUSE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Free settings, and table writes that carry a new set of frequency codes
    input logic                 i_enable,
    input logic                 i_vf_write,
    input fcode_t [NPSTATE-1:0] i_fcode,
    input logic                 i_boot_write,
    input pstate_t              i_boot_pstate,

    // Free epoch position and targets
    input logic                                i_epoch_start,
    input epoch_cycle_t                        i_epoch_cycle,
    input logic                                i_target_valid,
    input pstate_t      [NVD_FV*FPV_FV-1:0]    i_target,

    // Free guardband levels, and GB_STEP held while enabled or busy
    input gb_level_t [NVD_FV-1:0] i_gb_level,
    input gb_step_t               i_gb_step,

    // Free devices, clears and grants
    input logic [       NVD_FV-1:0] i_vreg_ack,
    input logic [NVD_FV*FPV_FV-1:0] i_pll_ack,
    input logic [       NVD_FV-1:0] i_vreg_err_clr,
    input logic [NVD_FV*FPV_FV-1:0] i_pll_err_clr,
    input logic [NVD_FV*FPV_FV-1:0] i_ps_gnt
);

  localparam int NFD = NVD_FV * FPV_FV;
  localparam logic [2:0] HS_IDLE = 3'd2;
  localparam logic [2:0] HS_ERR = 3'd5;

  logic init_r = 1'b0;
  logic rst_n;
  fcode_t [NPSTATE-1:0] fcode_r;
  pstate_t boot_pstate_r;
  gb_step_t gb_step_r;
  dvfs_cfg_t cfg;

  // Table writes as the register block answers them
  logic any_err;
  logic vf_accept;
  logic vf_refused_err;
  logic [NVD_FV+NFD-1:0] err_prev_r;
  logic refused_r;
  logic cleared_r;
  logic written_in_err_r;

  // Sequencer ports
  logic    [NVD_FV-1:0] vreg_req;
  vcode_t  [NVD_FV-1:0] vreg_code;
  logic    [   NFD-1:0] pll_req;
  fcode_t  [   NFD-1:0] pll_code;
  logic    [   NFD-1:0] ps_req;
  ps_cmd_t [   NFD-1:0] ps_cmd;
  vrep_t   [NVD_FV-1:0] vrep;
  pstate_t [NVD_FV-1:0] vidx;
  pstate_t [   NFD-1:0] fidx;
  logic    [NVD_FV-1:0] vreg_err;
  logic    [   NFD-1:0] pll_err;
  logic                 busy;
  logic                 ack_unexpected;

  // Regulator modes, lowest possible voltages and locked codes seen at the ports
  logic    [NVD_FV-1:0] normal_r;
  pstate_t [NVD_FV-1:0] vlow_r;
  pstate_t [NVD_FV-1:0] vlow;
  pstate_t [NVD_FV-1:0] code_idx;
  logic   [   NFD-1:0] locked_r;
  fcode_t [   NFD-1:0] locked_code_r;

  // Force reset in the first cycle, free afterwards
  always_ff @(posedge i_clk) begin
    init_r <= 1'b1;
  end

  assign rst_n = init_r && i_rst_n;

  // Refuse a table write while enabled, busy or in error
  // This wrapper stands in for the register block, so it applies the DVFS_VF rule itself. Clearing
  // ERR_REFUSE drops the domain error term, to see whether the property rests on it.
  assign any_err = (|vreg_err) || (|pll_err);
  assign vf_accept = i_vf_write && !i_enable && !busy && !(ERR_REFUSE && any_err);
  assign vf_refused_err = i_vf_write && any_err;

  always_ff @(posedge i_clk) begin
    if (!init_r || vf_accept) begin
      fcode_r <= i_fcode;
    end
  end

  // Reset the boot P-state to 0 and take any value written after that
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      boot_pstate_r <= '0;
    end else if (i_boot_write) begin
      boot_pstate_r <= i_boot_pstate;
    end
  end

  // Build the settings from fixed voltage codes and the written frequency codes
  always_comb begin
    cfg              = '0;
    cfg.enable       = i_enable;
    cfg.boot_pstate  = boot_pstate_r;
    cfg.vreg_timeout = 16'd3;
    cfg.pll_timeout  = 16'd2;
    cfg.req_gap      = 16'd2;
    for (int q = 0; q < NPSTATE; q++) begin
      cfg.vf[q].vcode = vcode_t'(q * 8);
      cfg.vf[q].fcode = fcode_r[q];
    end
  end

  // Keep the last GB_STEP, which may change only while disabled and idle
  always_ff @(posedge i_clk) begin
    gb_step_r <= i_gb_step;
  end

  lat_dvfs_core #(
      .NVD    (NVD_FV),
      .FPV    (FPV_FV),
      .PS_MODE(ps_mode_e'(PS_MODE_FV))
  ) u_core (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_epoch_start   (i_epoch_start),
      .i_epoch_cycle   (i_epoch_cycle),
      .i_vreg_err_clr  (i_vreg_err_clr),
      .i_pll_err_clr   (i_pll_err_clr),
      .i_target_valid  (i_target_valid),
      .i_target        (i_target),
      .i_gb_level      (i_gb_level),
      .i_gb_step       (i_gb_step),
      .o_vreg_req      (vreg_req),
      .o_vreg_code     (vreg_code),
      .i_vreg_ack      (i_vreg_ack),
      .o_pll_req       (pll_req),
      .o_pll_code      (pll_code),
      .i_pll_ack       (i_pll_ack),
      .o_ps_req        (ps_req),
      .o_ps_cmd        (ps_cmd),
      .i_ps_gnt        (i_ps_gnt),
      .o_vrep          (vrep),
      .o_vidx          (vidx),
      .o_vlevel        (),
      .o_fidx          (fidx),
      .o_vreg_err      (vreg_err),
      .o_pll_err       (pll_err),
      .o_busy          (busy),
      .o_ack_unexpected(ack_unexpected)
  );

  // Track an error, a refused or taken write and the clear, for the cover
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      err_prev_r       <= '0;
      refused_r        <= 1'b0;
      cleared_r        <= 1'b0;
      written_in_err_r <= 1'b0;
    end else begin
      err_prev_r <= {vreg_err, pll_err};
      if (vf_refused_err) begin
        refused_r <= 1'b1;
      end
      if (vf_accept && any_err && (i_fcode != fcode_r)) begin
        written_in_err_r <= 1'b1;
      end
      if (refused_r && !any_err && (err_prev_r != '0)) begin
        cleared_r <= 1'b1;
      end
    end
  end

  // Track each regulator's mode from its acknowledges and error flag
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      normal_r <= '0;
    end else begin
      for (int d = 0; d < NVD_FV; d++) begin
        if (vreg_req[d] && i_vreg_ack[d]) begin
          normal_r[d] <= 1'b1;
        end else if (vreg_err[d]) begin
          normal_r[d] <= 1'b0;
        end
      end
    end
  end

  // Track the lowest voltage each regulator may be at, as a table index
  // At reset release every regulator holds at least vf[0].vcode. A raised request counts only once
  // acknowledged, and a lower one counts from its rise, because the device may move before it
  // acknowledges or be left part way when the request is withdrawn. A code between two rows counts
  // as the lower row, and a code above the last row as the last row.
  for (genvar d = 0; d < NVD_FV; d++) begin : g_vlow
    assign code_idx[d] = (vreg_code[d] >= vcode_t'(8 * (NPSTATE - 1)))
        ? pstate_t'(NPSTATE - 1) : pstate_t'(vreg_code[d] / 8);
    assign vlow[d] = (vreg_req[d] && (code_idx[d] < vlow_r[d])) ? code_idx[d] : vlow_r[d];

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        vlow_r[d] <= '0;
      end else if (vreg_req[d] && i_vreg_ack[d]) begin
        vlow_r[d] <= code_idx[d];
      end else begin
        vlow_r[d] <= vlow[d];
      end
    end
  end

  // Record the code of each PLL's last lock
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      locked_r      <= '0;
      locked_code_r <= '0;
    end else begin
      for (int f = 0; f < NFD; f++) begin
        if (pll_req[f] && i_pll_ack[f]) begin
          locked_r[f]      <= 1'b1;
          locked_code_r[f] <= pll_code[f];
        end
      end
    end
  end

  // Environment: GB_STEP written only while the sequencer is disabled and idle
  always_comb begin
    if (init_r && (i_enable || busy)) begin
      assume (i_gb_step == gb_step_r);
    end
  end

  // Environment: frequency codes that do not decrease
  always_comb begin
    for (int q = 0; q < NPSTATE; q++) begin
      for (int r = q + 1; r < NPSTATE; r++) begin
        assume (i_fcode[q] <= i_fcode[r]);
      end
    end
  end

  // Environment: software writes only a table that is safe for the bounds in force
  // A taken write keeps entry 0, which a PLL in boot mode may hold, and keeps each regulator's
  // ceiling at or above the high bound of every PLL on it, so the bounds stay valid.
  for (genvar f = 0; f < NFD; f++) begin : g_table_rule
    always_comb begin
      if (init_r && vf_accept) begin
        assume (i_fcode[0] == fcode_r[0]);
        assume (u_core.fhb[f] <= i_fcode[u_core.g_vdom[f/FPV_FV].u_vdom.vlb_r]);
      end
    end
  end

  // Keep the guardband offsets to the last GB_STEP, which k-induction needs as a fact
  always_comb begin
    if (init_r) begin
      for (int l = 0; l < GB_LEVELS; l++) begin
        assert (u_core.gb_offset_r[l] == 7'(l * gb_step_r));
      end
    end
  end

  // Keep the held table in order, which k-induction needs as a fact
  // Every pair of entries is compared, not only neighbours, so the solver never has to chain the
  // order across the table to compare two indices.
  always_comb begin
    if (init_r) begin
      for (int q = 0; q < NPSTATE; q++) begin
        for (int r = q + 1; r < NPSTATE; r++) begin
          assert (fcode_r[q] <= fcode_r[r]);
        end
      end
    end
  end

  // Check each regulator
  // The checks are immediate, so k-induction sees them in every step rather than one cycle late.
  for (genvar d = 0; d < NVD_FV; d++) begin : g_vcheck
    always_comb begin
      if (rst_n) begin
        // Tie the request and mode to the regulator's own state, for k-induction
        a_vreq_rise : assert (vreg_req[d] == (u_core.g_vdom[d].u_vdom.u_hs.state_r == 3'd3));
        a_mode_record : assert (normal_r[d] == u_core.g_vdom[d].u_vdom.known_r);

        // Keep the engine in a state it can reach, for k-induction
        a_vhs_state : assert (u_core.g_vdom[d].u_vdom.u_hs.state_r <= HS_ERR);
        a_vhs_idle :
        assert (!((u_core.g_vdom[d].u_vdom.u_hs.state_r == HS_IDLE)
            || (u_core.g_vdom[d].u_vdom.u_hs.state_r == HS_ERR))
            || !u_core.g_vdom[d].u_vdom.u_hs.held_r);

        // Tie the port voltage record to the low bound, and a requested or held code to the
        // requested index and level, with no saturation below code 213
        a_vlow_record : assert (u_core.g_vdom[d].u_vdom.vlb_r <= vlow_r[d]);
        a_vcode_record :
        assert (!(vreg_req[d] || u_core.g_vdom[d].u_vdom.u_hs.held_r)
            || (vreg_code[d] == vcode_t'(u_core.g_vdom[d].u_vdom.req_idx_r * 8
            + u_core.g_vdom[d].u_vdom.req_level_r * i_gb_step)));
      end
    end
  end

  // Check each PLL
  for (genvar f = 0; f < NFD; f++) begin : g_fcheck
    always_comb begin
      if (rst_n) begin
        // Tie the request and last lock to the PLL's own state, for k-induction
        a_pll_req_rise : assert (pll_req[f] == (u_core.g_fdom[f].u_fdom.u_hs.state_r == 3'd3));
        a_lock_record :
        assert ((locked_r[f] == u_core.g_fdom[f].u_fdom.locked_once_r)
            && (locked_code_r[f] == u_core.g_fdom[f].u_fdom.locked_code_r));

        // Keep a requested code at most the ceiling of its regulator
        a_request_ceiling : assert (!pll_req[f] || (pll_code[f] <= u_core.ceiling[f/FPV_FV]));

        // Keep a requested and a locked code within the lowest voltage the regulator may be at
        a_request_voltage :
        assert (!pll_req[f] || (pll_code[f] <= cfg.vf[vlow[f/FPV_FV]].fcode));
        a_locked_voltage :
        assert (!locked_r[f] || (locked_code_r[f] <= cfg.vf[vlow[f/FPV_FV]].fcode));

        // Keep a locked frequency within the acknowledged voltage
        a_locked_fits :
        assert (!(normal_r[f/FPV_FV] && locked_r[f])
            || (locked_code_r[f] <= cfg.vf[vidx[f/FPV_FV]].fcode));
      end
    end

    // Reach a boot lock at P0 under a faster boot P-state, and one at a boot P-state above P0
    c_boot_low :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        u_core.g_fdom[f].u_fdom.boot_r && pll_req[f] && i_pll_ack[f]
        && (u_core.g_fdom[f].u_fdom.req_idx_r == '0)
        && (cfg.vf[boot_pstate_r].fcode > cfg.vf[0].fcode));

    c_boot_high :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        u_core.g_fdom[f].u_fdom.boot_r && pll_req[f] && i_pll_ack[f]
        && (u_core.g_fdom[f].u_fdom.req_idx_r != '0));

    // Reach a raise above the lowest entry
    c_raise :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        locked_r[f] && (locked_code_r[f] > cfg.vf[0].fcode) && (fidx[f] > 4'd1));

    // Reach a lock after an error, a refused table write and the clear
    c_lock_after_clear :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        cleared_r && pll_req[f] && i_pll_ack[f]);
  end

  // Reach a table write that changes the frequency codes
  c_table_written :
  cover property (@(posedge i_clk) disable iff (!rst_n) vf_accept && (i_fcode != fcode_r));

  // Reach locks after a table changed during an error, when such writes are taken
  if (!ERR_REFUSE) begin : g_err_write_cover
    c_write_in_err :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        vf_accept && any_err && (i_fcode != fcode_r));

    c_pll_lock_after_err_write :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        written_in_err_r && !any_err && (|(pll_req & i_pll_ack)));

    c_vreg_ack_after_err_write :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        written_in_err_r && !any_err && (|(vreg_req & i_vreg_ack)) && (|locked_r));
  end

endmodule
