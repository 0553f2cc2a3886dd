// DVFS sequencer, rail build
module lat_dvfs_rail
  import lat_cfg_pkg::*;
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and epoch position
    input dvfs_cfg_t    i_cfg,
    input logic         i_epoch_start,
    input epoch_cycle_t i_epoch_cycle,

    // Error clears from the register block
    input logic [NV-1:0] i_vreg_err_clr,
    input logic [NF-1:0] i_pll_err_clr,

    // Allocator targets
    input logic             i_target_valid,
    input pstate_t [NA-1:0] i_target,

    // Guardband levels decided at the boundary and GB_STEP
    input gb_level_t [NV-1:0] i_gb_level,
    input gb_step_t           i_gb_step,

    // Regulators
    output logic   [NV-1:0] o_vreg_req,
    output vcode_t [NV-1:0] o_vreg_code,
    input  logic   [NV-1:0] i_vreg_ack,

    // PLLs
    output logic   [NF-1:0] o_pll_req,
    output fcode_t [NF-1:0] o_pll_code,
    input  logic   [NF-1:0] i_pll_ack,

    // P-state commands into the throttle tree
    output logic    [NF-1:0] o_ps_req,
    output ps_cmd_t [NF-1:0] o_ps_cmd,
    input  logic    [NF-1:0] i_ps_gnt,

    // Status
    output vrep_t     [NV-1:0] o_vrep,
    output pstate_t   [NV-1:0] o_vidx,
    output gb_level_t [NV-1:0] o_vlevel,
    output pstate_t   [NF-1:0] o_fidx,
    output logic      [NV-1:0] o_vreg_err,
    output logic      [NF-1:0] o_pll_err,
    output logic               o_busy,
    output logic               o_ack_unexpected
);

  lat_dvfs_core #(
      .NVD    (NV),
      .FPV    (F_PER_V),
      .PS_MODE(PS_MODE_CLUSTER)
  ) u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_epoch_start   (i_epoch_start),
      .i_epoch_cycle   (i_epoch_cycle),
      .i_vreg_err_clr  (i_vreg_err_clr),
      .i_pll_err_clr   (i_pll_err_clr),
      .i_target_valid  (i_target_valid),
      .i_target        (i_target),
      .i_gb_level      (i_gb_level),
      .i_gb_step       (i_gb_step),
      .o_vreg_req      (o_vreg_req),
      .o_vreg_code     (o_vreg_code),
      .i_vreg_ack      (i_vreg_ack),
      .o_pll_req       (o_pll_req),
      .o_pll_code      (o_pll_code),
      .i_pll_ack       (i_pll_ack),
      .o_ps_req        (o_ps_req),
      .o_ps_cmd        (o_ps_cmd),
      .i_ps_gnt        (i_ps_gnt),
      .o_vrep          (o_vrep),
      .o_vidx          (o_vidx),
      .o_vlevel        (o_vlevel),
      .o_fidx          (o_fidx),
      .o_vreg_err      (o_vreg_err),
      .o_pll_err       (o_pll_err),
      .o_busy          (o_busy),
      .o_ack_unexpected(o_ack_unexpected)
  );

  // Elaboration checks of the build
  if (NA != NF) begin : g_domain_check
    $error("Allocation and frequency domains must match");
  end

endmodule
