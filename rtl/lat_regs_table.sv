// Shadowed register table
module lat_regs_table
  import lat_regmap_pkg::*;
#(
    parameter int               DEPTH = 1,
    parameter int               WIDTH = 16,
    // Byte address of entry 0
    parameter reg_addr_t        BASE  = '0,
    // Reset value of every entry of both copies
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  word_t              i_addr,
    input  logic               i_setup,
    output logic               o_hit,
    output logic [WIDTH-1:0]   o_value,
    output logic [WIDTH-1:0]   o_base,
    input  logic               i_write,
    input  logic [WIDTH-1:0]   i_write_value,
    input  logic               i_load,

    // Active copy
    output logic [DEPTH-1:0][WIDTH-1:0] o_table
);

  localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [WIDTH-1:0] entry_t;
  typedef entry_t [DEPTH-1:0] table_t;
  typedef logic [INDEX_W-1:0] index_t;

  localparam table_t TABLE_RESET = '{default: RESET};

  entry_t value_nxt;
  entry_t value_r;
  entry_t base_nxt;
  entry_t base_r;

  table_t shadow_r;
  table_t shadow_nxt;
  table_t active_r;
  index_t index;

  // Decode the address
  assign o_hit = in_table(i_addr, BASE[11:2], word_t'(DEPTH));
  assign index = index_t'(i_addr - BASE[11:2]);

  // Read both copies
  always_comb begin
    value_nxt = '0;
    base_nxt  = '0;
    if (o_hit) begin
      value_nxt = active_r[index];
      base_nxt  = shadow_r[index];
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
    shadow_nxt = shadow_r;
    if (i_write && o_hit) begin
      shadow_nxt[index] = i_write_value;
    end
  end

  // Hold the shadow and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= TABLE_RESET;
      active_r <= TABLE_RESET;
    end else begin
      shadow_r <= shadow_nxt;
      if (i_load) begin
        active_r <= shadow_r;
      end
    end
  end

  assign o_table = active_r;

  // Assertions
`ifndef SYNTHESIS
  // Model both copies by the access rules, finding the entry by its address
  table_t shadow_model_r;
  table_t active_model_r;
  entry_t value_model_r;
  entry_t base_model_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_model_r <= TABLE_RESET;
      active_model_r <= TABLE_RESET;
      value_model_r  <= '0;
      base_model_r   <= '0;
    end else begin
      if (i_setup) begin
        value_model_r <= '0;
        base_model_r  <= '0;
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (i_addr == BASE[11:2] + word_t'(k)) begin
          if (i_write) shadow_model_r[k] <= i_write_value;
          if (i_setup) begin
            value_model_r <= active_model_r[k];
            base_model_r  <= shadow_model_r[k];
          end
        end
      end
      if (i_load) active_model_r <= shadow_model_r;
    end
  end

  a_shadow_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_r == shadow_model_r);

  a_active_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table == active_model_r);

  a_read_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_value == value_model_r && o_base == base_model_r);
`endif

endmodule
