// Allocator domain weights and manual targets
module lat_regs_alloc_domain
  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_regmap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [9:0] i_addr,
    input  logic       i_setup,
    output logic       o_hit,
    output logic [7:0] o_value,
    output logic [7:0] o_base,
    input  logic       i_write,
    input  logic [7:0] i_write_value,
    input  logic       i_load,

    // Active tables
    output logic                  o_manual,
    output pstate_t [NA-1:0]      o_manual_target,
    output logic    [NA-1:0][7:0] o_weight
);

  // Byte addresses
  localparam reg_addr_t ADDR_ALLOC_MANUAL = 12'h138;
  localparam reg_addr_t ADDR_ALLOC_WEIGHT = 12'h600;
  localparam reg_addr_t ADDR_ALLOC_MANUAL_TARGET = 12'h900;

  localparam logic [7:0] WEIGHT_RESET = 8'd128;

  logic          manual_hit;
  logic          manual_value;
  logic          manual_base;
  logic          weight_hit;
  logic    [7:0] weight_value;
  logic    [7:0] weight_base;
  logic          target_hit;
  pstate_t       target_value;
  pstate_t       target_base;

  // Manual mode
  lat_regs_table #(
      .DEPTH(1),
      .WIDTH(1),
      .BASE (ADDR_ALLOC_MANUAL)
  ) u_manual (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (manual_hit),
      .o_value      (manual_value),
      .o_base       (manual_base),
      .i_write      (i_write),
      .i_write_value(i_write_value[0]),
      .i_load       (i_load),
      .o_table      (o_manual)
  );

  // Domain weights
  lat_regs_table #(
      .DEPTH(NA),
      .WIDTH(8),
      .BASE (ADDR_ALLOC_WEIGHT),
      .RESET(WEIGHT_RESET)
  ) u_weight (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (weight_hit),
      .o_value      (weight_value),
      .o_base       (weight_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (o_weight)
  );

  // Manual targets
  lat_regs_table #(
      .DEPTH(NA),
      .WIDTH($bits(pstate_t)),
      .BASE (ADDR_ALLOC_MANUAL_TARGET)
  ) u_target (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (target_hit),
      .o_value      (target_value),
      .o_base       (target_base),
      .i_write      (i_write),
      .i_write_value(i_write_value[$bits(pstate_t)-1:0]),
      .i_load       (i_load),
      .o_table      (o_manual_target)
  );

  // Join the table reads, each zero when it missed
  assign o_hit   = manual_hit || weight_hit || target_hit;
  assign o_value = 8'(manual_value) | weight_value | 8'(target_value);
  assign o_base  = 8'(manual_base) | weight_base | 8'(target_base);

  // Assertions
`ifndef SYNTHESIS
  function automatic bit overlap(reg_addr_t base_a, int words_a, reg_addr_t base_b, int words_b);
    return int'(base_a) < int'(base_b) + 4 * words_b && int'(base_b) < int'(base_a) + 4 * words_a;
  endfunction

  // Refuse tables that share an address, because their reads would join
  if (overlap(ADDR_ALLOC_MANUAL, 1, ADDR_ALLOC_WEIGHT, NA)
      || overlap(ADDR_ALLOC_MANUAL, 1, ADDR_ALLOC_MANUAL_TARGET, NA)
      || overlap(ADDR_ALLOC_WEIGHT, NA, ADDR_ALLOC_MANUAL_TARGET, NA)) begin : g_bad_map
    $error("lat_regs_alloc_domain: two tables decode the same address");
  end
`endif

endmodule
