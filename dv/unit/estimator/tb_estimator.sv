// Power estimator unit testbench
`include "lat_unit_tb.svh"

module tb_estimator;
  import lat_cfg_pkg::*;
  import lat_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int RESULT_CYCLE = 292;
  localparam int FIRST_BEAT_CYCLE = 22;
  localparam int WINDOW_FIRST = 1;
  localparam int WINDOW_LAST = 279;
  localparam int ACC_CHECK_CYCLE = 290;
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
  gb_scale_tab_t gb_scale;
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
      .i_gb_scale   (gb_scale),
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
  int acc_checks;
  longint watchdog_limit;

  // Stimulus of the epoch being computed
  int unsigned count_tab[NSLOT][2];
  bit slot_valid[NSLOT];
  bit slot_absent[NSLOT];

  // Beats outside the slot cycles, in or out of the collection window
  bit extra_valid[EPOCH_CYCLES];
  bit [7:0] extra_slot[EPOCH_CYCLES];
  bit extra_absent[EPOCH_CYCLES];
  bit [31:0] extra_data[EPOCH_CYCLES];
  bit [NCORE-1:0] pg_at_boundary;
  therm_code_t therm_at_boundary[NCLUSTER];

  // Expected results of the epoch being computed
  longint unsigned exp_acc;
  longint unsigned exp_dyn;
  longint unsigned exp_leak;
  longint unsigned exp_total;
  int valid_seen;
  int epoch_index;

  // What the guardband modes reached
  int scaled_pairs;
  int level_moves;
  int level_zero_pairs;
  int full_window_epochs;
  longint unsigned largest_acc;

  // Random helpers
  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // Guardband scale of one level and row, level 0 being exactly 1.0
  function automatic longint unsigned level_scale(int level, int row);
    if (level == 0) return 1024;
    return longint'(gb_scale[level][row]);
  endfunction

  // Weight of one row at one guardband level
  function automatic longint unsigned scaled_weight(int row, int level, int event_id);
    return (longint'(cfg.weight[row][event_id]) * level_scale(level, row)) / 1024;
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
    w_old = scaled_weight(int'(vrep[domain].old_idx), int'(vrep[domain].old_level), event_id);
    w_new = scaled_weight(int'(vrep[domain].new_idx), int'(vrep[domain].new_level), event_id);
    return (w_old * n + w_new * (1024 - n)) / 1024;
  endfunction

  // Dynamic sum of one beat
  function automatic longint unsigned beat_sum(int slot, bit absent, int unsigned count0,
                                               int unsigned count1);
    longint unsigned term0;
    longint unsigned term1;
    if (absent) return 0;
    term0 = longint'(count0) * blended_weight(slot / 4, 2 * (slot % 4));
    term1 = longint'(count1) * blended_weight(slot / 4, 2 * (slot % 4) + 1);
    return term0 + term1;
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

  // Count the guardband cases that a checked epoch carries
  function automatic void count_guardband_cases();
    int n;
    bit full_window;
    for (int d = 0; d < NV; d++) begin
      n = (vrep[d].n_old > 1024) ? 1024 : int'(vrep[d].n_old);
      if (n > 0 && vrep[d].old_level != 0) scaled_pairs++;
      if (n < 1024 && vrep[d].new_level != 0) scaled_pairs++;
      if (n > 0 && n < 1024 && vrep[d].old_level != vrep[d].new_level) level_moves++;
      if (n > 0 && vrep[d].old_level == 0 && gb_scale[1][vrep[d].old_idx] != 12'd1024)
        level_zero_pairs++;
      if (n < 1024 && vrep[d].new_level == 0 && gb_scale[1][vrep[d].new_idx] != 12'd1024)
        level_zero_pairs++;
    end
    full_window = 1'b1;
    for (int c = WINDOW_FIRST; c <= WINDOW_LAST; c++) begin
      if ((c < FIRST_BEAT_CYCLE || c >= FIRST_BEAT_CYCLE + NSLOT) && !extra_valid[c])
        full_window = 1'b0;
    end
    if (full_window) full_window_epochs++;
  endfunction

  // Expected results from the stimulus of this epoch
  task automatic compute_expected();
    longint unsigned acc;
    longint unsigned top_scale;
    longint unsigned leak_sum;
    acc = 0;
    for (int s = 0; s < NSLOT; s++) begin
      if (slot_valid[s]) acc += beat_sum(s, slot_absent[s], count_tab[s][0], count_tab[s][1]);
    end
    for (int c = WINDOW_FIRST; c <= WINDOW_LAST; c++) begin
      if (extra_valid[c]) begin
        acc += beat_sum(
            int'(extra_slot[c]),
            extra_absent[c],
            int'(extra_data[c][15:0]),
            int'(extra_data[c][31:16])
        );
      end
    end
    if (acc > largest_acc) largest_acc = acc;
    exp_acc = acc;
    if (epoch_index > 0) count_guardband_cases();

    // Keep the guardband epochs off the dynamic limit
    // The scale is drawn from the sum, so that a wrong weight changes the result
    // instead of vanishing under the saturation.
    if (guardband_mode() && mode != "gb_max" && acc > 0) begin
      top_scale = ((64'd1 << 44) - 1) / acc;
      if (top_scale > 65535) top_scale = 65535;
      cfg.dyn_scale = 16'(rand_range(int'(top_scale / 2), int'(top_scale)));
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

  // Guardband scale of one table entry
  // The level-0 mode keeps every entry off 1.0, so that a level-0 weight taken
  // through the table instead of at exactly 1.0 shows in the result.
  function automatic gb_scale_t random_scale();
    gb_scale_t scale;
    if (mode == "gb_max") return 12'hFFF;
    case ($urandom % 8)
      0: scale = 12'hFFF;
      1: scale = 12'd0;
      2: scale = 12'd1024;
      3, 4: scale = gb_scale_t'($urandom);
      default: scale = 12'(rand_range(1024, 1800));
    endcase
    if (mode == "gb_level0" && scale == 12'd1024) scale = 12'd1023;
    return scale;
  endfunction

  // Guardband level of one side of a voltage report
  function automatic gb_level_t random_level();
    return (($urandom % 3) == 0) ? 2'd0 : gb_level_t'(rand_range(1, 3));
  endfunction

  function automatic bit guardband_mode();
    return mode == "gb_random" || mode == "gb_change" || mode == "gb_max" || mode == "gb_level0";
  endfunction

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
    for (int l = 1; l < GB_LEVELS; l++) begin
      for (int p = 0; p < NPSTATE; p++) begin
        gb_scale[l][p] = random_scale();
      end
    end
    if (mode == "gb_max") begin
      for (int p = 0; p < NPSTATE; p++) begin
        for (int e = 0; e < NEVENT; e++) cfg.weight[p][e] = 12'hFFF;
      end
    end
    if (mode == "max" || mode == "gb_max") begin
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

      // Guardband levels, 0 outside the guardband modes
      vrep[d].old_level = 2'd0;
      vrep[d].new_level = 2'd0;
      case (mode)
        "gb_random": begin
          vrep[d].old_level = random_level();
          vrep[d].new_level = (($urandom % 2) == 0) ? vrep[d].old_level : random_level();
        end
        "gb_change": begin
          vrep[d].new_idx = (($urandom % 2) == 0) ? vrep[d].old_idx : pstate_t'($urandom);
          vrep[d].old_level = gb_level_t'($urandom);
          vrep[d].new_level = vrep[d].old_level + gb_level_t'(rand_range(1, 3));
          vrep[d].n_old = 11'(rand_range(1, 1023));
        end
        "gb_max": begin
          vrep[d].old_idx = 4'd15;
          vrep[d].new_idx = 4'd15;
          vrep[d].old_level = 2'd3;
          vrep[d].new_level = 2'd3;
          vrep[d].vcode = 8'hFF;
        end
        "gb_level0": begin
          vrep[d].n_old = 11'(rand_range(1, 1023));
          case ($urandom % 3)
            0: ;
            1: vrep[d].new_level = gb_level_t'(rand_range(1, 3));
            default: vrep[d].old_level = gb_level_t'(rand_range(1, 3));
          endcase
        end
        default: ;
      endcase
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
      if (mode == "max" || mode == "gb_max") begin
        slot_valid[s]   = 1'b1;
        slot_absent[s]  = 1'b0;
        count_tab[s][0] = 16'hFFFF;
        count_tab[s][1] = 16'hFFFF;
      end
    end

    // Beats outside the slot cycles
    for (int c = 0; c < EPOCH_CYCLES; c++) begin
      extra_valid[c]  = 1'b0;
      extra_slot[c]   = 8'($urandom);
      extra_absent[c] = 1'b0;
      extra_data[c]   = $urandom;
    end
    if (mode != "max" && mode != "gb_max") begin
      extra_valid[280] = 1'b1;
      extra_valid[285] = 1'b1;
      extra_valid[700] = 1'b1;
    end

    // Duplicate beats at the window edges
    if (mode == "gb_random") begin
      for (int c = WINDOW_FIRST; c <= WINDOW_LAST; c++) begin
        if ((c < FIRST_BEAT_CYCLE || c >= FIRST_BEAT_CYCLE + NSLOT) && ($urandom % 4) == 0) begin
          extra_valid[c]  = 1'b1;
          extra_absent[c] = ($urandom % 10) == 0;
        end
      end
    end

    // A full-count beat in every cycle outside the slot cycles
    if (mode == "gb_max") begin
      for (int c = 1; c < EPOCH_CYCLES; c++) begin
        if (c < FIRST_BEAT_CYCLE || c >= FIRST_BEAT_CYCLE + NSLOT) begin
          extra_valid[c] = 1'b1;
          extra_data[c]  = '1;
        end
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
    end else if (extra_valid[cycle]) begin
      beat.valid  = 1'b1;
      beat.slot   = extra_slot[cycle];
      beat.absent = extra_absent[cycle];
      beat.data   = extra_data[cycle];
    end else if (cycle == 0 && mode != "max") begin
      // Out-of-window beats must be ignored
      beat.valid = 1'b1;
      beat.slot  = 8'($urandom);
      beat.data  = (mode == "gb_max") ? '1 : $urandom;
    end

    // Gating and temperature move freely away from the boundary
    if (cycle != 0 && ($urandom % 8) == 0) begin
      core_pg = {$urandom, $urandom};
      for (int k = 0; k < NCLUSTER; k++) begin
        therm[k] = therm_code_t'($urandom);
        if (($urandom % 3) == 0) therm[k][9:7] = 3'd7;
      end
      if (mode == "max" || mode == "gb_max") begin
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
    // The dynamic sum is read inside the design, because the milliwatt result
    // drops its low bits.
    if (cycle == ACC_CHECK_CYCLE) begin
      if (longint'(u_dut.dyn_acc_r) != exp_acc) begin
        $display("TEST FAILED: epoch %0d dynamic sum %0d, expected %0d", epoch_index,
                 u_dut.dyn_acc_r, exp_acc);
        errors++;
      end
      acc_checks++;
    end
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
    bit exercised;
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = 8;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    acc_checks = 0;
    watchdog_limit = longint'(epochs + 4) * 2 * EPOCH_CYCLES;
    $display("tb_estimator: mode %s, %0d epochs, seed %0d, CORES_PER_V %0d", mode, epochs, seed,
             CORES_PER_V);

    cfg = '0;
    vrep = '0;
    core_pg = '0;
    therm = '0;
    epoch_index = 0;
    exp_acc = 0;
    exp_dyn = 0;
    exp_leak = 0;
    exp_total = 0;
    scaled_pairs = 0;
    level_moves = 0;
    level_zero_pairs = 0;
    full_window_epochs = 0;
    largest_acc = 0;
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
    $display("guardband: %0d scaled pairs, %0d level moves, %0d level-0 pairs off 1.0",
             scaled_pairs, level_moves, level_zero_pairs);
    $display("largest dynamic sum %0d, %0d epochs with a beat in every window cycle", largest_acc,
             full_window_epochs);

    // Require what each guardband mode was written for
    case (mode)
      "gb_random": exercised = scaled_pairs > 0 && level_moves > 0;
      "gb_change": exercised = level_moves >= NV * (epochs - 1);
      "gb_max": exercised = largest_acc >= (64'd1 << 39) && full_window_epochs == epochs - 1;
      "gb_level0": exercised = scaled_pairs > 0 && level_zero_pairs > 0;
      default: exercised = 1'b1;
    endcase
    lat_unit_pkg::finish_test(errors, $sformatf(
                              "%0d epoch results and %0d dynamic sums matched", checks, acc_checks),
                              exercised);
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
