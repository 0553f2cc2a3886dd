// One-cycle reset after a taken GB_STEP write
class test_reset_gb_step extends test_reset_write_base;

  localparam int STEP = 5;
  localparam int LEVEL = 1;

  // Epoch cycle of the first level move of epoch 1
  localparam int MOVE_CYCLE = EPOCH + 647;

  string place;

  // Fixed level 1 from boundary 1, manual target P0 and the sequencer on, enable in a given cycle
  task program_level_move(longint unsigned enable_cycle, output longint unsigned enable_tick);
    write("GB_MAX", LEVEL);
    write("ALLOC_MANUAL", 1);
    write("LIM_COMMIT", 1);
    if (enable_cycle == 0) write_now("DVFS_CTRL", 1, enable_tick);
    else begin
      write_cycle("DVFS_CTRL", 1, enable_cycle);
      enable_tick = tick_of(enable_cycle);
    end
  endtask

  // Every regulator requests P0 at level 1 in epoch cycle 647 of epoch 1, with the step in force
  task expect_level_move(string what, int step);
    longint unsigned move_tick;
    move_tick = tick_of(MOVE_CYCLE);
    expect_read_at(what, "GB_LEVELS", 0, tick_of(EPOCH + 8), 32'h5555_5555);
    env.wait_tick(move_tick + 1);
    for (int d = 0; d < NV; d++) begin
      if (watch.vreg_rise[d].size() != 2) begin
        error($sformatf("%s: regulator %0d raised %0d requests since the reset, expected the boot and the level move",
                        what, d, watch.vreg_rise[d].size()));
        continue;
      end
      if (watch.vreg_rise[d][1] != move_tick || watch.vreg_rise_code[d][1] != VCODE0 + LEVEL * step)
        error($sformatf("%s: regulator %0d level move in cycle %0d with code 0x%02x, expected cycle %0d and 0x%02x",
                        what, d, watch.vreg_rise[d][1] - env.reset_release_tick, watch.vreg_rise_code[d][1],
                        MOVE_CYCLE, VCODE0 + LEVEL * step));
    end
    note($sformatf("%s: level moves checked at code 0x%02x", what, VCODE0 + LEVEL * step));
  endtask

  // Acknowledged level 1 in every voltage domain
  task expect_vlevels(string what);
    logic [31:0] word;
    for (int w = 0; w < (NV > 16 ? NV / 16 : 1); w++) begin
      word = 0;
      for (int d = 16 * w; d < 16 * w + 16 && d < NV; d++) word |= 32'(LEVEL) << (2 * (d % 16));
      expect_read_at(what, "GB_VLEVELS", w, env.tick + 2, word);
    end
  endtask

  // After the reset: reset values at once and the boot and level move at GB_STEP 0
  task after_reset(longint unsigned c0);
    longint unsigned enable_tick;
    string what;
    what = $sformatf("after reset %0d", resets);

    // GB_STEP, busy and the levels read from cycle 0
    expect_at({what, ", cycle 0"}, c0, '{"GB_STEP", "DVFS_STATUS", "GB_LEVELS", "GB_MAX"}, '{0, 0, 0, 0},
              '{0, 1, 0, 0});
    if (env.reset_release_tick != c0)
      error($sformatf("reset released in tick %0d, planned for %0d", env.reset_release_tick, c0));

    // The start-up gap refuses GB_STEP again
    write_cycle("GB_STEP", 9, 12, 0, 1);
    expect_dvfs_reset(what);
    program_level_move(GAP - 10, enable_tick);
    expect_boot(what, tick_of(GAP + 2));
    expect_level_move(what, 0);
    env.wait_tick(tick_of(MOVE_CYCLE + 100));
    expect_vlevels(what);
    expect_reg(what, "GB_STEP", 0, 0);
    write("DVFS_CTRL", 0);
    env.wait_cycles(50);
  endtask

  virtual task run();
    longint unsigned enable_tick;
    longint unsigned at;
    if (!$value$plusargs("PLACE=%s", place)) place = "idle";
    note($sformatf("reset placed %s", place));
    case (place)
      // The sequencer disabled and idle, as the write found it
      "idle": begin
        write_cycle("GB_STEP", STEP, 310);
        expect_read_at("taken", "GB_STEP", 0, tick_of(320), STEP);
        at = reset_in(tick_of(332), "22 cycles after the GB_STEP write, sequencer disabled and idle");
        after_reset(at);
      end

      // The sequencer enabled, while the level move that carries the step is requested
      "enabled": begin
        write_cycle("GB_STEP", STEP, 310);
        program_level_move(0, enable_tick);
        expect_boot("before the reset", enable_tick + 2);
        expect_level_move("before the reset", STEP);
        at = reset_in(tick_of(MOVE_CYCLE + 10), "ten cycles into the level move at the written step");
        env.wait_tick(at - 1);
        expect_requests_in_reset("level move", 1, 0);
        after_reset(at);
      end
      default: error($sformatf("unknown placement %s", place));
    endcase
    note($sformatf("%0d resets, %0d cycle 0 checks", resets, watch.cycle_zero_checks));
  endtask

endclass
