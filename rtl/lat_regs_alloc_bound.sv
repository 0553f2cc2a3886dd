// Allocator domain power floors and ceilings
module lat_regs_alloc_bound
  import lat_cfg_pkg::*;
  import lat_regmap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [ 9:0] i_addr,
    input  logic        i_setup,
    output logic        o_hit,
    output logic [15:0] o_value,
    output logic [15:0] o_base,
    input  logic        i_write,
    input  logic [15:0] i_write_value,
    input  logic        i_load,

    // Active tables
    output logic [NA-1:0][15:0] o_floor_mw,
    output logic [NA-1:0][15:0] o_ceil_mw
);

  // Byte addresses
  localparam reg_addr_t ADDR_ALLOC_FLOOR_MW = 12'h700;
  localparam reg_addr_t ADDR_ALLOC_CEIL_MW = 12'h800;

  logic        floor_hit;
  logic [15:0] floor_value;
  logic [15:0] floor_base;
  logic        ceil_hit;
  logic [15:0] ceil_value;
  logic [15:0] ceil_base;

  // Floors
  lat_regs_table #(
      .DEPTH(NA),
      .WIDTH(16),
      .BASE (ADDR_ALLOC_FLOOR_MW)
  ) u_floor (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (floor_hit),
      .o_value      (floor_value),
      .o_base       (floor_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (o_floor_mw)
  );

  // Ceilings, full scale at reset
  lat_regs_table #(
      .DEPTH(NA),
      .WIDTH(16),
      .BASE (ADDR_ALLOC_CEIL_MW),
      .RESET('1)
  ) u_ceil (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (ceil_hit),
      .o_value      (ceil_value),
      .o_base       (ceil_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (o_ceil_mw)
  );

  // Join the table reads, each zero when it missed
  assign o_hit   = floor_hit || ceil_hit;
  assign o_value = floor_value | ceil_value;
  assign o_base  = floor_base | ceil_base;

  // Assertions
`ifndef SYNTHESIS
  function automatic bit overlap(reg_addr_t base_a, int words_a, reg_addr_t base_b, int words_b);
    return int'(base_a) < int'(base_b) + 4 * words_b && int'(base_b) < int'(base_a) + 4 * words_a;
  endfunction

  // Refuse tables that share an address, because their reads would join
  if (overlap(ADDR_ALLOC_FLOOR_MW, NA, ADDR_ALLOC_CEIL_MW, NA)) begin : g_bad_map
    $error("lat_regs_alloc_bound: two tables decode the same address");
  end
`endif

endmodule
