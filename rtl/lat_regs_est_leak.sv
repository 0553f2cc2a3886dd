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

  typedef logic [6:0] entry_t;
  typedef leak_entry_t [15:0][7:0] leak_table_t;

  // Byte addresses
  localparam reg_addr_t ADDR_EST_DYN_SCALE = 12'h130;
  localparam reg_addr_t ADDR_EST_LEAK_SCALE = 12'h134;
  localparam reg_addr_t ADDR_EST_LEAK = 12'h400;

  localparam int NLEAK = 16 * 8;

  logic [15:0] value_nxt;
  logic [15:0] value_r;
  logic [15:0] base_nxt;
  logic [15:0] base_r;

  leak_table_t        leak_shadow_r;
  leak_table_t        leak_shadow_nxt;
  leak_table_t        leak_r;
  logic        [15:0] dyn_scale_shadow_r;
  logic        [15:0] dyn_scale_shadow_nxt;
  logic        [15:0] dyn_scale_r;
  logic        [15:0] leak_scale_shadow_r;
  logic        [15:0] leak_scale_shadow_nxt;
  logic        [15:0] leak_scale_r;
  logic               dyn_scale_hit;
  logic               leak_scale_hit;
  logic               leak_hit;
  entry_t             index;

  // Decode the address
  assign dyn_scale_hit = i_addr == ADDR_EST_DYN_SCALE[11:2];
  assign leak_scale_hit = i_addr == ADDR_EST_LEAK_SCALE[11:2];
  assign leak_hit = in_table(i_addr, ADDR_EST_LEAK[11:2], word_t'(NLEAK));
  assign index = entry_t'(i_addr - ADDR_EST_LEAK[11:2]);
  assign o_hit = dyn_scale_hit || leak_scale_hit || leak_hit;

  // Read both copies
  always_comb begin
    value_nxt = '0;
    base_nxt  = '0;
    if (dyn_scale_hit) begin
      value_nxt = dyn_scale_r;
      base_nxt  = dyn_scale_shadow_r;
    end else if (leak_scale_hit) begin
      value_nxt = leak_scale_r;
      base_nxt  = leak_scale_shadow_r;
    end else if (leak_hit) begin
      value_nxt = leak_r[index[6:3]][index[2:0]];
      base_nxt  = leak_shadow_r[index[6:3]][index[2:0]];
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
    dyn_scale_shadow_nxt  = dyn_scale_shadow_r;
    leak_scale_shadow_nxt = leak_scale_shadow_r;
    leak_shadow_nxt       = leak_shadow_r;
    if (i_write) begin
      if (dyn_scale_hit) begin
        dyn_scale_shadow_nxt = i_write_value;
      end
      if (leak_scale_hit) begin
        leak_scale_shadow_nxt = i_write_value;
      end
      if (leak_hit) begin
        leak_shadow_nxt[index[6:3]][index[2:0]] = i_write_value;
      end
    end
  end

  // Hold the shadow and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dyn_scale_shadow_r  <= '0;
      dyn_scale_r         <= '0;
      leak_scale_shadow_r <= '0;
      leak_scale_r        <= '0;
      leak_shadow_r       <= '0;
      leak_r              <= '0;
    end else begin
      dyn_scale_shadow_r  <= dyn_scale_shadow_nxt;
      leak_scale_shadow_r <= leak_scale_shadow_nxt;
      leak_shadow_r       <= leak_shadow_nxt;
      if (i_load) begin
        dyn_scale_r  <= dyn_scale_shadow_r;
        leak_scale_r <= leak_scale_shadow_r;
        leak_r       <= leak_shadow_r;
      end
    end
  end

  assign o_leak       = leak_r;
  assign o_dyn_scale  = dyn_scale_r;
  assign o_leak_scale = leak_scale_r;

  // Assertions
`ifndef SYNTHESIS
  a_active_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(
      leak_r
  ) && $stable(
      dyn_scale_r
  ) && $stable(
      leak_scale_r
  ));

  a_shadow_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && o_hit) |=> $stable(
      leak_shadow_r
  ) && $stable(
      dyn_scale_shadow_r
  ) && $stable(
      leak_scale_shadow_r
  ));

  a_one_hit :
  assert property (@(posedge i_clk) $onehot0({dyn_scale_hit, leak_scale_hit, leak_hit}));
`endif

endmodule
