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

  localparam int DOMAIN_BITS = $clog2(NA);

  typedef logic [DOMAIN_BITS-1:0] domain_t;
  typedef logic [NA-1:0][15:0] bound_table_t;

  // Byte addresses
  localparam reg_addr_t ADDR_ALLOC_FLOOR_MW = 12'h700;
  localparam reg_addr_t ADDR_ALLOC_CEIL_MW = 12'h800;

  logic [15:0] value_nxt;
  logic [15:0] value_r;
  logic [15:0] base_nxt;
  logic [15:0] base_r;

  bound_table_t floor_shadow_r;
  bound_table_t floor_shadow_nxt;
  bound_table_t floor_r;
  bound_table_t ceil_shadow_r;
  bound_table_t ceil_shadow_nxt;
  bound_table_t ceil_r;
  logic         floor_hit;
  logic         ceil_hit;
  domain_t      floor_index;
  domain_t      ceil_index;

  // Decode the address
  assign floor_hit = in_table(i_addr, ADDR_ALLOC_FLOOR_MW[11:2], word_t'(NA));
  assign ceil_hit = in_table(i_addr, ADDR_ALLOC_CEIL_MW[11:2], word_t'(NA));
  assign floor_index = domain_t'(i_addr - ADDR_ALLOC_FLOOR_MW[11:2]);
  assign ceil_index = domain_t'(i_addr - ADDR_ALLOC_CEIL_MW[11:2]);
  assign o_hit = floor_hit || ceil_hit;

  // Read both copies
  always_comb begin
    value_nxt = '0;
    base_nxt  = '0;
    if (floor_hit) begin
      value_nxt = floor_r[floor_index];
      base_nxt  = floor_shadow_r[floor_index];
    end else if (ceil_hit) begin
      value_nxt = ceil_r[ceil_index];
      base_nxt  = ceil_shadow_r[ceil_index];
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
    floor_shadow_nxt = floor_shadow_r;
    ceil_shadow_nxt  = ceil_shadow_r;
    if (i_write) begin
      if (floor_hit) begin
        floor_shadow_nxt[floor_index] = i_write_value;
      end
      if (ceil_hit) begin
        ceil_shadow_nxt[ceil_index] = i_write_value;
      end
    end
  end

  // Hold the shadow and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_shadow_r <= '0;
      floor_r        <= '0;
      ceil_shadow_r  <= '1;
      ceil_r         <= '1;
    end else begin
      floor_shadow_r <= floor_shadow_nxt;
      ceil_shadow_r  <= ceil_shadow_nxt;
      if (i_load) begin
        floor_r <= floor_shadow_r;
        ceil_r  <= ceil_shadow_r;
      end
    end
  end

  assign o_floor_mw = floor_r;
  assign o_ceil_mw  = ceil_r;

  // Assertions
`ifndef SYNTHESIS
  a_active_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(
      floor_r
  ) && $stable(
      ceil_r
  ));

  a_shadow_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && o_hit) |=> $stable(
      floor_shadow_r
  ) && $stable(
      ceil_shadow_r
  ));

  a_one_hit :
  assert property (@(posedge i_clk) !(floor_hit && ceil_hit));
`endif

endmodule
