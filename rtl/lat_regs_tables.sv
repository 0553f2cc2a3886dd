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

  typedef logic [6:0] entry_t;

  // Byte addresses
  localparam reg_addr_t ADDR_EST_DYN_SCALE = 12'h130;
  localparam reg_addr_t ADDR_EST_LEAK_SCALE = 12'h134;
  localparam reg_addr_t ADDR_ALLOC_MANUAL = 12'h138;
  localparam reg_addr_t ADDR_EST_WEIGHT = 12'h200;
  localparam reg_addr_t ADDR_EST_LEAK = 12'h400;
  localparam reg_addr_t ADDR_ALLOC_WEIGHT = 12'h600;
  localparam reg_addr_t ADDR_ALLOC_FLOOR_MW = 12'h700;
  localparam reg_addr_t ADDR_ALLOC_CEIL_MW = 12'h800;
  localparam reg_addr_t ADDR_ALLOC_MANUAL_TARGET = 12'h900;
  localparam reg_addr_t ADDR_ALLOC_TARGET = 12'hA00;
  localparam reg_addr_t ADDR_ALLOC_PCOEF = 12'hB00;
  localparam reg_addr_t ADDR_ALLOC_VSQ = 12'hB40;

  localparam int NEST = NPSTATE * NEVENT;
  localparam int NLEAK = 16 * 8;
  localparam logic [7:0] WEIGHT_RESET = 8'd128;

  function automatic entry_t table_index(word_t addr, word_t base);
    return entry_t'(addr - base);
  endfunction

  function automatic alloc_cfg_t alloc_reset();
    alloc_cfg_t cfg;
    cfg = '0;
    for (int k = 0; k < NA; k++) begin
      cfg.weight[k]  = WEIGHT_RESET;
      cfg.ceil_mw[k] = '1;
    end
    return cfg;
  endfunction

  est_cfg_t   est_shadow_r;
  est_cfg_t   est_shadow_nxt;
  est_cfg_t   est_r;
  alloc_cfg_t alloc_shadow_r;
  alloc_cfg_t alloc_shadow_nxt;
  alloc_cfg_t alloc_r;

  // Read the active copy and the shadow copy
  always_comb begin
    entry_t index;
    index       = '0;
    o_hit       = 1'b1;
    o_read_only = 1'b0;
    o_value     = '0;
    o_base      = '0;
    case (i_addr)
      ADDR_EST_DYN_SCALE[11:2]: begin
        o_value = 32'(est_r.dyn_scale);
        o_base  = 32'(est_shadow_r.dyn_scale);
      end
      ADDR_EST_LEAK_SCALE[11:2]: begin
        o_value = 32'(est_r.leak_scale);
        o_base  = 32'(est_shadow_r.leak_scale);
      end
      ADDR_ALLOC_MANUAL[11:2]: begin
        o_value = 32'(alloc_r.manual);
        o_base  = 32'(alloc_shadow_r.manual);
      end
      default: begin
        if (in_table(i_addr, ADDR_EST_WEIGHT[11:2], word_t'(NEST))) begin
          index   = table_index(i_addr, ADDR_EST_WEIGHT[11:2]);
          o_value = 32'(est_r.weight[index[6:3]][index[2:0]]);
          o_base  = 32'(est_shadow_r.weight[index[6:3]][index[2:0]]);
        end else if (in_table(i_addr, ADDR_EST_LEAK[11:2], word_t'(NLEAK))) begin
          index   = table_index(i_addr, ADDR_EST_LEAK[11:2]);
          o_value = 32'(est_r.leak[index[6:3]][index[2:0]]);
          o_base  = 32'(est_shadow_r.leak[index[6:3]][index[2:0]]);
        end else if (in_table(i_addr, ADDR_ALLOC_WEIGHT[11:2], word_t'(NA))) begin
          index   = table_index(i_addr, ADDR_ALLOC_WEIGHT[11:2]);
          o_value = 32'(alloc_r.weight[index[5:0]]);
          o_base  = 32'(alloc_shadow_r.weight[index[5:0]]);
        end else if (in_table(i_addr, ADDR_ALLOC_FLOOR_MW[11:2], word_t'(NA))) begin
          index   = table_index(i_addr, ADDR_ALLOC_FLOOR_MW[11:2]);
          o_value = 32'(alloc_r.floor_mw[index[5:0]]);
          o_base  = 32'(alloc_shadow_r.floor_mw[index[5:0]]);
        end else if (in_table(i_addr, ADDR_ALLOC_CEIL_MW[11:2], word_t'(NA))) begin
          index   = table_index(i_addr, ADDR_ALLOC_CEIL_MW[11:2]);
          o_value = 32'(alloc_r.ceil_mw[index[5:0]]);
          o_base  = 32'(alloc_shadow_r.ceil_mw[index[5:0]]);
        end else if (in_table(i_addr, ADDR_ALLOC_MANUAL_TARGET[11:2], word_t'(NA))) begin
          index   = table_index(i_addr, ADDR_ALLOC_MANUAL_TARGET[11:2]);
          o_value = 32'(alloc_r.manual_target[index[5:0]]);
          o_base  = 32'(alloc_shadow_r.manual_target[index[5:0]]);
        end else if (in_table(i_addr, ADDR_ALLOC_TARGET[11:2], word_t'(NA))) begin
          index       = table_index(i_addr, ADDR_ALLOC_TARGET[11:2]);
          o_value     = 32'(i_alloc_target[index[5:0]]);
          o_read_only = 1'b1;
        end else if (in_table(i_addr, ADDR_ALLOC_PCOEF[11:2], word_t'(NPSTATE))) begin
          index   = table_index(i_addr, ADDR_ALLOC_PCOEF[11:2]);
          o_value = 32'(alloc_r.pcoef[index[3:0]]);
          o_base  = 32'(alloc_shadow_r.pcoef[index[3:0]]);
        end else if (in_table(i_addr, ADDR_ALLOC_VSQ[11:2], word_t'(NPSTATE))) begin
          index   = table_index(i_addr, ADDR_ALLOC_VSQ[11:2]);
          o_value = 32'(alloc_r.vsq[index[3:0]]);
          o_base  = 32'(alloc_shadow_r.vsq[index[3:0]]);
        end else begin
          o_hit = 1'b0;
        end
      end
    endcase
  end

  // Lock group of each writable table
  always_comb begin
    o_lock = '0;
    if (o_hit && !o_read_only) begin
      if (i_addr == ADDR_ALLOC_MANUAL[11:2] || i_addr >= ADDR_ALLOC_WEIGHT[11:2]) begin
        o_lock[LOCK_ALLOC] = 1'b1;
      end else begin
        o_lock[LOCK_EST] = 1'b1;
      end
    end
  end

  // Write the shadow copies
  always_comb begin
    entry_t index;
    index            = '0;
    est_shadow_nxt   = est_shadow_r;
    alloc_shadow_nxt = alloc_shadow_r;
    if (i_write) begin
      case (i_addr)
        ADDR_EST_DYN_SCALE[11:2]:  est_shadow_nxt.dyn_scale = i_write_value;
        ADDR_EST_LEAK_SCALE[11:2]: est_shadow_nxt.leak_scale = i_write_value;
        ADDR_ALLOC_MANUAL[11:2]:   alloc_shadow_nxt.manual = i_write_value[0];
        default: begin
          if (in_table(i_addr, ADDR_EST_WEIGHT[11:2], word_t'(NEST))) begin
            index = table_index(i_addr, ADDR_EST_WEIGHT[11:2]);
            est_shadow_nxt.weight[index[6:3]][index[2:0]] = i_write_value[11:0];
          end
          if (in_table(i_addr, ADDR_EST_LEAK[11:2], word_t'(NLEAK))) begin
            index = table_index(i_addr, ADDR_EST_LEAK[11:2]);
            est_shadow_nxt.leak[index[6:3]][index[2:0]] = i_write_value;
          end
          if (in_table(i_addr, ADDR_ALLOC_WEIGHT[11:2], word_t'(NA))) begin
            index = table_index(i_addr, ADDR_ALLOC_WEIGHT[11:2]);
            alloc_shadow_nxt.weight[index[5:0]] = i_write_value[7:0];
          end
          if (in_table(i_addr, ADDR_ALLOC_FLOOR_MW[11:2], word_t'(NA))) begin
            index = table_index(i_addr, ADDR_ALLOC_FLOOR_MW[11:2]);
            alloc_shadow_nxt.floor_mw[index[5:0]] = i_write_value;
          end
          if (in_table(i_addr, ADDR_ALLOC_CEIL_MW[11:2], word_t'(NA))) begin
            index = table_index(i_addr, ADDR_ALLOC_CEIL_MW[11:2]);
            alloc_shadow_nxt.ceil_mw[index[5:0]] = i_write_value;
          end
          if (in_table(i_addr, ADDR_ALLOC_MANUAL_TARGET[11:2], word_t'(NA))) begin
            index = table_index(i_addr, ADDR_ALLOC_MANUAL_TARGET[11:2]);
            alloc_shadow_nxt.manual_target[index[5:0]] = i_write_value[3:0];
          end
          if (in_table(i_addr, ADDR_ALLOC_PCOEF[11:2], word_t'(NPSTATE))) begin
            index = table_index(i_addr, ADDR_ALLOC_PCOEF[11:2]);
            alloc_shadow_nxt.pcoef[index[3:0]] = i_write_value;
          end
          if (in_table(i_addr, ADDR_ALLOC_VSQ[11:2], word_t'(NPSTATE))) begin
            index = table_index(i_addr, ADDR_ALLOC_VSQ[11:2]);
            alloc_shadow_nxt.vsq[index[3:0]] = i_write_value;
          end
        end
      endcase
    end
  end

  // Hold the shadow and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_shadow_r   <= '0;
      est_r          <= '0;
      alloc_shadow_r <= alloc_reset();
      alloc_r        <= alloc_reset();
    end else begin
      est_shadow_r   <= est_shadow_nxt;
      alloc_shadow_r <= alloc_shadow_nxt;
      if (i_load) begin
        est_r   <= est_shadow_r;
        alloc_r <= alloc_shadow_r;
      end
    end
  end

  assign o_est_cfg   = est_r;
  assign o_alloc_cfg = alloc_r;

  // Assertions
`ifndef SYNTHESIS
  a_active_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(
      est_r
  ) && $stable(
      alloc_r
  ));

  a_shadow_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_write |=> $stable(
      est_shadow_r
  ) && $stable(
      alloc_shadow_r
  ));

  a_target_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_table(
      i_addr, ADDR_ALLOC_TARGET[11:2], word_t'(NA)
  ) |-> o_read_only);
`endif

endmodule
