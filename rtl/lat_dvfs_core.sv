// DVFS domain array
module lat_dvfs_core
  import lat_pkg::*;
#(
    parameter int       NVD     = 4,
    parameter int       FPV     = 4,
    parameter ps_mode_e PS_MODE = PS_MODE_CLUSTER
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and epoch position
    input dvfs_cfg_t    i_cfg,
    input logic         i_epoch_start,
    input epoch_cycle_t i_epoch_cycle,

    // Error clears from the register block
    input logic [    NVD-1:0] i_vreg_err_clr,
    input logic [NVD*FPV-1:0] i_pll_err_clr,

    // Allocator targets
    input logic                  i_target_valid,
    input pstate_t [NVD*FPV-1:0] i_target,

    // Guardband levels decided at the boundary and GB_STEP
    input gb_level_t [NVD-1:0] i_gb_level,
    input gb_step_t            i_gb_step,

    // Regulators
    output logic   [NVD-1:0] o_vreg_req,
    output vcode_t [NVD-1:0] o_vreg_code,
    input  logic   [NVD-1:0] i_vreg_ack,

    // PLLs
    output logic   [NVD*FPV-1:0] o_pll_req,
    output fcode_t [NVD*FPV-1:0] o_pll_code,
    input  logic   [NVD*FPV-1:0] i_pll_ack,

    // P-state commands into the throttle tree
    output logic    [NVD*FPV-1:0] o_ps_req,
    output ps_cmd_t [NVD*FPV-1:0] o_ps_cmd,
    input  logic    [NVD*FPV-1:0] i_ps_gnt,

    // Status
    output vrep_t     [    NVD-1:0] o_vrep,
    output pstate_t   [    NVD-1:0] o_vidx,
    output gb_level_t [    NVD-1:0] o_vlevel,
    output pstate_t   [NVD*FPV-1:0] o_fidx,
    output logic      [    NVD-1:0] o_vreg_err,
    output logic      [NVD*FPV-1:0] o_pll_err,
    output logic                    o_busy,
    output logic                    o_ack_unexpected
);

  localparam int NFD = NVD * FPV;
  localparam int OFFSET_W = $bits(gb_step_t) + 2;

  // Guardband offset of every level
  logic [GB_LEVELS-1:0][OFFSET_W-1:0] gb_offset_r;

  // Multiply GB_STEP by every level ahead of the starts
  // The products come from flops, so a start adds only a select and one add. GB_STEP is written
  // only while the sequencer is disabled and idle, so the cycle of delay never reaches a move.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < GB_LEVELS; l++) begin
      gb_offset_r[l] <= OFFSET_W'($unsigned(l)) * OFFSET_W'(i_gb_step);
    end
  end

  // Regulator to PLL links
  fcode_t    [NVD-1:0] ceiling;
  logic      [NVD-1:0] vnormal;
  logic      [NVD-1:0] vstart;
  fcode_t    [NFD-1:0] fhb;
  logic      [NFD-1:0] fboot;
  pstate_t   [NFD-1:0] ftarget;
  vf_entry_t           boot_entry;
  fcode_t              boot_fcode;

  // Status gathered per domain
  logic      [NVD-1:0] vbusy;
  logic      [NVD-1:0] vunexpected;
  logic      [NFD-1:0] fbusy;
  logic      [NFD-1:0] funexpected;
  logic      [NFD-1:0] ps_req;
  pstate_t   [NFD-1:0] ps_pstate;
  logic                unexpected_r;

  for (genvar d = 0; d < NVD; d++) begin : g_vdom
    lat_dvfs_vdom #(
        .FPV     (FPV),
        .OFFSET_W(OFFSET_W)
    ) u_vdom (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i_cfg.enable),
        .i_vf          (i_cfg.vf),
        .i_boot_pstate (i_cfg.boot_pstate),
        .i_boot_entry  (boot_entry),
        .i_timeout     (i_cfg.vreg_timeout),
        .i_gap         (i_cfg.req_gap),
        .i_gb_step     (i_gb_step),
        .i_gb_offset   (gb_offset_r),
        .i_epoch_start (i_epoch_start),
        .i_epoch_cycle (i_epoch_cycle),
        .i_target_valid(i_target_valid),
        .i_gb_level    (i_gb_level[d]),
        .i_alloc_target(i_target[d*FPV+:FPV]),
        .i_target      (ftarget[d*FPV+:FPV]),
        .i_fhb         (fhb[d*FPV+:FPV]),
        .i_fboot       (fboot[d*FPV+:FPV]),
        .o_ceiling     (ceiling[d]),
        .o_normal      (vnormal[d]),
        .o_start       (vstart[d]),
        .i_err_clr     (i_vreg_err_clr[d]),
        .o_err         (o_vreg_err[d]),
        .o_busy        (vbusy[d]),
        .o_unexpected  (vunexpected[d]),
        .o_req         (o_vreg_req[d]),
        .o_code        (o_vreg_code[d]),
        .i_ack         (i_vreg_ack[d]),
        .o_vidx        (o_vidx[d]),
        .o_vlevel      (o_vlevel[d]),
        .o_vrep        (o_vrep[d])
    );
  end

  // Look up the boot entry once for every domain
  assign boot_entry = i_cfg.vf[i_cfg.boot_pstate];
  assign boot_fcode = boot_entry.fcode;

  for (genvar f = 0; f < NFD; f++) begin : g_fdom
    lat_dvfs_fdom u_fdom (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i_cfg.enable),
        .i_vf          (i_cfg.vf),
        .i_boot_pstate (i_cfg.boot_pstate),
        .i_boot_fcode  (boot_fcode),
        .i_timeout     (i_cfg.pll_timeout),
        .i_gap         (i_cfg.req_gap),
        .i_target_valid(i_target_valid),
        .i_target      (i_target[f]),
        .i_ceiling     (ceiling[f/FPV]),
        .i_vnormal     (vnormal[f/FPV]),
        .i_vstart      (vstart[f/FPV]),
        .o_fhb         (fhb[f]),
        .o_boot        (fboot[f]),
        .o_target      (ftarget[f]),
        .i_err_clr     (i_pll_err_clr[f]),
        .o_err         (o_pll_err[f]),
        .o_busy        (fbusy[f]),
        .o_unexpected  (funexpected[f]),
        .o_req         (o_pll_req[f]),
        .o_code        (o_pll_code[f]),
        .i_ack         (i_pll_ack[f]),
        .o_fidx        (o_fidx[f]),
        .o_ps_req      (ps_req[f]),
        .o_ps_pstate   (ps_pstate[f]),
        .i_ps_gnt      (i_ps_gnt[f])
    );

    // Address the cluster or the core of this domain
    always_comb begin
      o_ps_cmd[f] = '0;
      if (ps_req[f]) begin
        o_ps_cmd[f].valid  = 1'b1;
        o_ps_cmd[f].mode   = PS_MODE;
        o_ps_cmd[f].pstate = ps_pstate[f];
        if (PS_MODE == PS_MODE_CLUSTER) begin
          o_ps_cmd[f].dest = {4'(f), 2'b00};
        end else begin
          o_ps_cmd[f].dest = 6'(f);
        end
      end
    end
  end

  // Register the unexpected acknowledge pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unexpected_r <= 1'b0;
    end else begin
      unexpected_r <= (|vunexpected) || (|funexpected);
    end
  end

  assign o_ps_req = ps_req;
  assign o_busy = (|vbusy) || (|fbusy);
  assign o_ack_unexpected = unexpected_r;

endmodule
