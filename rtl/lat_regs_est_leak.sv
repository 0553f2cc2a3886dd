// Estimator leakage table and scales
module lat_regs_est_leak
  import lat_pkg::*;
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
    output leak_entry_t [15:0][7:0] o_leak,
    output logic        [15:0]      o_dyn_scale,
    output logic        [15:0]      o_leak_scale
);

  typedef leak_entry_t [15:0][7:0] leak_table_t;

  // Byte addresses
  localparam reg_addr_t ADDR_EST_DYN_SCALE = 12'h130;
  localparam reg_addr_t ADDR_EST_LEAK_SCALE = 12'h134;
  localparam reg_addr_t ADDR_EST_LEAK = 12'h400;

  localparam int NLEAK = 16 * 8;

  logic        dyn_scale_hit;
  logic [15:0] dyn_scale_value;
  logic [15:0] dyn_scale_base;
  logic        leak_scale_hit;
  logic [15:0] leak_scale_value;
  logic [15:0] leak_scale_base;
  logic        leak_hit;
  logic [15:0] leak_value;
  logic [15:0] leak_base;

  leak_entry_t [NLEAK-1:0] leak_entry;

  // Dynamic power scale
  lat_regs_table #(
      .DEPTH(1),
      .WIDTH(16),
      .BASE (ADDR_EST_DYN_SCALE)
  ) u_dyn_scale (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (dyn_scale_hit),
      .o_value      (dyn_scale_value),
      .o_base       (dyn_scale_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (o_dyn_scale)
  );

  // Leakage scale
  lat_regs_table #(
      .DEPTH(1),
      .WIDTH(16),
      .BASE (ADDR_EST_LEAK_SCALE)
  ) u_leak_scale (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (leak_scale_hit),
      .o_value      (leak_scale_value),
      .o_base       (leak_scale_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (o_leak_scale)
  );

  // Leakage by voltage and temperature, temperature fastest
  lat_regs_table #(
      .DEPTH(NLEAK),
      .WIDTH($bits(leak_entry_t)),
      .BASE (ADDR_EST_LEAK)
  ) u_leak (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (leak_hit),
      .o_value      (leak_value),
      .o_base       (leak_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (leak_entry)
  );

  assign o_leak = leak_table_t'(leak_entry);

  // Join the table reads, each zero when it missed
  assign o_hit   = dyn_scale_hit || leak_scale_hit || leak_hit;
  assign o_value = dyn_scale_value | leak_scale_value | leak_value;
  assign o_base  = dyn_scale_base | leak_scale_base | leak_base;

  // Assertions
`ifndef SYNTHESIS
  function automatic bit overlap(reg_addr_t base_a, int words_a, reg_addr_t base_b, int words_b);
    return int'(base_a) < int'(base_b) + 4 * words_b && int'(base_b) < int'(base_a) + 4 * words_a;
  endfunction

  // Refuse tables that share an address, because their reads would join
  if (overlap(ADDR_EST_DYN_SCALE, 1, ADDR_EST_LEAK_SCALE, 1)
      || overlap(ADDR_EST_DYN_SCALE, 1, ADDR_EST_LEAK, NLEAK)
      || overlap(ADDR_EST_LEAK_SCALE, 1, ADDR_EST_LEAK, NLEAK)) begin : g_bad_map
    $error("lat_regs_est_leak: two tables decode the same address");
  end
`endif

endmodule
