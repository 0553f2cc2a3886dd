// Current and thermal limiter
module lat_cur_therm
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings of this cycle, with the fields of other units waived
    /* verilator lint_off UNUSEDSIGNAL */
    input ct_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sensors
    input logic        [   NRAIL-1:0] i_cur_valid,
    input cur_code_t   [   NRAIL-1:0] i_cur_sample,
    input logic        [NCLUSTER-1:0] i_therm_valid,
    input therm_code_t [NCLUSTER-1:0] i_therm_code,

    // Rail trips and holds to the droop sequencer
    output logic [NRAIL-1:0] o_cur_trip,
    output logic [NRAIL-1:0] o_cur_hold,

    // Latest readings
    output cur_code_t   [   NRAIL-1:0] o_cur_latest,
    output therm_code_t [NCLUSTER-1:0] o_therm_latest,
    output logic        [NCLUSTER-1:0] o_therm_over
);

  localparam int COUNT_W = $bits(i_cfg.trip_count);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [COUNT_W:0] count_wide_t;

  // Thresholds in force, zero taken as one
  count_wide_t                trip_need;
  count_wide_t                release_need;

  // Rail state
  logic        [   NRAIL-1:0] hold_r;
  logic        [   NRAIL-1:0] hold_nxt;
  count_t      [   NRAIL-1:0] over_count_r;
  count_t      [   NRAIL-1:0] over_count_nxt;
  count_t      [   NRAIL-1:0] under_count_r;
  count_t      [   NRAIL-1:0] under_count_nxt;
  logic        [   NRAIL-1:0] over;
  logic        [   NRAIL-1:0] trip;
  cur_code_t   [   NRAIL-1:0] cur_latest_r;

  // Thermal state
  therm_code_t [NCLUSTER-1:0] therm_latest_r;

  assign trip_need = (i_cfg.trip_count == '0) ? count_wide_t'(1) : {1'b0, i_cfg.trip_count};
  assign release_need = (i_cfg.release_count == '0) ? count_wide_t'(1) :
      {1'b0, i_cfg.release_count};

  // Count consecutive samples per rail
  always_comb begin
    for (int r = 0; r < NRAIL; r++) begin
      over[r] = i_cur_sample[r] > i_cfg.cur_limit[r];
      trip[r] = i_rst_n && i_cur_valid[r] && !hold_r[r] && over[r] &&
          ({1'b0, over_count_r[r]} + 1'b1 >= trip_need);

      hold_nxt[r] = hold_r[r];
      over_count_nxt[r] = over_count_r[r];
      under_count_nxt[r] = under_count_r[r];
      if (i_cur_valid[r]) begin
        if (!hold_r[r]) begin
          if (trip[r]) begin
            hold_nxt[r] = 1'b1;
            over_count_nxt[r] = '0;
            under_count_nxt[r] = '0;
          end else if (over[r]) begin
            over_count_nxt[r] = over_count_r[r] + 1'b1;
          end else begin
            over_count_nxt[r] = '0;
          end
        end else begin
          if (over[r]) begin
            under_count_nxt[r] = '0;
          end else if ({1'b0, under_count_r[r]} + 1'b1 >= release_need) begin
            hold_nxt[r] = 1'b0;
            under_count_nxt[r] = '0;
          end else begin
            under_count_nxt[r] = under_count_r[r] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r        <= '0;
      over_count_r  <= '0;
      under_count_r <= '0;
    end else begin
      hold_r        <= hold_nxt;
      over_count_r  <= over_count_nxt;
      under_count_r <= under_count_nxt;
    end
  end

  // Keep the latest readings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_latest_r   <= '0;
      therm_latest_r <= '0;
    end else begin
      for (int r = 0; r < NRAIL; r++) begin
        if (i_cur_valid[r]) begin
          cur_latest_r[r] <= i_cur_sample[r];
        end
      end
      for (int k = 0; k < NCLUSTER; k++) begin
        if (i_therm_valid[k]) begin
          therm_latest_r[k] <= i_therm_code[k];
        end
      end
    end
  end

  // Compare each thermal code with its limit
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      o_therm_over[k] = therm_latest_r[k] > i_cfg.therm_limit[k];
    end
  end

  assign o_cur_trip     = trip;
  assign o_cur_hold     = hold_r;
  assign o_cur_latest   = cur_latest_r;
  assign o_therm_latest = therm_latest_r;

`ifndef SYNTHESIS
  // Rail checks against the previous cycle
  logic             history_r;
  logic [NRAIL-1:0] trip_prev_r;
  logic [NRAIL-1:0] hold_prev_r;
  logic [NRAIL-1:0] under_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r    <= 1'b0;
      trip_prev_r  <= '0;
      hold_prev_r  <= '0;
      under_prev_r <= '0;
    end else begin
      history_r    <= 1'b1;
      trip_prev_r  <= o_cur_trip;
      hold_prev_r  <= o_cur_hold;
      under_prev_r <= i_cur_valid & ~over;
    end
  end

  // Model each rail by the rail update table
  logic [NRAIL-1:0] hold_model_r;
  logic [NRAIL-1:0] trip_model;
  int               over_model_r [NRAIL];
  int               under_model_r[NRAIL];
  int               trip_samples;
  int               release_samples;

  assign trip_samples = (i_cfg.trip_count == '0) ? 1 : int'(i_cfg.trip_count);
  assign release_samples = (i_cfg.release_count == '0) ? 1 : int'(i_cfg.release_count);

  always_comb begin
    for (int r = 0; r < NRAIL; r++) begin
      trip_model[r] = i_rst_n && i_cur_valid[r] && !hold_model_r[r]
          && (i_cur_sample[r] > i_cfg.cur_limit[r]) && (over_model_r[r] + 1 >= trip_samples);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_model_r  <= '0;
      over_model_r  <= '{default: 0};
      under_model_r <= '{default: 0};
    end else begin
      for (int r = 0; r < NRAIL; r++) begin
        if (i_cur_valid[r] && !hold_model_r[r]) begin
          if (trip_model[r]) begin
            hold_model_r[r]  <= 1'b1;
            over_model_r[r]  <= 0;
            under_model_r[r] <= 0;
          end else if (i_cur_sample[r] > i_cfg.cur_limit[r]) begin
            over_model_r[r] <= over_model_r[r] + 1;
          end else begin
            over_model_r[r] <= 0;
          end
        end else if (i_cur_valid[r]) begin
          if (i_cur_sample[r] > i_cfg.cur_limit[r]) begin
            under_model_r[r] <= 0;
          end else if (under_model_r[r] + 1 >= release_samples) begin
            hold_model_r[r]  <= 1'b0;
            under_model_r[r] <= 0;
          end else begin
            under_model_r[r] <= under_model_r[r] + 1;
          end
        end
      end
    end
  end

  a_trip_model :
  assert property (@(posedge i_clk) o_cur_trip == trip_model);

  a_hold_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cur_hold == hold_model_r);

  for (genvar r = 0; r < NRAIL; r++) begin : g_rail_check
    a_hold_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (history_r && o_cur_hold[r] != hold_prev_r[r]) |->
        (o_cur_hold[r] ? trip_prev_r[r] : under_prev_r[r]));

    a_under_count_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_cur_hold[r] |-> (under_count_r[r] == '0));

    a_over_count_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cur_hold[r] |-> (over_count_r[r] == '0));
  end
`endif

endmodule
