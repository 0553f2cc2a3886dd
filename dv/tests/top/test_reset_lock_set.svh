// One-cycle reset right after every lock bit is set over written settings
class test_reset_lock_set extends test_reset_write_base;

  localparam logic [31:0] VF15_WRITTEN = 32'hC8F0;
  localparam int LIM_FAST = 150000;

  string place;

  // A setting of every lock group away from its reset value
  string names[$] = '{"DVFS_VF", "GB_STEP", "GB_MAX", "GB_PERIOD", "DVFS_VREG_TIMEOUT", "DVFS_PLL_TIMEOUT",
                      "DVFS_REQ_GAP", "DRP_RELEASE_DWELL", "DRP_THRESH", "WARN_LEVEL", "CT_TRIP_COUNT",
                      "CT_CUR_LEVEL", "LIM_FAST_MW", "CAP_KP", "EST_DYN_SCALE", "ALLOC_WEIGHT"};
  int elements[$] = '{15, 0, 0, 0, 0, 0, 0, 0, 3, 0, 0, 0, 0, 0, 0, 0};
  logic [31:0] values[$] = '{VF15_WRITTEN, 5, 1, 8, 400, 400, 280, 40, 32'h221C, 3, 5, 3, LIM_FAST, 32'h1000,
                             32'h0100, 64};

  function void reset_values(ref logic [31:0] expected[$]);
    expected = {};
    foreach (names[i]) expected.push_back(reset_value(names[i], elements[i]));
  endfunction

  // Write every setting from a cycle in which the sequencer is idle
  task write_settings_all(longint unsigned first_cycle);
    write_cycle(names[0], values[0], first_cycle, elements[0]);
    for (int i = 1; i < names.size(); i++) write(names[i], values[i], elements[i]);
    write("LIM_COMMIT", 1);
  endtask

  // After the reset: every lock clear and every setting at its reset value from cycle 0
  task after_reset(longint unsigned c0);
    logic [31:0] expected[$];
    longint unsigned enable_tick;
    string what;
    what = $sformatf("after reset %0d", resets);
    expect_at({what, ", cycle 0"}, c0, '{"LOCK", "LIM_PENDING", "DRP_RELEASE_DWELL", "LIM_FAST_MW"}, '{0, 0, 0, 0},
              '{0, 0, reset_value("DRP_RELEASE_DWELL"), reset_value("LIM_FAST_MW")});
    if (env.reset_release_tick != c0)
      error($sformatf("reset released in tick %0d, planned for %0d", env.reset_release_tick, c0));

    // A locked group takes a write again at once
    write_cycle("DRP_RELEASE_DWELL", 40, 12);
    expect_reg(what, "DRP_RELEASE_DWELL", 0, 40);
    reset_values(expected);
    foreach (names[i]) if (names[i] == "DRP_RELEASE_DWELL") expected[i] = 40;
    expect_at(what, env.tick + 2, names, elements, expected);
    expect_dvfs_reset(what);

    // Every group open: each setting takes its reset value, then the commit
    env.wait_tick(tick_of(GAP + 10));
    foreach (names[i]) write(names[i], reset_value(names[i], elements[i]), elements[i]);
    write("LIM_COMMIT", 1);
    write_now("DVFS_CTRL", 1, enable_tick);
    expect_boot(what, enable_tick + 2);
    wait_boot_done();
    write("DVFS_CTRL", 0);
    env.wait_cycles(50);
  endtask

  virtual task run();
    longint unsigned lock_tick;
    longint unsigned enable_tick;
    longint unsigned c0;
    if (!$value$plusargs("PLACE=%s", place)) place = "applied";
    note($sformatf("reset placed %s", place));

    // Leave out the two writes with a sequencer rule, so that only the locks meet the reset
    if ($test$plusargs("NO_TABLE")) begin
      note("DVFS_VF and GB_STEP left at their reset values");
      repeat (2) begin
        void'(names.pop_front());
        void'(elements.pop_front());
        void'(values.pop_front());
      end
    end
    write_settings_all(310);
    write_now("DVFS_CTRL", 1, enable_tick);
    case (place)
      // Every PLL boot request high when the locks are set
      "boot": lock_tick = enable_tick + 4;

      // The epoch group applied, the sequencer on and the boot done
      "applied": begin
        expect_boot("before the reset", enable_tick + 2);
        wait_boot_done();
        env.wait_tick(tick_of(EPOCH + 8));
        expect_reg("committed", "LIM_FAST_MW", 0, LIM_FAST);
        lock_tick = env.tick + 4;
      end
      default: begin
        error($sformatf("unknown placement %s", place));
        lock_tick = env.tick + 4;
      end
    endcase

    // The reset is placed before the write, in the cycle after its access phase
    c0 = reset_in(lock_tick + 1, "in the cycle after the LOCK write");
    write_in("LOCK", 32'h7F, lock_tick);
    if (place == "boot" && env.vif.pll_req !== '1)
      error("the PLL boot requests were not all high in the first reset cycle");
    after_reset(c0);
  endtask

endclass
