// Ceiling proof on the DVFS sequencer under any table
module lat_dvfs_ceiling_fv
  import lat_pkg::*;
#(
    parameter int NVD_FV     = 1,
    parameter int FPV_FV     = 2,
    parameter int PS_MODE_FV = int'(PS_MODE_CLUSTER),
    parameter bit ERR_REFUSE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Free settings, and table writes that carry any table
    input logic                    i_enable,
    input logic                    i_vf_write,
    input vf_entry_t [NPSTATE-1:0] i_vf,
    input logic                    i_boot_write,
    input pstate_t                 i_boot_pstate,

    // Free epoch position and targets
    input logic                             i_epoch_start,
    input epoch_cycle_t                     i_epoch_cycle,
    input logic                             i_target_valid,
    input pstate_t      [NVD_FV*FPV_FV-1:0] i_target,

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
  localparam logic [2:0] HS_RISE = 3'd3;
  localparam logic [2:0] HS_FALL = 3'd4;
  localparam logic [2:0] HS_ERR = 3'd5;

  logic init_r = 1'b0;
  logic rst_n;
  vf_entry_t [NPSTATE-1:0] vf_r;
  pstate_t boot_pstate_r;
  gb_step_t gb_step_r;
  dvfs_cfg_t cfg;

  // Table writes as the register block answers them
  logic any_err;
  logic vf_accept;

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

  // Safe bounds of each regulator as the specification keeps them
  pstate_t [NVD_FV-1:0] vlb_r;
  fcode_t  [NVD_FV-1:0] pend_r;
  pstate_t [NVD_FV-1:0] req_idx_r;
  fcode_t  [NVD_FV-1:0] ceiling;

  // Guardband of each regulator's move as the specification gives it
  gb_level_t [NVD_FV-1:0] level_target_r;
  gb_level_t [NVD_FV-1:0] move_level_r;
  logic      [NVD_FV-1:0] boot_r;
  logic      [NVD_FV-1:0] normal_r;
  vcode_t    [NVD_FV-1:0] move_code;
  logic      [NVD_FV-1:0] vreg_req_q;
  vcode_t    [NVD_FV-1:0] vreg_code_q;

  // Engine states and held requests
  logic [2:0] vstate [NVD_FV];
  logic [2:0] fstate [NFD];
  logic [NVD_FV-1:0] vheld;
  logic [   NFD-1:0] fheld;

  // Reach records for the covers
  logic           falling;
  logic [NFD-1:0] falling_written_r;
  logic [NFD-1:0] below_written_r;

  // Force reset in the first cycle, free afterwards
  always_ff @(posedge i_clk) begin
    init_r <= 1'b1;
  end

  assign rst_n = init_r && i_rst_n;

  // Refuse a table write while enabled, busy or in error
  // Clearing ERR_REFUSE drops the domain error term, to see whether the property rests on it.
  assign any_err   = (|vreg_err) || (|pll_err);
  assign vf_accept = i_vf_write && !i_enable && !busy && !(ERR_REFUSE && any_err);

  always_ff @(posedge i_clk) begin
    if (!init_r || vf_accept) begin
      vf_r <= i_vf;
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

  // Keep the last GB_STEP, which may change only while disabled and idle
  always_ff @(posedge i_clk) begin
    gb_step_r <= i_gb_step;
  end

  always_comb begin
    cfg              = '0;
    cfg.enable       = i_enable;
    cfg.vf           = vf_r;
    cfg.boot_pstate  = boot_pstate_r;
    cfg.vreg_timeout = 16'd3;
    cfg.pll_timeout  = 16'd2;
    cfg.req_gap      = 16'd2;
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

  // Read the engines' states and held flags
  for (genvar d = 0; d < NVD_FV; d++) begin : g_vstate
    assign vstate[d] = u_core.g_vdom[d].u_vdom.u_hs.state_r;
    assign vheld[d]  = u_core.g_vdom[d].u_vdom.u_hs.held_r;
  end

  for (genvar f = 0; f < NFD; f++) begin : g_fstate
    assign fstate[f] = u_core.g_fdom[f].u_fdom.u_hs.state_r;
    assign fheld[f]  = u_core.g_fdom[f].u_fdom.u_hs.held_r;
  end

  // Keep each regulator's low bound and pending code by the table of safe bounds
  // A start is internal to the regulator, so its strobe and index are read from the core. The
  // acknowledge is taken at the ports and applies the index of the last start.
  for (genvar d = 0; d < NVD_FV; d++) begin : g_bounds
    pstate_t start_idx;

    assign start_idx  = u_core.g_vdom[d].u_vdom.want_idx;
    assign ceiling[d] = (pend_r[d] < cfg.vf[vlb_r[d]].fcode) ? pend_r[d] : cfg.vf[vlb_r[d]].fcode;

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        vlb_r[d]     <= '0;
        pend_r[d]    <= '1;
        req_idx_r[d] <= '0;
      end else if (u_core.vstart[d]) begin
        vlb_r[d]     <= (start_idx < vlb_r[d]) ? start_idx : vlb_r[d];
        pend_r[d]    <= (cfg.vf[start_idx].fcode < ceiling[d]) ? cfg.vf[start_idx].fcode : ceiling[d];
        req_idx_r[d] <= start_idx;
      end else if (vreg_req[d] && i_vreg_ack[d]) begin
        vlb_r[d]  <= req_idx_r[d];
        pend_r[d] <= '1;
      end
    end
  end

  // Environment: GB_STEP written only while the sequencer is disabled and idle
  always_comb begin
    if (init_r && (i_enable || busy)) begin
      assume (i_gb_step == gb_step_r);
    end
  end

  // Follow each regulator's level target, mode and the level of its move
  // The level target loads with the index targets. A start in fresh mode, after an error, repeats
  // the level of the move before it, and any other start takes the level target. The mode follows
  // the acknowledges and error flags at the ports.
  for (genvar d = 0; d < NVD_FV; d++) begin : g_level
    logic fresh;

    assign fresh = !boot_r[d] && !normal_r[d];

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        level_target_r[d] <= '0;
        move_level_r[d]   <= '0;
        boot_r[d]         <= 1'b1;
        normal_r[d]       <= 1'b0;
        vreg_req_q[d]     <= 1'b0;
        vreg_code_q[d]    <= '0;
      end else begin
        if (i_target_valid) begin
          level_target_r[d] <= i_gb_level[d];
        end
        if (u_core.vstart[d] && !fresh) begin
          move_level_r[d] <= level_target_r[d];
        end
        if (vreg_req[d] && i_vreg_ack[d]) begin
          boot_r[d]   <= 1'b0;
          normal_r[d] <= 1'b1;
        end else if (vreg_err[d]) begin
          boot_r[d]   <= 1'b0;
          normal_r[d] <= 1'b0;
        end
        vreg_req_q[d]  <= vreg_req[d];
        vreg_code_q[d] <= vreg_code[d];
      end
    end

    // Add the move's guardband to the table code of its index, saturated at 255
    always_comb begin
      logic [8:0] sum;
      sum = 9'(cfg.vf[req_idx_r[d]].vcode) + 9'(move_level_r[d]) * 9'(i_gb_step);
      move_code[d] = (sum > 9'd255) ? 8'hFF : sum[7:0];
    end
  end

  // Find a fall of the frequency in a written table
  always_comb begin
    falling = 1'b0;
    for (int q = 0; q + 1 < NPSTATE; q++) begin
      if (i_vf[q+1].fcode < i_vf[q].fcode) begin
        falling = 1'b1;
      end
    end
  end

  // Record, per PLL that has locked, a taken table that falls or that is below its high bound
  for (genvar f = 0; f < NFD; f++) begin : g_written
    logic locked;
    logic below;

    assign locked = u_core.g_fdom[f].u_fdom.known_r;
    assign below  = u_core.fhb[f] > i_vf[u_core.g_vdom[f/FPV_FV].u_vdom.vlb_r].fcode;

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        falling_written_r[f] <= 1'b0;
        below_written_r[f]   <= 1'b0;
      end else if (vf_accept && locked) begin
        if (falling) begin
          falling_written_r[f] <= 1'b1;
        end
        if (below) begin
          below_written_r[f] <= 1'b1;
        end
      end
    end
  end

  // Check each regulator
  // The checks are immediate, so k-induction sees them in every step rather than one cycle late.
  for (genvar d = 0; d < NVD_FV; d++) begin : g_vcheck
    always_comb begin
      if (rst_n) begin
        // Tie the bounds kept here to the regulator's own registers
        a_vlb_kept : assert (vlb_r[d] == u_core.g_vdom[d].u_vdom.vlb_r);
        a_pend_kept : assert (pend_r[d] == u_core.g_vdom[d].u_vdom.pend_fcode_r);
        a_req_idx_kept : assert (req_idx_r[d] == u_core.g_vdom[d].u_vdom.req_idx_r);

        // Tie the level and mode records to the regulator's registers, for k-induction
        a_level_target_kept :
        assert (level_target_r[d] == u_core.g_vdom[d].u_vdom.level_target_r);
        a_move_level_kept : assert (move_level_r[d] == u_core.g_vdom[d].u_vdom.req_level_r);
        a_mode_kept :
        assert ((boot_r[d] == u_core.g_vdom[d].u_vdom.boot_r)
            && (normal_r[d] == u_core.g_vdom[d].u_vdom.known_r));
        a_held_move_code : assert (!vheld[d] || (vreg_code[d] == move_code[d]));

        // A requested code is its move's table code plus the move's guardband, and holds
        a_move_code : assert (!vreg_req[d] || (vreg_code[d] == move_code[d]));
        a_code_held :
        assert (!(vreg_req[d] && vreg_req_q[d]) || (vreg_code[d] == vreg_code_q[d]));
        a_ceiling_port : assert (u_core.ceiling[d] == ceiling[d]);

        // Keep the engine in a state it can reach, for k-induction
        // An unused state code or a held request in Idle or Error would let the engine raise a
        // code that no start checked.
        a_vhs_state : assert (vstate[d] <= HS_ERR);
        a_vhs_idle : assert (!((vstate[d] == HS_IDLE) || (vstate[d] == HS_ERR)) || !vheld[d]);
        a_vhs_held : assert (!((vstate[d] == HS_RISE) || (vstate[d] == HS_FALL)) || vheld[d]);
        a_vreq_rise : assert (vreg_req[d] == (vstate[d] == HS_RISE));

        // Keep the ceiling and every PLL bound within the frequency of a held voltage request
        // This is the fact that lets an acknowledge raise the ceiling to vf[q].fcode without
        // passing a PLL code in flight, whatever the order of the table.
        if (vheld[d]) begin
          a_held_ceiling : assert (ceiling[d] <= cfg.vf[req_idx_r[d]].fcode);
          for (int j = 0; j < FPV_FV; j++) begin
            assert (u_core.fhb[d*FPV_FV+j] <= cfg.vf[req_idx_r[d]].fcode);
          end
        end
      end
    end
  end

  // Check each PLL
  for (genvar f = 0; f < NFD; f++) begin : g_fcheck
    always_comb begin
      if (rst_n) begin
        // Keep a requested code at or below the ceiling of its regulator
        a_request_ceiling : assert (!pll_req[f] || (pll_code[f] <= ceiling[f/FPV_FV]));

        // Keep the engine in a state it can reach, for k-induction
        a_fhs_state : assert (fstate[f] <= HS_ERR);
        a_fhs_idle : assert (!((fstate[f] == HS_IDLE) || (fstate[f] == HS_ERR)) || !fheld[f]);
        a_fhs_held : assert (!((fstate[f] == HS_RISE) || (fstate[f] == HS_FALL)) || fheld[f]);
        a_pll_req_rise : assert (pll_req[f] == (fstate[f] == HS_RISE));

        // Keep the engine's code within the PLL's high bound, and a held code within the ceiling
        // A retry raises the held code again without the start's check, and a table write can
        // leave an idle code above the ceiling, so only a held code is bounded.
        a_code_fhb : assert (pll_code[f] <= u_core.fhb[f]);
        a_held_code :
        assert (!fheld[f] || (pll_code[f] <= ceiling[f/FPV_FV]));
      end
    end

    // Reach a lock after a falling table, and one after a table below the high bound, each
    // taken after an earlier lock
    c_lock_falling :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        falling_written_r[f] && pll_req[f] && i_pll_ack[f]);

    c_lock_below_fhb :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        below_written_r[f] && pll_req[f] && i_pll_ack[f]);

    // Reach a PLL request whose ceiling the pending code sets
    c_request_pending :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        pll_req[f] && (pend_r[f/FPV_FV] < cfg.vf[vlb_r[f/FPV_FV]].fcode));
  end

  // Keep the guardband offsets to the last GB_STEP, which k-induction needs as a fact
  always_comb begin
    if (init_r) begin
      for (int l = 0; l < GB_LEVELS; l++) begin
        assert (u_core.gb_offset_r[l] == 7'(l * gb_step_r));
      end
    end
  end

  // Reach a saturated request, and an acknowledged recovery whose level differs from the target
  for (genvar d = 0; d < NVD_FV; d++) begin : g_level_cover
    c_saturated :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        vreg_req[d] && (vreg_code[d] == 8'hFF) && (cfg.vf[req_idx_r[d]].vcode != 8'hFF));

    c_recovery_level :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        vreg_req[d] && i_vreg_ack[d] && !boot_r[d] && !normal_r[d]
        && (move_level_r[d] != level_target_r[d]));
  end

  // Reach a regulator acknowledge after a falling table taken with a PLL locked
  for (genvar d = 0; d < NVD_FV; d++) begin : g_vcover
    c_vreg_ack_falling :
    cover property (@(posedge i_clk) disable iff (!rst_n)
        (|falling_written_r[d*FPV_FV+:FPV_FV]) && vreg_req[d] && i_vreg_ack[d]);
  end

endmodule
