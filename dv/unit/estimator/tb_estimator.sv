// Power estimator unit testbench
`include "lat_unit_tb.svh"

module tb_estimator;
  import lat_cfg_pkg::*;
  import lat_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int RESULT_CYCLE = 292;
  localparam int FIRST_BEAT_CYCLE = 22;
  localparam longint unsigned MW_LIMIT = 64'hFFFFF;

  // Clock and reset
  logic clk;
  logic rst_n;
  lat_unit_clock #(.HALF_PERIOD_PS(1000)) u_clock (.o_clk(clk));

  // Stimulus
  est_cfg_t cfg;
  logic epoch_start;
  epoch_cycle_t epoch_cycle;
  tlm_beat_t beat;
  vrep_t [NV-1:0] vrep;
  therm_code_t [NCLUSTER-1:0] therm;
  logic [NCORE-1:0] core_pg;

  // Results
  logic valid;
  mw_t total_mw;
  mw_t dyn_mw;
  mw_t leak_mw;

  lat_estimator u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_epoch_start(epoch_start),
      .i_epoch_cycle(epoch_cycle),
      .i_beat       (beat),
      .i_vrep       (vrep),
      .i_therm_code (therm),
      .i_core_pg    (core_pg),
      .o_valid      (valid),
      .o_total_mw   (total_mw),
      .o_dyn_mw     (dyn_mw),
      .o_leak_mw    (leak_mw)
  );

  // Test settings
  string mode;
  int epochs;
  int seed;
  int errors;
  int checks;
  longint watchdog_limit;

  // Stimulus of the epoch being computed
  int unsigned count_tab[NSLOT][2];
  bit slot_valid[NSLOT];
  bit slot_absent[NSLOT];
  bit [NCORE-1:0] pg_at_boundary;
  therm_code_t therm_at_boundary[NCLUSTER];

  // Expected results of the epoch being computed
  longint unsigned exp_dyn;
  longint unsigned exp_leak;
  longint unsigned exp_total;
  int valid_seen;
  int epoch_index;

  // Random helpers
  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // Weight of one event, blended as written in the specification
  function automatic longint unsigned blended_weight(int core, int event_id);
    int domain;
    longint unsigned n;
    longint unsigned w_old;
    longint unsigned w_new;
    domain = core / CORES_PER_V;
    n = longint'(vrep[domain].n_old);
    if (n > 1024) n = 1024;
    w_old = longint'(cfg.weight[vrep[domain].old_idx][event_id]);
    w_new = longint'(cfg.weight[vrep[domain].new_idx][event_id]);
    return (w_old * n + w_new * (1024 - n)) / 1024;
  endfunction

  // Leakage of one core, the four-corner bilinear form
  function automatic longint unsigned core_leak(int core);
    int domain;
    int v;
    int t;
    int i;
    int i1;
    int j;
    int j1;
    longint unsigned fv;
    longint unsigned ft;
    longint unsigned bracket;
    domain = core / CORES_PER_V;
    v = int'(vrep[domain].vcode);
    t = int'(therm_at_boundary[core/4]);
    i = v / 16;
    fv = longint'(v % 16);
    j = t / 128;
    ft = longint'(t % 128);
    i1 = (i + 1 > 15) ? 15 : i + 1;
    j1 = (j + 1 > 7) ? 7 : j + 1;
    bracket = longint'(cfg.leak[i][j]) * (16 - fv) * (128 - ft)
        + longint'(cfg.leak[i1][j]) * fv * (128 - ft)
        + longint'(cfg.leak[i][j1]) * (16 - fv) * ft
        + longint'(cfg.leak[i1][j1]) * fv * ft;
    return bracket / 2048;
  endfunction

  // Expected results from the stimulus of this epoch
  task automatic compute_expected();
    longint unsigned acc;
    longint unsigned leak_sum;
    acc = 0;
    for (int s = 0; s < NSLOT; s++) begin
      if (slot_valid[s] && !slot_absent[s]) begin
        for (int k = 0; k < 2; k++) begin
          acc += longint'(count_tab[s][k]) * blended_weight(s / 4, 2 * (s % 4) + k);
        end
      end
    end
    exp_dyn = (acc * longint'(cfg.dyn_scale)) / (64'd1 << 24);
    if (exp_dyn > MW_LIMIT) exp_dyn = MW_LIMIT;
    leak_sum = 0;
    for (int c = 0; c < NCORE; c++) begin
      if (!pg_at_boundary[c]) leak_sum += core_leak(c);
    end
    exp_leak = (leak_sum * longint'(cfg.leak_scale)) / (64'd1 << 16);
    if (exp_leak > MW_LIMIT) exp_leak = MW_LIMIT;
    exp_total = exp_dyn + exp_leak;
    if (exp_total > MW_LIMIT) exp_total = MW_LIMIT;
  endtask

  // New tables for the next epoch
  task automatic new_tables();
    for (int p = 0; p < NPSTATE; p++) begin
      for (int e = 0; e < NEVENT; e++) begin
        cfg.weight[p][e] = (mode == "max") ? 12'hFFF : est_weight_t'($urandom);
      end
    end
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j < 8; j++) begin
        cfg.leak[i][j] = (mode == "max") ? 16'hFFFF : leak_entry_t'($urandom);
      end
    end
    case ($urandom % 4)
      0: cfg.dyn_scale = 16'($urandom);
      1: cfg.dyn_scale = 16'(rand_range(0, 3));
      default: cfg.dyn_scale = 16'(rand_range(0, 600));
    endcase
    cfg.leak_scale = (($urandom % 4) == 0) ? 16'($urandom) : 16'(rand_range(0, 30000));
    if (mode == "max") begin
      cfg.dyn_scale  = ((epoch_index % 2) == 0) ? 16'd1 : 16'hFFFF;
      cfg.leak_scale = ((epoch_index % 2) == 0) ? 16'd1 : 16'hFFFF;
    end
  endtask

  // New voltage report, counts and absent marks for the next epoch
  task automatic new_epoch_data();
    for (int d = 0; d < NV; d++) begin
      vrep[d].old_idx = pstate_t'($urandom);
      vrep[d].new_idx = pstate_t'($urandom);
      vrep[d].vcode   = vcode_t'($urandom);
      if (($urandom % 3) == 0) vrep[d].vcode[7:4] = 4'hF;
      case ($urandom % 6)
        0: vrep[d].n_old = 11'd1024;
        1: vrep[d].n_old = 11'd0;
        2: vrep[d].n_old = 11'(rand_range(1025, 2047));
        default: vrep[d].n_old = 11'(rand_range(1, 1023));
      endcase
      if (mode == "vchange") begin
        while (vrep[d].new_idx == vrep[d].old_idx) vrep[d].new_idx = pstate_t'($urandom);
        vrep[d].n_old = 11'(rand_range(1, 1023));
      end
      if (mode == "max") begin
        vrep[d].old_idx = 4'd15;
        vrep[d].new_idx = 4'd15;
        vrep[d].n_old   = 11'd1024;
        vrep[d].vcode   = 8'hFF;
      end
    end
    for (int s = 0; s < NSLOT; s++) begin
      slot_valid[s]  = ($urandom % 16) != 0;
      slot_absent[s] = ($urandom % 10) == 0;
      for (int k = 0; k < 2; k++) begin
        case ($urandom % 4)
          0: count_tab[s][k] = 0;
          1: count_tab[s][k] = 16'hFFFF;
          default: count_tab[s][k] = $urandom % 65536;
        endcase
      end
      if (mode == "max") begin
        slot_valid[s]   = 1'b1;
        slot_absent[s]  = 1'b0;
        count_tab[s][0] = 16'hFFFF;
        count_tab[s][1] = 16'hFFFF;
      end
    end
  endtask

  // Drive one cycle of stimulus, called just after a rising edge
  task automatic drive_cycle(int cycle);
    int s;
    epoch_cycle = epoch_cycle_t'(cycle);
    epoch_start = (cycle == 0);
    beat = '0;
    s = cycle - FIRST_BEAT_CYCLE;
    if (s >= 0 && s < NSLOT) begin
      beat.valid  = slot_valid[s];
      beat.slot   = 8'(s);
      beat.absent = slot_absent[s];
      beat.data   = {16'(count_tab[s][1]), 16'(count_tab[s][0])};
      if (!slot_valid[s]) beat.data = $urandom;
    end else if ((cycle == 0 || cycle == 280 || cycle == 285 || cycle == 700) && mode != "max") begin
      // Out-of-window beats must be ignored
      beat.valid = 1'b1;
      beat.slot  = 8'($urandom);
      beat.data  = $urandom;
    end

    // Gating and temperature move freely away from the boundary
    if (cycle != 0 && ($urandom % 8) == 0) begin
      core_pg = {$urandom, $urandom};
      for (int k = 0; k < NCLUSTER; k++) begin
        therm[k] = therm_code_t'($urandom);
        if (($urandom % 3) == 0) therm[k][9:7] = 3'd7;
      end
      if (mode == "max") begin
        core_pg = '0;
        therm   = '1;
      end
    end
  endtask

  // Check the outputs in one cycle
  mw_t held_total = '0;
  mw_t held_dyn = '0;
  mw_t held_leak = '0;

  task automatic check_cycle(int cycle);
    if (!valid && (total_mw != held_total || dyn_mw != held_dyn || leak_mw != held_leak)) begin
      $display("TEST FAILED: results changed without o_valid at epoch cycle %0d", cycle);
      errors++;
    end
    held_total = total_mw;
    held_dyn   = dyn_mw;
    held_leak  = leak_mw;
    if (valid) begin
      valid_seen++;
      if (cycle != RESULT_CYCLE) begin
        $display("TEST FAILED: o_valid at epoch cycle %0d, expected %0d", cycle, RESULT_CYCLE);
        errors++;
      end
      if (epoch_index == 0) begin
        $display("TEST FAILED: o_valid in the first epoch after reset");
        errors++;
      end
      if (longint'(dyn_mw) != exp_dyn || longint'(leak_mw) != exp_leak
          || longint'(total_mw) != exp_total) begin
        $display("TEST FAILED: epoch %0d dyn %0d leak %0d total %0d, expected %0d %0d %0d",
                 epoch_index, dyn_mw, leak_mw, total_mw, exp_dyn, exp_leak, exp_total);
        errors++;
      end
      checks++;
    end
    if (cycle == RESULT_CYCLE + 1 && epoch_index > 0 && valid_seen != 1) begin
      $display("TEST FAILED: epoch %0d had %0d results", epoch_index, valid_seen);
      errors++;
    end
  endtask

  // Count cycles and stop a run that never finishes
  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(watchdog_limit),
      .o_cycle()
  );

  // Run epochs from reset
  task automatic run_epochs(int count, int reset_at_epoch, int reset_at_cycle,
                            output bit was_reset);
    was_reset = 1'b0;
    for (epoch_index = 0; epoch_index < count; epoch_index++) begin
      valid_seen = 0;
      for (int cycle = 0; cycle < EPOCH_CYCLES; cycle++) begin
        if (epoch_index == reset_at_epoch && cycle == reset_at_cycle) begin
          was_reset = 1'b1;
          return;
        end
        drive_cycle(cycle);
        check_cycle(cycle);
        if (cycle == 0) begin
          pg_at_boundary = core_pg;
          for (int k = 0; k < NCLUSTER; k++) therm_at_boundary[k] = therm[k];
        end
        @(posedge clk);
        #0.1;
        if (cycle == 0) begin
          // Boundary commits and voltage report land with the edge
          new_tables();
          new_epoch_data();
          compute_expected();
        end
      end
      if (epoch_index > 0)
        $display(
            "epoch %0d checked: dyn %0d leak %0d total %0d mW",
            epoch_index,
            dyn_mw,
            leak_mw,
            total_mw
        );
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    epoch_start = 1'b0;
    epoch_cycle = '0;
    beat = '0;
    repeat (4) begin
      @(posedge clk);
      #0.1;
      if (valid || total_mw != '0 || dyn_mw != '0 || leak_mw != '0) begin
        $display("TEST FAILED: outputs not at reset value during reset");
        errors++;
      end
    end
    rst_n = 1'b1;
    held_total = total_mw;
    held_dyn = dyn_mw;
    held_leak = leak_mw;
  endtask

  initial begin
    bit was_reset;
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = 8;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    watchdog_limit = longint'(epochs + 4) * 2 * EPOCH_CYCLES;
    $display("tb_estimator: mode %s, %0d epochs, seed %0d, CORES_PER_V %0d", mode, epochs, seed,
             CORES_PER_V);

    cfg = '0;
    vrep = '0;
    core_pg = '0;
    therm = '0;
    epoch_index = 0;
    exp_dyn = 0;
    exp_leak = 0;
    exp_total = 0;
    new_tables();
    new_epoch_data();
    apply_reset();

    if (mode == "reset") begin
      // Reset in mid-traffic, then a clean run
      run_epochs(epochs, 2, 150, was_reset);
      if (!was_reset) begin
        $display("TEST FAILED: reset point not reached");
        errors++;
      end
      $display("reset in epoch 2 at cycle 150");
      apply_reset();
      if (valid || total_mw != '0) begin
        $display("TEST FAILED: result survived the reset");
        errors++;
      end
    end
    run_epochs(epochs, -1, -1, was_reset);

    if (checks < epochs - 1) begin
      $display("TEST FAILED: only %0d results checked", checks);
      errors++;
    end
    lat_unit_pkg::finish_test(errors, $sformatf("%0d epoch results matched", checks));
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
