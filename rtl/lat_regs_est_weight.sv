// Estimator event weight table
module lat_regs_est_weight
  import lat_pkg::*;
  import lat_regmap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic        [9:0] i_addr,
    input  logic              i_setup,
    output logic              o_hit,
    output est_weight_t       o_value,
    output est_weight_t       o_base,
    input  logic              i_write,
    input  est_weight_t       i_write_value,
    input  logic              i_load,

    // Active table
    output est_weight_t [NPSTATE-1:0][NEVENT-1:0] o_weight
);

  typedef logic [6:0] entry_t;
  typedef est_weight_t [NPSTATE-1:0][NEVENT-1:0] weight_table_t;

  localparam reg_addr_t ADDR_EST_WEIGHT = 12'h200;
  localparam int NEST = NPSTATE * NEVENT;

  est_weight_t value_nxt;
  est_weight_t value_r;
  est_weight_t base_nxt;
  est_weight_t base_r;

  weight_table_t weight_shadow_r;
  weight_table_t weight_shadow_nxt;
  weight_table_t weight_r;
  entry_t        index;

  assign o_hit = in_table(i_addr, ADDR_EST_WEIGHT[11:2], word_t'(NEST));
  assign index = entry_t'(i_addr - ADDR_EST_WEIGHT[11:2]);

  // Read both copies
  always_comb begin
    value_nxt = '0;
    base_nxt  = '0;
    if (o_hit) begin
      value_nxt = weight_r[index[6:3]][index[2:0]];
      base_nxt  = weight_shadow_r[index[6:3]][index[2:0]];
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

  // Write the shadow copy
  always_comb begin
    weight_shadow_nxt = weight_shadow_r;
    if (i_write && o_hit) begin
      weight_shadow_nxt[index[6:3]][index[2:0]] = i_write_value;
    end
  end

  // Hold the shadow and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_shadow_r <= '0;
      weight_r        <= '0;
    end else begin
      weight_shadow_r <= weight_shadow_nxt;
      if (i_load) begin
        weight_r <= weight_shadow_r;
      end
    end
  end

  assign o_weight = weight_r;

  // Assertions
`ifndef SYNTHESIS
  a_active_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(weight_r));

  a_shadow_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && o_hit) |=> $stable(
      weight_shadow_r
  ));

  a_idle_read_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup && !o_hit |=> o_value == '0 && o_base == '0);
`endif

endmodule
