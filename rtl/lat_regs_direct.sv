// Droop, limiter and DVFS registers
module lat_regs_direct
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
    output logic             o_vf_entry,
    output logic [NLOCK-1:0] o_lock,
    output logic [     31:0] o_value,
    input  logic             i_write,
    input  logic [     15:0] i_write_value,
    input  logic [     31:0] i_clear_mask,

    // Settings
    output drp_cfg_t           o_drp_cfg,
    output ct_cfg_t            o_ct_cfg,
    output dvfs_cfg_t          o_dvfs_cfg,
    output logic      [NV-1:0] o_vreg_err_clr,
    output logic      [NF-1:0] o_pll_err_clr,

    // Unit status
    input logic        [NCLUSTER-1:0] i_drp_tripped,
    input thr_lane_t                  i_grp_level,
    input logic        [   NRAIL-1:0] i_cur_hold,
    input cur_code_t   [   NRAIL-1:0] i_cur_latest,
    input therm_code_t [NCLUSTER-1:0] i_therm_latest,
    input logic        [NCLUSTER-1:0] i_therm_over,
    input logic                       i_dvfs_busy,
    input pstate_t     [      NV-1:0] i_dvfs_vidx,
    input pstate_t     [      NF-1:0] i_dvfs_fidx,
    input logic        [      NV-1:0] i_vreg_err,
    input logic        [      NF-1:0] i_pll_err
);

  typedef logic [5:0] entry_t;

  // Byte addresses
  localparam reg_addr_t ADDR_DVFS_VF = 12'hB80;
  localparam reg_addr_t ADDR_DVFS_CTRL = 12'hBC0;
  localparam reg_addr_t ADDR_DVFS_BOOT_PSTATE = 12'hBC4;
  localparam reg_addr_t ADDR_DVFS_VREG_TIMEOUT = 12'hBC8;
  localparam reg_addr_t ADDR_DVFS_PLL_TIMEOUT = 12'hBCC;
  localparam reg_addr_t ADDR_DVFS_REQ_GAP = 12'hBD0;
  localparam reg_addr_t ADDR_DVFS_STATUS = 12'hBD4;
  localparam reg_addr_t ADDR_DVFS_VREG_ERR_LO = 12'hBD8;
  localparam reg_addr_t ADDR_DVFS_VREG_ERR_HI = 12'hBDC;
  localparam reg_addr_t ADDR_DVFS_PLL_ERR_LO = 12'hBE0;
  localparam reg_addr_t ADDR_DVFS_PLL_ERR_HI = 12'hBE4;
  localparam reg_addr_t ADDR_DVFS_VIDX = 12'hC00;
  localparam reg_addr_t ADDR_DVFS_FIDX = 12'hD00;
  localparam reg_addr_t ADDR_DRP_THRESH = 12'hE00;
  localparam reg_addr_t ADDR_DRP_FILTER = 12'hE40;
  localparam reg_addr_t ADDR_DRP_SCOPE = 12'hE44;
  localparam reg_addr_t ADDR_DRP_RELEASE_DWELL = 12'hE48;
  localparam reg_addr_t ADDR_DRP_SEV_DEPTH = 12'hE50;
  localparam reg_addr_t ADDR_DRP_TRIPPED = 12'hE80;
  localparam reg_addr_t ADDR_DRP_GROUP_LEVEL = 12'hE84;
  localparam reg_addr_t ADDR_CT_CUR_LIMIT = 12'hF00;
  localparam reg_addr_t ADDR_CT_TRIP_COUNT = 12'hF10;
  localparam reg_addr_t ADDR_CT_RELEASE_COUNT = 12'hF14;
  localparam reg_addr_t ADDR_CT_CUR_LEVEL = 12'hF18;
  localparam reg_addr_t ADDR_CT_THERM_LIMIT = 12'hF40;
  localparam reg_addr_t ADDR_CT_CUR_LATEST = 12'hF80;
  localparam reg_addr_t ADDR_CT_THERM_OVER = 12'hF90;
  localparam reg_addr_t ADDR_CT_CUR_HOLD = 12'hF94;
  localparam reg_addr_t ADDR_CT_THERM_LATEST = 12'hFC0;

  // Reset values
  localparam int NSEV = 6;
  localparam int SEV_FIRST = 2;
  localparam drp_code_t TRIP_RESET = 6'h20;
  localparam drp_code_t REARM_RESET = 6'h24;
  localparam drp_code_t SEV_STEP = 6'd4;
  localparam dwell_t DWELL_RESET = 16'd16;
  localparam logic [3:0] TRIP_COUNT_RESET = 4'd3;
  localparam logic [3:0] RELEASE_COUNT_RESET = 4'd2;
  localparam thr_level_t CUR_LEVEL_RESET = 3'd4;
  localparam vcode_t VCODE_BASE = 8'h50;
  localparam vcode_t VCODE_STEP = 8'h08;
  localparam fcode_t FCODE_BASE = 8'h40;
  localparam fcode_t FCODE_STEP = 8'h0C;
  localparam logic [15:0] TIMEOUT_RESET = 16'd2000;
  localparam logic [15:0] REQ_GAP_RESET = 16'd300;

  function automatic entry_t table_index(word_t addr, word_t base);
    return entry_t'(addr - base);
  endfunction

  function automatic drp_cfg_t drp_reset();
    drp_cfg_t cfg;
    cfg = '0;
    for (int k = 0; k < NCLUSTER; k++) begin
      cfg.trip[k]  = TRIP_RESET;
      cfg.rearm[k] = REARM_RESET;
    end
    for (int i = 0; i < NSEV; i++) begin
      cfg.sev_depth[i+SEV_FIRST] = SEV_STEP * drp_code_t'(i + 1);
    end
    cfg.release_dwell = DWELL_RESET;
    return cfg;
  endfunction

  function automatic ct_cfg_t ct_reset();
    ct_cfg_t cfg;
    cfg = '0;
    for (int r = 0; r < NRAIL; r++) begin
      cfg.cur_limit[r] = '1;
    end
    cfg.trip_count    = TRIP_COUNT_RESET;
    cfg.release_count = RELEASE_COUNT_RESET;
    cfg.cur_level     = CUR_LEVEL_RESET;
    for (int k = 0; k < NCLUSTER; k++) begin
      cfg.therm_limit[k] = '1;
    end
    return cfg;
  endfunction

  function automatic dvfs_cfg_t dvfs_reset();
    dvfs_cfg_t cfg;
    cfg = '0;
    for (int q = 0; q < NPSTATE; q++) begin
      cfg.vf[q].vcode = VCODE_BASE + vcode_t'(q) * VCODE_STEP;
      cfg.vf[q].fcode = FCODE_BASE + fcode_t'(q) * FCODE_STEP;
    end
    cfg.vreg_timeout = TIMEOUT_RESET;
    cfg.pll_timeout  = TIMEOUT_RESET;
    cfg.req_gap      = REQ_GAP_RESET;
    return cfg;
  endfunction

  drp_cfg_t         drp_r;
  drp_cfg_t         drp_nxt;
  ct_cfg_t          ct_r;
  ct_cfg_t          ct_nxt;
  dvfs_cfg_t        dvfs_r;
  dvfs_cfg_t        dvfs_nxt;
  logic      [63:0] vreg_err_wide;
  logic      [63:0] pll_err_wide;
  logic             error_word;
  logic             vf_locked;

  // Widen the error flags to two words
  always_comb begin
    vreg_err_wide = '0;
    pll_err_wide = '0;
    vreg_err_wide[NV-1:0] = i_vreg_err;
    pll_err_wide[NF-1:0] = i_pll_err;
  end

  // Read the settings and the unit status
  always_comb begin
    entry_t index;
    index       = '0;
    o_hit       = 1'b1;
    o_read_only = 1'b0;
    o_vf_entry  = 1'b0;
    o_value     = '0;
    case (i_addr)
      ADDR_DVFS_CTRL[11:2]:         o_value = 32'(dvfs_r.enable);
      ADDR_DVFS_BOOT_PSTATE[11:2]:  o_value = 32'(dvfs_r.boot_pstate);
      ADDR_DVFS_VREG_TIMEOUT[11:2]: o_value = 32'(dvfs_r.vreg_timeout);
      ADDR_DVFS_PLL_TIMEOUT[11:2]:  o_value = 32'(dvfs_r.pll_timeout);
      ADDR_DVFS_REQ_GAP[11:2]:      o_value = 32'(dvfs_r.req_gap);
      ADDR_DVFS_STATUS[11:2]: begin
        o_value     = 32'(i_dvfs_busy);
        o_read_only = 1'b1;
      end
      ADDR_DVFS_VREG_ERR_LO[11:2]:  o_value = vreg_err_wide[31:0];
      ADDR_DVFS_VREG_ERR_HI[11:2]:  o_value = vreg_err_wide[63:32];
      ADDR_DVFS_PLL_ERR_LO[11:2]:   o_value = pll_err_wide[31:0];
      ADDR_DVFS_PLL_ERR_HI[11:2]:   o_value = pll_err_wide[63:32];
      ADDR_DRP_FILTER[11:2]:        o_value = 32'(drp_r.filter_en);
      ADDR_DRP_SCOPE[11:2]:         o_value = 32'(drp_r.scope_group);
      ADDR_DRP_RELEASE_DWELL[11:2]: o_value = 32'(drp_r.release_dwell);
      ADDR_DRP_TRIPPED[11:2]: begin
        o_value     = 32'(i_drp_tripped);
        o_read_only = 1'b1;
      end
      ADDR_DRP_GROUP_LEVEL[11:2]: begin
        for (int g = 0; g < NGROUP; g++) begin
          o_value[4*g+:3] = i_grp_level[g];
        end
        o_read_only = 1'b1;
      end
      ADDR_CT_TRIP_COUNT[11:2]:     o_value = 32'(ct_r.trip_count);
      ADDR_CT_RELEASE_COUNT[11:2]:  o_value = 32'(ct_r.release_count);
      ADDR_CT_CUR_LEVEL[11:2]:      o_value = 32'(ct_r.cur_level);
      ADDR_CT_THERM_OVER[11:2]: begin
        o_value     = 32'(i_therm_over);
        o_read_only = 1'b1;
      end
      ADDR_CT_CUR_HOLD[11:2]: begin
        o_value     = 32'(i_cur_hold);
        o_read_only = 1'b1;
      end
      default: begin
        if (in_table(i_addr, ADDR_DVFS_VF[11:2], word_t'(NPSTATE))) begin
          index      = table_index(i_addr, ADDR_DVFS_VF[11:2]);
          o_value    = 32'(dvfs_r.vf[index[3:0]]);
          o_vf_entry = 1'b1;
        end else if (in_table(i_addr, ADDR_DVFS_VIDX[11:2], word_t'(NV))) begin
          index       = table_index(i_addr, ADDR_DVFS_VIDX[11:2]);
          o_value     = 32'(i_dvfs_vidx[index]);
          o_read_only = 1'b1;
        end else if (in_table(i_addr, ADDR_DVFS_FIDX[11:2], word_t'(NF))) begin
          index       = table_index(i_addr, ADDR_DVFS_FIDX[11:2]);
          o_value     = 32'(i_dvfs_fidx[index]);
          o_read_only = 1'b1;
        end else if (in_table(i_addr, ADDR_DRP_THRESH[11:2], word_t'(NCLUSTER))) begin
          index   = table_index(i_addr, ADDR_DRP_THRESH[11:2]);
          o_value = {18'd0, drp_r.rearm[index[3:0]], 2'd0, drp_r.trip[index[3:0]]};
        end else if (in_table(i_addr, ADDR_DRP_SEV_DEPTH[11:2], word_t'(NSEV))) begin
          index   = table_index(i_addr, ADDR_DRP_SEV_DEPTH[11:2]) + entry_t'(SEV_FIRST);
          o_value = 32'(drp_r.sev_depth[index[2:0]]);
        end else if (in_table(i_addr, ADDR_CT_CUR_LIMIT[11:2], word_t'(NRAIL))) begin
          index   = table_index(i_addr, ADDR_CT_CUR_LIMIT[11:2]);
          o_value = 32'(ct_r.cur_limit[index[1:0]]);
        end else if (in_table(i_addr, ADDR_CT_THERM_LIMIT[11:2], word_t'(NCLUSTER))) begin
          index   = table_index(i_addr, ADDR_CT_THERM_LIMIT[11:2]);
          o_value = 32'(ct_r.therm_limit[index[3:0]]);
        end else if (in_table(i_addr, ADDR_CT_CUR_LATEST[11:2], word_t'(NRAIL))) begin
          index       = table_index(i_addr, ADDR_CT_CUR_LATEST[11:2]);
          o_value     = 32'(i_cur_latest[index[1:0]]);
          o_read_only = 1'b1;
        end else if (in_table(i_addr, ADDR_CT_THERM_LATEST[11:2], word_t'(NCLUSTER))) begin
          index       = table_index(i_addr, ADDR_CT_THERM_LATEST[11:2]);
          o_value     = 32'(i_therm_latest[index[3:0]]);
          o_read_only = 1'b1;
        end else begin
          o_hit = 1'b0;
        end
      end
    endcase
  end

  // Lock group of each setting, leaving the error flags writable
  assign error_word = (i_addr >= ADDR_DVFS_VREG_ERR_LO[11:2]) && (i_addr <= ADDR_DVFS_PLL_ERR_HI[11:2]);

  always_comb begin
    o_lock = '0;
    if (o_hit && !o_read_only) begin
      if (i_addr >= ADDR_DRP_THRESH[11:2] && i_addr < ADDR_CT_CUR_LIMIT[11:2]) begin
        o_lock[LOCK_DRP] = 1'b1;
      end else if (i_addr >= ADDR_CT_CUR_LIMIT[11:2]) begin
        o_lock[LOCK_CT] = 1'b1;
      end else if (!error_word) begin
        o_lock[LOCK_DVFS] = 1'b1;
      end
    end
  end

  // Refuse a VF entry while the sequencer runs or any domain is in error
  // The lock is applied here at the table rather than in the write strobe,
  // because busy and the error flags arrive too late for the strobe's budget.
  assign vf_locked = dvfs_r.enable || i_dvfs_busy || |i_vreg_err || |i_pll_err;

  // Write the settings
  always_comb begin
    logic [3:0] index;
    index    = '0;
    drp_nxt  = drp_r;
    ct_nxt   = ct_r;
    dvfs_nxt = dvfs_r;
    if (i_write) begin
      case (i_addr)
        ADDR_DVFS_CTRL[11:2]: dvfs_nxt.enable = i_write_value[0];
        ADDR_DVFS_BOOT_PSTATE[11:2]: dvfs_nxt.boot_pstate = i_write_value[3:0];
        ADDR_DVFS_VREG_TIMEOUT[11:2]: dvfs_nxt.vreg_timeout = i_write_value;
        ADDR_DVFS_PLL_TIMEOUT[11:2]: dvfs_nxt.pll_timeout = i_write_value;
        ADDR_DVFS_REQ_GAP[11:2]: dvfs_nxt.req_gap = i_write_value;
        ADDR_DRP_FILTER[11:2]: drp_nxt.filter_en = i_write_value[0];
        ADDR_DRP_SCOPE[11:2]: drp_nxt.scope_group = i_write_value[0];
        ADDR_DRP_RELEASE_DWELL[11:2]: drp_nxt.release_dwell = i_write_value;
        ADDR_CT_TRIP_COUNT[11:2]: ct_nxt.trip_count = i_write_value[3:0];
        ADDR_CT_RELEASE_COUNT[11:2]: ct_nxt.release_count = i_write_value[3:0];
        ADDR_CT_CUR_LEVEL[11:2]: ct_nxt.cur_level = i_write_value[2:0];
        default: begin
          if (in_table(i_addr, ADDR_DVFS_VF[11:2], word_t'(NPSTATE)) && !vf_locked) begin
            index = 4'(table_index(i_addr, ADDR_DVFS_VF[11:2]));
            dvfs_nxt.vf[index[3:0]] = i_write_value;
          end
          if (in_table(i_addr, ADDR_DRP_THRESH[11:2], word_t'(NCLUSTER))) begin
            index = 4'(table_index(i_addr, ADDR_DRP_THRESH[11:2]));
            drp_nxt.trip[index[3:0]] = i_write_value[5:0];
            drp_nxt.rearm[index[3:0]] = i_write_value[13:8];
          end
          if (in_table(i_addr, ADDR_DRP_SEV_DEPTH[11:2], word_t'(NSEV))) begin
            index = 4'(table_index(i_addr, ADDR_DRP_SEV_DEPTH[11:2]) + entry_t'(SEV_FIRST));
            drp_nxt.sev_depth[index[2:0]] = i_write_value[5:0];
          end
          if (in_table(i_addr, ADDR_CT_CUR_LIMIT[11:2], word_t'(NRAIL))) begin
            index = 4'(table_index(i_addr, ADDR_CT_CUR_LIMIT[11:2]));
            ct_nxt.cur_limit[index[1:0]] = i_write_value[11:0];
          end
          if (in_table(i_addr, ADDR_CT_THERM_LIMIT[11:2], word_t'(NCLUSTER))) begin
            index = 4'(table_index(i_addr, ADDR_CT_THERM_LIMIT[11:2]));
            ct_nxt.therm_limit[index[3:0]] = i_write_value[9:0];
          end
        end
      endcase
    end
  end

  // Pulse the domain error clears in the access phase
  always_comb begin
    for (int d = 0; d < NV; d++) begin
      o_vreg_err_clr[d] = i_write && i_clear_mask[d%32] && (i_addr == (d < 32 ?
          ADDR_DVFS_VREG_ERR_LO[11:2] : ADDR_DVFS_VREG_ERR_HI[11:2]));
    end
    for (int f = 0; f < NF; f++) begin
      o_pll_err_clr[f] = i_write && i_clear_mask[f%32] && (i_addr == (f < 32 ?
          ADDR_DVFS_PLL_ERR_LO[11:2] : ADDR_DVFS_PLL_ERR_HI[11:2]));
    end
  end

  // Hold the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drp_r  <= drp_reset();
      ct_r   <= ct_reset();
      dvfs_r <= dvfs_reset();
    end else begin
      drp_r  <= drp_nxt;
      ct_r   <= ct_nxt;
      dvfs_r <= dvfs_nxt;
    end
  end

  assign o_drp_cfg  = drp_r;
  assign o_ct_cfg   = ct_r;
  assign o_dvfs_cfg = dvfs_r;

  // Assertions
`ifndef SYNTHESIS
  a_vf_table_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      dvfs_r.vf
  ) |-> !$past(
      dvfs_r.enable
  ) && !$past(
      i_dvfs_busy
  ) && !$past(
      |i_vreg_err || |i_pll_err
  ));
`endif

endmodule
