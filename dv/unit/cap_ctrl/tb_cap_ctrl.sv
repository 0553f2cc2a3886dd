// Capping controller unit testbench
`include "lat_unit_tb.svh"

module tb_cap_ctrl;
  import lat_cfg_pkg::*;
  import lat_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int LATENCY = 32;
  localparam int MW_W = $bits(mw_t);
  localparam longint HEADROOM_TOP = 64'sd8388607;
  localparam longint HEADROOM_BOTTOM = -64'sd8388608;

  // Clock and reset
  logic clk;
  logic rst_n;
  lat_unit_clock #(.HALF_PERIOD_PS(1000)) u_clock (.o_clk(clk));

  // Stimulus
  cap_cfg_t cfg;
  ct_cfg_t ct_cfg;
  logic avg_valid;
  mw_t fast_mw;
  mw_t short_mw;
  mw_t long_mw;
  cur_code_t [NRAIL-1:0] cur_latest;
  therm_code_t [NCLUSTER-1:0] therm_latest;
  mw_t floor_sum;

  // Results
  logic valid;
  mw_t grant_mw;
  integ_t integ;
  headroom_t headroom;
  logic [4:0] bind_idx;
  logic sat_hi;
  logic sat_lo;

  lat_cap_ctrl u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_ct_cfg      (ct_cfg),
      .i_avg_valid   (avg_valid),
      .i_fast_mw     (fast_mw),
      .i_short_mw    (short_mw),
      .i_long_mw     (long_mw),
      .i_cur_latest  (cur_latest),
      .i_therm_latest(therm_latest),
      .i_floor_sum   (floor_sum),
      .o_valid       (valid),
      .o_grant_mw    (grant_mw),
      .o_integ       (integ),
      .o_headroom    (headroom),
      .o_bind        (bind_idx),
      .o_sat_hi      (sat_hi),
      .o_sat_lo      (sat_lo)
  );

  // Test settings
  string mode;
  int runs;
  int seed;
  int errors;
  int checks;
  longint cycle_count;
  longint watchdog_limit;

  // Reference model state and the pending expectation
  longint model_integ;
  longint exp_grant;
  longint exp_integ;
  longint exp_headroom;
  int exp_bind;
  bit exp_sat_hi;
  bit exp_sat_lo;
  longint exp_lo;
  longint exp_hi;
  longint due_cycle;

  // Random helpers
  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Reference run, written from the specification with 64-bit integers
  task automatic model_run();
    longint diff;
    longint h;
    longint e;
    longint lo;
    longint hi;
    longint u;
    longint g;
    longint s;
    bit hold;
    int bind_found;
    e = HEADROOM_TOP;
    bind_found = 31;
    for (int i = 0; i < NLIMIT; i++) begin
      if (i < 3) begin
        diff = longint'(cfg.limit_mw[i]);
        diff -= (i == 0) ? longint'(fast_mw) : (i == 1) ? longint'(short_mw) : longint'(long_mw);
      end else if (i < 7) begin
        diff = longint'(ct_cfg.cur_limit[i-3]) - longint'(cur_latest[i-3]);
      end else begin
        diff = longint'(ct_cfg.therm_limit[i-7]) - longint'(therm_latest[i-7]);
      end
      h = (diff * longint'(cfg.gain[i])) >>> 8;
      h = max2(min2(h, HEADROOM_TOP), HEADROOM_BOTTOM);
      if (cfg.limit_en[i] && (bind_found == 31 || h < e)) begin
        e = h;
        bind_found = i;
      end
    end
    lo = max2(longint'(cfg.min_mw), longint'(floor_sum));
    hi = min2(longint'(cfg.max_mw), longint'(cfg.limit_mw[0]));
    if (lo > hi) lo = hi;
    u = model_integ + longint'(cfg.kp) * e;
    g = u >>> 12;
    exp_sat_hi = g > hi;
    exp_sat_lo = g < lo;
    exp_grant = max2(min2(g, hi), lo);
    hold = (exp_sat_hi && e > 0) || (exp_sat_lo && e < 0);
    s = hold ? model_integ : model_integ + longint'(cfg.ki) * e;
    model_integ = max2(min2(s, hi * 4096), lo * 4096);
    exp_integ = model_integ;
    exp_headroom = e;
    exp_bind = bind_found;
    exp_lo = lo;
    exp_hi = hi;
  endtask

  // Random settings and measurements
  task automatic randomize_inputs();
    fast_mw  = mw_t'($urandom);
    short_mw = mw_t'($urandom);
    long_mw  = mw_t'($urandom);
    for (int r = 0; r < NRAIL; r++) cur_latest[r] = cur_code_t'($urandom);
    for (int k = 0; k < NCLUSTER; k++) therm_latest[k] = therm_code_t'($urandom);
    floor_sum = mw_t'(rand_range(0, 300000));
  endtask

  task automatic randomize_settings();
    for (int i = 0; i < NLIMIT_PWR; i++) cfg.limit_mw[i] = mw_t'(rand_range(0, 400000));
    if (($urandom % 8) == 0) cfg.limit_mw[0] = mw_t'($urandom);
    cfg.limit_en = NLIMIT'({$urandom, $urandom});
    if (($urandom % 8) == 0) cfg.limit_en = '0;
    for (int i = 0; i < NLIMIT; i++) begin
      case ($urandom % 5)
        0: cfg.gain[i] = 16'hFFFF;
        1: cfg.gain[i] = 16'h0100;
        2: cfg.gain[i] = 16'h0000;
        default: cfg.gain[i] = gain_t'($urandom);
      endcase
    end
    // Give every limit the same scaled headroom now and then to check ties
    if (($urandom % 8) == 0) cfg.gain = '0;
    cfg.kp = 16'($urandom);
    cfg.ki = (($urandom % 4) == 0) ? 16'($urandom) : 16'(rand_range(0, 2048));
    cfg.min_mw = mw_t'(rand_range(0, 100000));
    cfg.max_mw = (($urandom % 2) == 0) ? 20'hFFFFF : mw_t'(rand_range(0, 500000));
    for (int r = 0; r < NRAIL; r++) ct_cfg.cur_limit[r] = cur_code_t'($urandom);
    for (int k = 0; k < NCLUSTER; k++) ct_cfg.therm_limit[k] = therm_code_t'($urandom);
  endtask

  // Settings for the directed scenarios, step n of a run sequence
  task automatic directed_settings(int step);
    cfg = '0;
    ct_cfg = '0;
    fast_mw = '0;
    short_mw = '0;
    long_mw = '0;
    cur_latest = '0;
    therm_latest = '0;
    floor_sum = '0;
    cfg.gain = {NLIMIT{16'h0100}};
    cfg.kp = 16'h0800;
    cfg.ki = 16'h0400;
    cfg.max_mw = 20'hFFFFF;
    case (mode)
      "floor": begin
        // Fast limit exceeded while every core sits at its floor, then a load drop
        cfg.limit_mw[0] = 20'd200000;
        cfg.limit_en = NLIMIT'(1);
        floor_sum = 20'd150000;
        fast_mw = (step < runs / 2) ? 20'd260000 : 20'd120000;
      end
      "windup0", "windup1": begin
        // Large headroom held for every run
        cfg.limit_mw[0] = 20'hFFFFF;
        cfg.limit_en = NLIMIT'(1);
        cfg.gain[0] = 16'hFFFF;
        cfg.kp = (step % 2 == 0) ? 16'h0000 : 16'h0001;
        cfg.ki = (mode == "windup0") ? 16'h0000 : 16'h0001;
        cfg.min_mw = (mode == "windup0") ? 20'd1000 : 20'd0;
      end
      "none": begin
        cfg.limit_mw = {3{20'd100000}};
        cfg.limit_en = '0;
        cfg.min_mw = 20'd5000;
        cfg.max_mw = 20'd300000;
        fast_mw = 20'd200000;
      end
      default: begin
      end
    endcase
  endtask

  // Count cycles and stop a run that never finishes
  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(watchdog_limit),
      .o_cycle(cycle_count)
  );

  // Compare the outputs with the expectation in the cycle they are due
  logic [MW_W+INTEG_W+HEADROOM_W+6:0] held_outputs = '0;

  task automatic check_outputs(longint now);
    logic [MW_W+INTEG_W+HEADROOM_W+6:0] outputs;
    outputs = {grant_mw, integ, headroom, bind_idx, sat_hi, sat_lo};
    if (!valid && rst_n && outputs != held_outputs) begin
      $display("TEST FAILED: outputs changed without o_valid at cycle %0d", now);
      errors++;
    end
    held_outputs = outputs;
    if (valid && now != due_cycle) begin
      $display("TEST FAILED: o_valid at cycle %0d, expected at %0d", now, due_cycle);
      errors++;
    end
    if (now == due_cycle) begin
      if (!valid) begin
        $display("TEST FAILED: no o_valid at cycle %0d", now);
        errors++;
      end
      if (longint'(grant_mw) != exp_grant || longint'(integ) != exp_integ
          || longint'(headroom) != exp_headroom || int'(bind_idx) != exp_bind
          || sat_hi != exp_sat_hi || sat_lo != exp_sat_lo) begin
        $display("TEST FAILED: run %0d grant %0d integ %0d e %0d bind %0d hi %0b lo %0b", checks,
                 grant_mw, integ, headroom, bind_idx, sat_hi, sat_lo);
        $display("             expected grant %0d integ %0d e %0d bind %0d hi %0b lo %0b",
                 exp_grant, exp_integ, exp_headroom, exp_bind, exp_sat_hi, exp_sat_lo);
        errors++;
      end
      if (longint'(grant_mw) < exp_lo || longint'(grant_mw) > exp_hi) begin
        $display("TEST FAILED: grant %0d outside %0d..%0d", grant_mw, exp_lo, exp_hi);
        errors++;
      end
      if (longint'(integ) < exp_lo * 4096 || longint'(integ) > exp_hi * 4096) begin
        $display("TEST FAILED: integrator %0d outside its clamp", integ);
        errors++;
      end
      checks++;
    end
  endtask

  // One run: start strobe, optional ignored strobes, then the gap
  task automatic do_run(int step, int gap, bit extra_strobe);
    longint now;
    if (mode == "random" || mode == "reset") begin
      randomize_settings();
      randomize_inputs();
    end else begin
      directed_settings(step);
    end
    check_outputs(cycle_count);
    avg_valid = 1'b1;
    now = cycle_count;
    model_run();
    due_cycle = now + LATENCY;
    for (int k = 0; k < gap; k++) begin
      @(posedge clk);
      #0.1;
      avg_valid = 1'b0;
      // Inputs move after the start cycle and must not matter
      randomize_inputs();
      if (mode == "random" || mode == "reset") randomize_settings();
      if (extra_strobe && k == 5) avg_valid = 1'b1;
      if (k < gap - 1) check_outputs(cycle_count);
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    avg_valid = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      #0.1;
      if (valid || grant_mw != '0 || integ != '0 || sat_hi || sat_lo || headroom != '0
          || bind_idx != 5'd31) begin
        $display("TEST FAILED: outputs not at reset value during reset");
        errors++;
      end
    end
    rst_n = 1'b1;
    model_integ = 0;
    held_outputs = {grant_mw, integ, headroom, bind_idx, sat_hi, sat_lo};
  endtask

  initial begin
    int gap;
    bit recovered;
    longint max_integ;
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    if (!$value$plusargs("RUNS=%d", runs)) runs = 200;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    due_cycle = -1;
    model_integ = 0;
    watchdog_limit = longint'(runs + 4) * 200;
    $display("tb_cap_ctrl: mode %s, %0d runs, seed %0d", mode, runs, seed);
    cfg = '0;
    ct_cfg = '0;
    randomize_inputs();
    apply_reset(3);

    recovered = 1'b0;
    max_integ = 0;
    for (int step = 0; step < runs; step++) begin
      // Minimum gap restarts in the cycle of the result
      gap = (($urandom % 4) == 0) ? LATENCY : int'(rand_range(LATENCY + 1, 80));
      do_run(step, gap, ($urandom % 4) == 0);

      if ((step % 50) == 0) begin
        $display("run %0d: grant %0d integ %0d e %0d bind %0d", step, grant_mw, integ, headroom,
                 bind_idx);
      end
      max_integ = max2(max_integ, longint'(integ));
      if (mode == "floor" && step >= runs / 2 && !sat_lo && grant_mw > floor_sum) recovered = 1'b1;
      if (mode == "reset" && step == runs / 2) begin
        $display("reset in mid-run");
        check_outputs(cycle_count);
        avg_valid = 1'b1;
        randomize_inputs();
        repeat (10) begin
          @(posedge clk);
          #0.1;
          avg_valid = 1'b0;
        end
        apply_reset(5);
        due_cycle = -1;
      end
    end
    repeat (LATENCY + 2) begin
      check_outputs(cycle_count);
      @(posedge clk);
      #0.1;
    end

    // Scenario goals on top of the model comparison
    if (mode == "floor" && !recovered) begin
      $display("TEST FAILED: the loop did not leave the floor after the load drop");
      errors++;
    end
    if (mode == "windup1" && max_integ != longint'(20'hFFFFF) * 4096) begin
      $display("TEST FAILED: integrator peaked at %0d, expected the top clamp", max_integ);
      errors++;
    end
    if (mode == "windup0" && max_integ != 1000 * 4096) begin
      $display("TEST FAILED: integrator moved to %0d with Ki 0", max_integ);
      errors++;
    end
    if (mode == "none" && (bind_idx != 5'd31 || headroom != headroom_t'(HEADROOM_TOP))) begin
      $display("TEST FAILED: no limit enabled but bind %0d e %0d", bind_idx, headroom);
      errors++;
    end
    if (checks < runs / 2) begin
      $display("TEST FAILED: only %0d runs checked", checks);
      errors++;
    end
    lat_unit_pkg::finish_test(errors, $sformatf("%0d runs matched", checks));
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
