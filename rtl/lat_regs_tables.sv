// Estimator and allocator table registers
module lat_regs_tables
  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_regmap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [      9:0] i_addr,
    input  logic             i_setup,
    output logic             o_hit,
    output logic             o_read_only,
    output logic [NLOCK-1:0] o_lock,
    output logic [     31:0] o_value,
    output logic [     31:0] o_base,
    input  logic             i_write,
    input  logic [     15:0] i_write_value,
    input  logic             i_load,

    // Tables and results
    output est_cfg_t            o_est_cfg,
    output alloc_cfg_t          o_alloc_cfg,
    input  pstate_t    [NA-1:0] i_alloc_target
);

  localparam reg_addr_t ADDR_ALLOC_TARGET = 12'hA00;

  logic               est_weight_hit;
  est_weight_t        est_weight_value;
  est_weight_t        est_weight_base;
  logic               est_leak_hit;
  logic        [15:0] est_leak_value;
  logic        [15:0] est_leak_base;
  logic               alloc_domain_hit;
  logic        [ 7:0] alloc_domain_value;
  logic        [ 7:0] alloc_domain_base;
  logic               alloc_bound_hit;
  logic        [15:0] alloc_bound_value;
  logic        [15:0] alloc_bound_base;
  logic               alloc_price_hit;
  logic               alloc_price_read_only;
  logic        [15:0] alloc_price_value;
  logic        [15:0] alloc_price_base;
  logic               est_hit;
  logic               alloc_hit;

  // Estimator event weights
  lat_regs_est_weight u_est_weight (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (est_weight_hit),
      .o_value      (est_weight_value),
      .o_base       (est_weight_base),
      .i_write      (i_write),
      .i_write_value(i_write_value[11:0]),
      .i_load       (i_load),
      .o_weight     (o_est_cfg.weight)
  );

  // Estimator leakage and scales
  lat_regs_est_leak u_est_leak (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (est_leak_hit),
      .o_value      (est_leak_value),
      .o_base       (est_leak_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_leak       (o_est_cfg.leak),
      .o_dyn_scale  (o_est_cfg.dyn_scale),
      .o_leak_scale (o_est_cfg.leak_scale)
  );

  // Allocator domain weights and manual targets
  lat_regs_alloc_domain u_alloc_domain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_addr         (i_addr),
      .i_setup        (i_setup),
      .o_hit          (alloc_domain_hit),
      .o_value        (alloc_domain_value),
      .o_base         (alloc_domain_base),
      .i_write        (i_write),
      .i_write_value  (i_write_value[7:0]),
      .i_load         (i_load),
      .o_manual       (o_alloc_cfg.manual),
      .o_manual_target(o_alloc_cfg.manual_target),
      .o_weight       (o_alloc_cfg.weight)
  );

  // Allocator domain floors and ceilings
  lat_regs_alloc_bound u_alloc_bound (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (alloc_bound_hit),
      .o_value      (alloc_bound_value),
      .o_base       (alloc_bound_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_floor_mw   (o_alloc_cfg.floor_mw),
      .o_ceil_mw    (o_alloc_cfg.ceil_mw)
  );

  // Allocator price tables and targets
  lat_regs_alloc_price u_alloc_price (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (i_addr),
      .i_setup       (i_setup),
      .o_hit         (alloc_price_hit),
      .o_read_only   (alloc_price_read_only),
      .o_value       (alloc_price_value),
      .o_base        (alloc_price_base),
      .i_write       (i_write),
      .i_write_value (i_write_value),
      .i_load        (i_load),
      .o_pcoef       (o_alloc_cfg.pcoef),
      .o_vsq         (o_alloc_cfg.vsq),
      .i_alloc_target(i_alloc_target)
  );

  // Join the sub-block reads
  // Each sub-block holds the read of the setup phase, zero when it missed, and
  // at most one hits.
  assign est_hit = est_weight_hit || est_leak_hit;
  assign alloc_hit = alloc_domain_hit || alloc_bound_hit || alloc_price_hit;
  assign o_hit = est_hit || alloc_hit;
  assign o_read_only = alloc_price_read_only;
  assign o_value = 32'(est_weight_value) | 32'(est_leak_value) | 32'(alloc_domain_value)
      | 32'(alloc_bound_value) | 32'(alloc_price_value);
  assign o_base = 32'(est_weight_base) | 32'(est_leak_base) | 32'(alloc_domain_base)
      | 32'(alloc_bound_base) | 32'(alloc_price_base);

  // Lock group of each writable table
  always_comb begin
    o_lock = '0;
    o_lock[LOCK_EST] = est_hit;
    o_lock[LOCK_ALLOC] = alloc_hit && !alloc_price_read_only;
  end

  // Assertions
`ifndef SYNTHESIS
  // Decode spans of the sub-blocks (estimator weights 0, leakage 1, allocator
  // domains 2, bounds 3, prices 4)
  localparam int NSPAN = 12;
  localparam int SPAN_BLOCK[NSPAN] = '{0, 1, 1, 1, 2, 2, 2, 3, 3, 4, 4, 4};
  localparam int SPAN_BASE[NSPAN] = '{
      'h200, 'h130, 'h134, 'h400, 'h138, 'h600, 'h900, 'h700, 'h800,
      int'(ADDR_ALLOC_TARGET), 'hB00, 'hB40
  };
  localparam int SPAN_WORDS[NSPAN] = '{
      NPSTATE * NEVENT, 1, 1, 128, 1, NA, NA, NA, NA, NA, NPSTATE, NPSTATE
  };

  function automatic bit spans_overlap();
    for (int i = 0; i < NSPAN; i++) begin
      for (int j = i + 1; j < NSPAN; j++) begin
        if (SPAN_BLOCK[i] != SPAN_BLOCK[j] && SPAN_BASE[i] < SPAN_BASE[j] + 4 * SPAN_WORDS[j]
            && SPAN_BASE[j] < SPAN_BASE[i] + 4 * SPAN_WORDS[i]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Refuse two sub-blocks that decode one address, because their reads would join
  if (spans_overlap()) begin : g_bad_map
    $error("lat_regs_tables: two table sub-blocks decode the same address");
  end
`endif

endmodule
