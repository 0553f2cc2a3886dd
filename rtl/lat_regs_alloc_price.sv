// Allocator price tables and target read-back
module lat_regs_alloc_price
  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_regmap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [ 9:0] i_addr,
    input  logic        i_setup,
    output logic        o_hit,
    output logic        o_read_only,
    output logic [15:0] o_value,
    output logic [15:0] o_base,
    input  logic        i_write,
    input  logic [15:0] i_write_value,
    input  logic        i_load,

    // Active tables and the allocator's targets
    output logic    [NPSTATE-1:0][15:0] o_pcoef,
    output logic    [NPSTATE-1:0][15:0] o_vsq,
    input  pstate_t [     NA-1:0]       i_alloc_target
);

  localparam int DOMAIN_BITS = $clog2(NA);

  typedef logic [DOMAIN_BITS-1:0] domain_t;

  // Byte addresses
  localparam reg_addr_t ADDR_ALLOC_TARGET = 12'hA00;
  localparam reg_addr_t ADDR_ALLOC_PCOEF = 12'hB00;
  localparam reg_addr_t ADDR_ALLOC_VSQ = 12'hB40;

  logic              target_hit;
  domain_t           target_index;
  pstate_t           target_value_nxt;
  pstate_t           target_value_r;
  logic              pcoef_hit;
  logic       [15:0] pcoef_value;
  logic       [15:0] pcoef_base;
  logic              vsq_hit;
  logic       [15:0] vsq_value;
  logic       [15:0] vsq_base;

  // Decode the allocator's targets, which have no shadow
  assign target_hit = in_table(i_addr, ADDR_ALLOC_TARGET[11:2], word_t'(NA));
  assign target_index = domain_t'(i_addr - ADDR_ALLOC_TARGET[11:2]);
  assign target_value_nxt = target_hit ? i_alloc_target[target_index] : '0;
  assign o_read_only = target_hit;

  // Hold the target read for the access phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_value_r <= '0;
    end else if (i_setup) begin
      target_value_r <= target_value_nxt;
    end
  end

  // Price coefficients by P-state
  lat_regs_table #(
      .DEPTH(NPSTATE),
      .WIDTH(16),
      .BASE (ADDR_ALLOC_PCOEF)
  ) u_pcoef (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (pcoef_hit),
      .o_value      (pcoef_value),
      .o_base       (pcoef_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (o_pcoef)
  );

  // Squared voltages by P-state
  lat_regs_table #(
      .DEPTH(NPSTATE),
      .WIDTH(16),
      .BASE (ADDR_ALLOC_VSQ)
  ) u_vsq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (i_addr),
      .i_setup      (i_setup),
      .o_hit        (vsq_hit),
      .o_value      (vsq_value),
      .o_base       (vsq_base),
      .i_write      (i_write),
      .i_write_value(i_write_value),
      .i_load       (i_load),
      .o_table      (o_vsq)
  );

  // Join the reads, each zero when it missed
  assign o_hit   = target_hit || pcoef_hit || vsq_hit;
  assign o_value = 16'(target_value_r) | pcoef_value | vsq_value;
  assign o_base  = pcoef_base | vsq_base;

  // Assertions
`ifndef SYNTHESIS
  function automatic bit overlap(reg_addr_t base_a, int words_a, reg_addr_t base_b, int words_b);
    return int'(base_a) < int'(base_b) + 4 * words_b && int'(base_b) < int'(base_a) + 4 * words_a;
  endfunction

  // Refuse tables that share an address, because their reads would join
  if (overlap(ADDR_ALLOC_TARGET, NA, ADDR_ALLOC_PCOEF, NPSTATE)
      || overlap(ADDR_ALLOC_TARGET, NA, ADDR_ALLOC_VSQ, NPSTATE)
      || overlap(ADDR_ALLOC_PCOEF, NPSTATE, ADDR_ALLOC_VSQ, NPSTATE)) begin : g_bad_map
    $error("lat_regs_alloc_price: two tables decode the same address");
  end

  // Model the target read, zero when it missed
  pstate_t target_model_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_model_r <= '0;
    end else if (i_setup) begin
      target_model_r <= '0;
      for (int d = 0; d < NA; d++) begin
        if (i_addr == ADDR_ALLOC_TARGET[11:2] + word_t'(d)) target_model_r <= i_alloc_target[d];
      end
    end
  end

  a_target_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) target_value_r == target_model_r);
`endif

endmodule
