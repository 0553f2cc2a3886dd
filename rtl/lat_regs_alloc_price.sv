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
  typedef logic [3:0] level_t;
  typedef logic [NPSTATE-1:0][15:0] price_table_t;

  // Byte addresses
  localparam reg_addr_t ADDR_ALLOC_TARGET = 12'hA00;
  localparam reg_addr_t ADDR_ALLOC_PCOEF = 12'hB00;
  localparam reg_addr_t ADDR_ALLOC_VSQ = 12'hB40;

  logic [15:0] value_nxt;
  logic [15:0] value_r;
  logic [15:0] base_nxt;
  logic [15:0] base_r;

  price_table_t pcoef_shadow_r;
  price_table_t pcoef_shadow_nxt;
  price_table_t pcoef_r;
  price_table_t vsq_shadow_r;
  price_table_t vsq_shadow_nxt;
  price_table_t vsq_r;
  logic         target_hit;
  logic         pcoef_hit;
  logic         vsq_hit;
  domain_t      target_index;
  level_t       pcoef_index;
  level_t       vsq_index;

  // Decode the address
  assign target_hit = in_table(i_addr, ADDR_ALLOC_TARGET[11:2], word_t'(NA));
  assign pcoef_hit = in_table(i_addr, ADDR_ALLOC_PCOEF[11:2], word_t'(NPSTATE));
  assign vsq_hit = in_table(i_addr, ADDR_ALLOC_VSQ[11:2], word_t'(NPSTATE));
  assign target_index = domain_t'(i_addr - ADDR_ALLOC_TARGET[11:2]);
  assign pcoef_index = level_t'(i_addr - ADDR_ALLOC_PCOEF[11:2]);
  assign vsq_index = level_t'(i_addr - ADDR_ALLOC_VSQ[11:2]);
  assign o_hit = target_hit || pcoef_hit || vsq_hit;
  assign o_read_only = target_hit;

  // Read both copies, or the target alone
  always_comb begin
    value_nxt = '0;
    base_nxt  = '0;
    if (target_hit) begin
      value_nxt = 16'(i_alloc_target[target_index]);
    end else if (pcoef_hit) begin
      value_nxt = pcoef_r[pcoef_index];
      base_nxt  = pcoef_shadow_r[pcoef_index];
    end else if (vsq_hit) begin
      value_nxt = vsq_r[vsq_index];
      base_nxt  = vsq_shadow_r[vsq_index];
    end
  end

  // Hold the read for the access phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r <= '0;
      base_r  <= '0;
    end else if (i_setup) begin
      value_r <= value_nxt;
      base_r  <= base_nxt;
    end
  end

  assign o_value = value_r;
  assign o_base  = base_r;

  // Write the shadow copies
  always_comb begin
    pcoef_shadow_nxt = pcoef_shadow_r;
    vsq_shadow_nxt   = vsq_shadow_r;
    if (i_write) begin
      if (pcoef_hit) begin
        pcoef_shadow_nxt[pcoef_index] = i_write_value;
      end
      if (vsq_hit) begin
        vsq_shadow_nxt[vsq_index] = i_write_value;
      end
    end
  end

  // Hold the shadow and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pcoef_shadow_r <= '0;
      pcoef_r        <= '0;
      vsq_shadow_r   <= '0;
      vsq_r          <= '0;
    end else begin
      pcoef_shadow_r <= pcoef_shadow_nxt;
      vsq_shadow_r   <= vsq_shadow_nxt;
      if (i_load) begin
        pcoef_r <= pcoef_shadow_r;
        vsq_r   <= vsq_shadow_r;
      end
    end
  end

  assign o_pcoef = pcoef_r;
  assign o_vsq   = vsq_r;

  // Assertions
`ifndef SYNTHESIS
  a_active_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(
      pcoef_r
  ) && $stable(
      vsq_r
  ));

  a_shadow_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && o_hit) |=> $stable(
      pcoef_shadow_r
  ) && $stable(
      vsq_shadow_r
  ));

  a_one_hit :
  assert property (@(posedge i_clk) $onehot0({target_hit, pcoef_hit, vsq_hit}));

  a_target_no_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_setup && target_hit |=> o_base == '0);

  a_idle_read_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup && !o_hit |=> o_value == '0 && o_base == '0);
`endif

endmodule
