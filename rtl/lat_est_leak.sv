// Estimator leakage path
module lat_est_leak
  import lat_cfg_pkg::*;
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input leak_entry_t  [        15:0][7:0] i_leak,
    input logic         [        15:0]      i_leak_scale,
    input logic                             i_epoch_start,
    input epoch_cycle_t                     i_epoch_cycle,
    input vcode_t       [      NV-1:0]      i_vcode,
    input therm_code_t  [NCLUSTER-1:0]      i_therm_code,
    input logic         [   NCORE-1:0]      i_core_pg,

    output mw_t o_leak_mw
);

  // Schedule in epoch cycles
  localparam int LEAK_FIRST = 2;
  localparam int LEAK_LAST = LEAK_FIRST + NCORE - 1;
  localparam int LEAK_LATENCY = 6;
  localparam int LEAK_DONE = LEAK_LAST + LEAK_LATENCY;

  // Check the schedule against the epoch budget
  if (LEAK_DONE + 3 > EST_READY_CYCLE) begin : g_schedule_check
    $error("leakage result later than the epoch budget");
  end

  // Widths
  localparam int CORE_W = $clog2(NCORE);
  localparam int VSHIFT = $clog2(CORES_PER_V);
  localparam int SCALE_W = 16;
  localparam int LEAK_W = $bits(leak_entry_t);
  localparam int LEAK_ROW_W = LEAK_W + 4;
  localparam int LEAK_MIX_W = LEAK_ROW_W + 7;
  localparam int LEAK_SUM_W = 22;
  localparam int MW_W = $bits(mw_t);
  localparam mw_t MW_MAX = '1;

  typedef logic [CORE_W-1:0] core_t;
  typedef logic [CORE_W-VSHIFT-1:0] domain_t;
  typedef logic [LEAK_ROW_W-1:0] leak_row_t;
  typedef logic [LEAK_MIX_W-1:0] leak_mix_t;
  typedef logic [LEAK_SUM_W-1:0] leak_sum_t;

  // Boundary snapshot
  logic [NCORE-1:0] pg_snap_r;
  therm_code_t [NCLUSTER-1:0] therm_snap_r;

  // Leakage pipeline, one core per cycle
  logic l1_valid_r;
  logic l1_present_r;
  vcode_t l1_vcode_r;
  therm_code_t l1_therm_r;

  logic l2_valid_r;
  logic l2_present_r;
  leak_entry_t [1:0][1:0] l2_entry_r;
  logic [3:0] l2_fv_r;
  logic [6:0] l2_ft_r;

  logic l3_valid_r;
  logic l3_present_r;
  leak_row_t [1:0] l3_row_r;
  logic [6:0] l3_ft_r;

  logic l4_valid_r;
  logic l4_present_r;
  leak_mix_t [1:0] l4_term_r;

  logic l5_valid_r;
  logic l5_present_r;
  leak_entry_t l5_leak_r;

  leak_sum_t leak_sum_r;

  // Leakage scaling
  logic [SCALE_W-1:0] leak_pp_low_r;
  logic [LEAK_SUM_W-1:0] leak_pp_high_r;
  mw_t leak_mw_r;

  // Take the boundary snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pg_snap_r <= '1;
      therm_snap_r <= '0;
    end else if (i_epoch_start) begin
      pg_snap_r <= i_core_pg;
      therm_snap_r <= i_therm_code;
    end
  end

  // Fetch voltage and temperature of one core
  logic leak_issue;
  core_t leak_core;
  domain_t leak_domain;
  assign leak_issue = (i_epoch_cycle >= epoch_cycle_t'(LEAK_FIRST))
      && (i_epoch_cycle <= epoch_cycle_t'(LEAK_LAST));
  assign leak_core = core_t'(i_epoch_cycle - epoch_cycle_t'(LEAK_FIRST));
  assign leak_domain = leak_core[CORE_W-1:VSHIFT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r <= 1'b0;
    end else begin
      l1_valid_r <= leak_issue;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    l1_present_r <= !pg_snap_r[leak_core];
    l1_vcode_r   <= i_vcode[leak_domain];
    l1_therm_r   <= therm_snap_r[leak_core[CORE_W-1:2]];
  end

  // Fetch four table corners, upper neighbours clamped
  logic [3:0] l1_row;
  logic [3:0] l1_row_up;
  logic [2:0] l1_col;
  logic [2:0] l1_col_up;
  assign l1_row = l1_vcode_r[7:4];
  assign l1_col = l1_therm_r[9:7];
  assign l1_row_up = (l1_row == 4'd15) ? l1_row : l1_row + 4'd1;
  assign l1_col_up = (l1_col == 3'd7) ? l1_col : l1_col + 3'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l2_valid_r <= 1'b0;
    end else begin
      l2_valid_r <= l1_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    l2_present_r <= l1_present_r;
    l2_entry_r[0][0] <= i_leak[l1_row][l1_col];
    l2_entry_r[1][0] <= i_leak[l1_row_up][l1_col];
    l2_entry_r[0][1] <= i_leak[l1_row][l1_col_up];
    l2_entry_r[1][1] <= i_leak[l1_row_up][l1_col_up];
    l2_fv_r <= l1_vcode_r[3:0];
    l2_ft_r <= l1_therm_r[6:0];
  end

  // Interpolate along voltage
  leak_row_t l2_fv_low;
  leak_row_t l2_fv_high;
  assign l2_fv_high = leak_row_t'(l2_fv_r);
  assign l2_fv_low  = leak_row_t'(16) - l2_fv_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l3_valid_r <= 1'b0;
    end else begin
      l3_valid_r <= l2_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    l3_present_r <= l2_present_r;
    l3_ft_r <= l2_ft_r;
    for (int j = 0; j < 2; j++) begin
      l3_row_r[j] <= leak_row_t'(l2_entry_r[0][j]) * l2_fv_low
          + leak_row_t'(l2_entry_r[1][j]) * l2_fv_high;
    end
  end

  // Weigh the two rows by temperature
  leak_mix_t l3_ft_low;
  leak_mix_t l3_ft_high;
  assign l3_ft_high = leak_mix_t'(l3_ft_r);
  assign l3_ft_low  = leak_mix_t'(128) - l3_ft_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l4_valid_r <= 1'b0;
    end else begin
      l4_valid_r <= l3_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    l4_present_r <= l3_present_r;
    l4_term_r[0] <= leak_mix_t'(l3_row_r[0]) * l3_ft_low;
    l4_term_r[1] <= leak_mix_t'(l3_row_r[1]) * l3_ft_high;
  end

  // Add the rows and drop the 11 weight bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l5_valid_r <= 1'b0;
    end else begin
      l5_valid_r <= l4_valid_r;
    end
  end

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    l5_present_r <= l4_present_r;
    l5_leak_r <= leak_entry_t'((l4_term_r[0] + l4_term_r[1]) >> 11);
  end

  // Sum over the present cores
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leak_sum_r <= '0;
    end else if (i_epoch_start) begin
      leak_sum_r <= '0;
    end else if (l5_valid_r && l5_present_r) begin
      leak_sum_r <= leak_sum_r + leak_sum_t'(l5_leak_r);
    end
  end

  // Scale the leakage sum with two partial products
  // The scaling stages have no reset. They follow the reset sum within two
  // cycles, long before the estimator loads its first result.
  logic [SCALE_W-1:0] leak_pp_low;
  assign leak_pp_low = SCALE_W'(((2 * SCALE_W)'(leak_sum_r[SCALE_W-1:0])
      * (2 * SCALE_W)'(i_leak_scale)) >> SCALE_W);

  // Stage data, no reset
  always_ff @(posedge i_clk) begin
    leak_pp_low_r  <= leak_pp_low;
    leak_pp_high_r <= LEAK_SUM_W'(leak_sum_r[LEAK_SUM_W-1:SCALE_W]) * LEAK_SUM_W'(i_leak_scale);
  end

  logic [LEAK_SUM_W:0] leak_shifted;
  assign leak_shifted = {1'b0, leak_pp_high_r} + (LEAK_SUM_W + 1)'(leak_pp_low_r);

  // Saturated result, no reset
  always_ff @(posedge i_clk) begin
    if (|leak_shifted[LEAK_SUM_W:MW_W]) begin
      leak_mw_r <= MW_MAX;
    end else begin
      leak_mw_r <= leak_shifted[MW_W-1:0];
    end
  end

  assign o_leak_mw = leak_mw_r;

`ifndef SYNTHESIS
  // Leakage chain idle after the leakage sum is final
  a_leak_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_epoch_cycle > epoch_cycle_t'(LEAK_DONE)) |->
      !(l1_valid_r || l2_valid_r || l3_valid_r || l4_valid_r || l5_valid_r));
`endif

endmodule
