// Guardband level proof wrapper
module lat_gb_level_fv
  import lat_cfg_pkg::*;
  import lat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free inputs of the unit
    input gb_cfg_t                   i_cfg,
    input logic                      i_epoch_start,
    input logic       [NCLUSTER-1:0] i_cross,
    input logic       [NCLUSTER-1:0] i_tripped,
    input thr_level_t [NCLUSTER-1:0] i_severity
);

  localparam int CLUSTER_CORES = NCORE / NCLUSTER;

  gb_level_t [NCLUSTER-1:0] level;
  gb_level_t [      NV-1:0] dom_level;
  gb_count_t [NCLUSTER-1:0] count;
  gb_calm_t  [NCLUSTER-1:0] calm;
  logic      [NCLUSTER-1:0] severe;
  logic      [         8:0] period_left;
  logic      [NCLUSTER-1:0] raise_evt;
  logic      [NCLUSTER-1:0] lower_evt;
  logic                     max_evt;

  lat_guardband u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_epoch_start(i_epoch_start),
      .i_cross      (i_cross),
      .i_tripped    (i_tripped),
      .i_severity   (i_severity),
      .o_level      (level),
      .o_dom_level  (dom_level),
      .o_count      (count),
      .o_calm       (calm),
      .o_severe     (severe),
      .o_period_left(period_left),
      .o_raise_evt  (raise_evt),
      .o_lower_evt  (lower_evt),
      .o_max_evt    (max_evt)
  );

  // Start with reset, the only use of initial values here
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Settings in force, restated with the register reset values
  logic                      enable_m;
  thr_level_t                severe_set_m;
  gb_level_t                 min_m;
  gb_level_t                 max_m;

  // Period and flag model, without levels
  logic       [         8:0] period_m;
  gb_count_t  [NCLUSTER-1:0] count_m;
  logic       [NCLUSTER-1:0] severe_m;
  gb_calm_t   [NCLUSTER-1:0] calm_m;
  logic       [NCLUSTER-1:0] raised_m;

  // Decision terms of this cycle
  logic                      period_end;
  logic       [NCLUSTER-1:0] raise;
  logic       [NCLUSTER-1:0] calm_period;
  logic       [NCLUSTER-1:0] calm_reached;
  logic       [NCLUSTER-1:0] trip_now;
  gb_level_t                 lo_now;

  always_comb begin
    period_end = i_epoch_start && i_cfg.enable && period_m == 9'd1;
    lo_now = (i_cfg.min_level < i_cfg.max_level) ? i_cfg.min_level : i_cfg.max_level;
    for (int k = 0; k < NCLUSTER; k++) begin
      raise[k] = i_epoch_start && i_cfg.enable && (severe_m[k] || count_m[k] >= i_cfg.high);
      calm_period[k] = period_end && !raise[k] && !raised_m[k] && count_m[k] <= i_cfg.low;
      calm_reached[k] = calm_period[k] && {1'b0, calm_m[k]} + 5'd1 >= {1'b0, i_cfg.calm};
      if (i_epoch_start) begin
        trip_now[k] = i_cfg.severe != '0 && i_tripped[k] && i_severity[k] >= i_cfg.severe;
      end else begin
        trip_now[k] = severe_set_m != '0 && i_tripped[k] && i_severity[k] >= severe_set_m;
      end
    end
  end

  // Step the model over one edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_m     <= 1'b0;
      severe_set_m <= '0;
      min_m        <= '0;
      max_m        <= '0;
      period_m     <= '0;
      count_m      <= '0;
      severe_m     <= '0;
      calm_m       <= '0;
      raised_m     <= '0;
    end else if (i_epoch_start && !i_cfg.enable) begin
      enable_m     <= 1'b0;
      severe_set_m <= i_cfg.severe;
      min_m        <= i_cfg.min_level;
      max_m        <= i_cfg.max_level;
      period_m     <= '0;
      count_m      <= '0;
      severe_m     <= '0;
      calm_m       <= '0;
      raised_m     <= '0;
    end else begin
      if (i_epoch_start) begin
        enable_m     <= 1'b1;
        severe_set_m <= i_cfg.severe;
        min_m        <= i_cfg.min_level;
        max_m        <= i_cfg.max_level;
        if (period_m <= 9'd1) begin
          period_m <= (i_cfg.period == '0) ? 9'd256 : {1'b0, i_cfg.period};
        end else begin
          period_m <= period_m - 9'd1;
        end
      end
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!i_epoch_start && !enable_m) begin
          count_m[k]  <= '0;
          severe_m[k] <= 1'b0;
        end else if (raise[k] || period_end) begin
          count_m[k]  <= gb_count_t'(i_cross[k]);
          severe_m[k] <= trip_now[k];
        end else begin
          count_m[k]  <= (count_m[k] == 8'd255) ? 8'd255 : count_m[k] + gb_count_t'(i_cross[k]);
          severe_m[k] <= severe_m[k] || trip_now[k];
        end
        if (raise[k]) begin
          calm_m[k]   <= '0;
          raised_m[k] <= !period_end;
        end else if (period_end) begin
          calm_m[k]   <= (calm_period[k] && !calm_reached[k]) ? calm_m[k] + 4'd1 : '0;
          raised_m[k] <= 1'b0;
        end
      end
    end
  end

  // Proof history of the cycle before
  logic                     valid_d1_r;
  logic                     boundary_d1_r;
  logic                     enable_d1_r;
  gb_level_t                max_d1_r;
  gb_level_t                lo_d1_r;
  gb_level_t [NCLUSTER-1:0] level_d1_r;
  logic      [NCLUSTER-1:0] period_end_d1_r;
  logic      [NCLUSTER-1:0] severe_d1_r;
  logic      [NCLUSTER-1:0] count_rule_d1_r;
  logic      [NCLUSTER-1:0] calm_reached_d1_r;
  gb_calm_t                 calm_set_d1_r;

  always_ff @(posedge i_clk) begin
    valid_d1_r        <= i_rst_n && !first_r;
    boundary_d1_r     <= i_epoch_start;
    enable_d1_r       <= i_cfg.enable;
    max_d1_r          <= i_cfg.max_level;
    lo_d1_r           <= lo_now;
    level_d1_r        <= level;
    period_end_d1_r   <= {NCLUSTER{period_end}};
    severe_d1_r       <= severe_m;
    count_rule_d1_r   <= raise & ~severe_m;
    calm_reached_d1_r <= calm_reached;
    calm_set_d1_r     <= i_cfg.calm;
  end

  // Restate each domain level from its clusters
  logic [NV-1:0] dom_ok;

  always_comb begin
    for (int d = 0; d < NV; d++) begin
      logic above;
      logic matched;
      above   = 1'b0;
      matched = 1'b0;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (k * CLUSTER_CORES < (d + 1) * CORES_PER_V && (k + 1) * CLUSTER_CORES > d * CORES_PER_V) begin
          if (level[k] > dom_level[d]) above = 1'b1;
          if (level[k] == dom_level[d]) matched = 1'b1;
        end
      end
      dom_ok[d] = !above && matched;
    end
  end

  // Level properties in every cycle after the reset cycle
  always_comb begin
    if (!first_r && i_rst_n) begin
      for (int k = 0; k < NCLUSTER; k++) begin
        // Range of the settings in force
        assert (level[k] <= max_m && (level[k] >= min_m || level[k] == max_m));

        // Changes only in the cycle after a boundary
        assert (!valid_d1_r || level[k] == level_d1_r[k] || boundary_d1_r);

        // Falls to GB_MAX, or by one at a period end after GB_CALM calm periods
        assert (!valid_d1_r || level[k] >= level_d1_r[k] || level[k] == max_d1_r
            || (level[k] + 2'd1 == level_d1_r[k] && period_end_d1_r[k] && calm_reached_d1_r[k]));

        // Rises on a severe flag to GB_MAX, on a count by one, to the minimum, or with enable off
        assert (!valid_d1_r || level[k] <= level_d1_r[k]
            || (enable_d1_r && severe_d1_r[k] && level[k] == max_d1_r)
            || (count_rule_d1_r[k] && level[k] == level_d1_r[k] + 2'd1)
            || level[k] == lo_d1_r || (!enable_d1_r && level[k] == max_d1_r));

        // Counts, flags and calm counts follow the model
        assert (count[k] == count_m[k]);
        assert (severe[k] == severe_m[k]);
        assert (calm[k] == calm_m[k]);
        assert (u_dut.raised_r[k] == raised_m[k]);
      end
      for (int d = 0; d < NV; d++) begin
        assert (dom_ok[d]);
      end
      assert (period_left == period_m);
      assert (u_dut.cfg_enable_r == enable_m);
      assert (u_dut.cfg_severe_r == severe_set_m);

      // Pulses only in the cycle after a boundary
      assert (valid_d1_r && boundary_d1_r || (raise_evt == '0 && lower_evt == '0 && !max_evt));
    end
  end

  // Show the rules alive: a severe raise to 3, a lowering after three calm periods, a count
  // raise and enable off at 3
  always_comb begin
    if (!first_r && i_rst_n && valid_d1_r) begin
      cover (level_d1_r[0] == 2'd0 && level[0] == 2'd3 && severe_d1_r[0] && max_evt == 1'b0);
      cover (lower_evt[1] && level[1] == 2'd1 && level_d1_r[1] == 2'd2 && calm_set_d1_r >= 4'd3);
      cover (count_rule_d1_r[2] && level[2] == 2'd2 && level_d1_r[2] == 2'd1);
      cover (!enable_d1_r && boundary_d1_r && level == {NCLUSTER{2'd3}} && level_d1_r[3] == 2'd1);
    end
  end

endmodule
