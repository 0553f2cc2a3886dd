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

  localparam int DOMAIN_BITS = $clog2(NA);

  typedef logic [DOMAIN_BITS-1:0] domain_t;
  typedef pstate_t [NA-1:0] target_table_t;
  typedef logic [NA-1:0][7:0] weight_table_t;

  // Byte addresses
  localparam reg_addr_t ADDR_ALLOC_MANUAL = 12'h138;
  localparam reg_addr_t ADDR_ALLOC_WEIGHT = 12'h600;
  localparam reg_addr_t ADDR_ALLOC_MANUAL_TARGET = 12'h900;

  localparam logic [7:0] WEIGHT_RESET = 8'd128;
  localparam weight_table_t WEIGHT_TABLE_RESET = '{default: WEIGHT_RESET};

  logic [7:0] value_nxt;
  logic [7:0] value_r;
  logic [7:0] base_nxt;
  logic [7:0] base_r;

  logic          manual_shadow_r;
  logic          manual_shadow_nxt;
  logic          manual_r;
  target_table_t target_shadow_r;
  target_table_t target_shadow_nxt;
  target_table_t target_r;
  weight_table_t weight_shadow_r;
  weight_table_t weight_shadow_nxt;
  weight_table_t weight_r;
  logic          manual_hit;
  logic          weight_hit;
  logic          target_hit;
  domain_t       weight_index;
  domain_t       target_index;

  // Decode the address
  assign manual_hit = i_addr == ADDR_ALLOC_MANUAL[11:2];
  assign weight_hit = in_table(i_addr, ADDR_ALLOC_WEIGHT[11:2], word_t'(NA));
  assign target_hit = in_table(i_addr, ADDR_ALLOC_MANUAL_TARGET[11:2], word_t'(NA));
  assign weight_index = domain_t'(i_addr - ADDR_ALLOC_WEIGHT[11:2]);
  assign target_index = domain_t'(i_addr - ADDR_ALLOC_MANUAL_TARGET[11:2]);
  assign o_hit = manual_hit || weight_hit || target_hit;

  // Read both copies
  always_comb begin
    value_nxt = '0;
    base_nxt  = '0;
    if (manual_hit) begin
      value_nxt = 8'(manual_r);
      base_nxt  = 8'(manual_shadow_r);
    end else if (weight_hit) begin
      value_nxt = weight_r[weight_index];
      base_nxt  = weight_shadow_r[weight_index];
    end else if (target_hit) begin
      value_nxt = 8'(target_r[target_index]);
      base_nxt  = 8'(target_shadow_r[target_index]);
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
    manual_shadow_nxt = manual_shadow_r;
    weight_shadow_nxt = weight_shadow_r;
    target_shadow_nxt = target_shadow_r;
    if (i_write) begin
      if (manual_hit) begin
        manual_shadow_nxt = i_write_value[0];
      end
      if (weight_hit) begin
        weight_shadow_nxt[weight_index] = i_write_value;
      end
      if (target_hit) begin
        target_shadow_nxt[target_index] = i_write_value[3:0];
      end
    end
  end

  // Hold the shadow and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      manual_shadow_r <= 1'b0;
      manual_r        <= 1'b0;
      target_shadow_r <= '0;
      target_r        <= '0;
      weight_shadow_r <= WEIGHT_TABLE_RESET;
      weight_r        <= WEIGHT_TABLE_RESET;
    end else begin
      manual_shadow_r <= manual_shadow_nxt;
      target_shadow_r <= target_shadow_nxt;
      weight_shadow_r <= weight_shadow_nxt;
      if (i_load) begin
        manual_r <= manual_shadow_r;
        target_r <= target_shadow_r;
        weight_r <= weight_shadow_r;
      end
    end
  end

  assign o_manual        = manual_r;
  assign o_manual_target = target_r;
  assign o_weight        = weight_r;

  // Assertions
`ifndef SYNTHESIS
  a_active_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(
      manual_r
  ) && $stable(
      target_r
  ) && $stable(
      weight_r
  ));

  a_shadow_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && o_hit) |=> $stable(
      manual_shadow_r
  ) && $stable(
      target_shadow_r
  ) && $stable(
      weight_shadow_r
  ));

  a_one_hit :
  assert property (@(posedge i_clk) $onehot0({manual_hit, weight_hit, target_hit}));
`endif

endmodule
