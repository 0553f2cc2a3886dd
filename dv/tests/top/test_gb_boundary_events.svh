// Crossings, severe trips and period ends in and around the boundary cycle
class test_gb_boundary_events extends test_gb_base;

  localparam int HIGH = 2;

  localparam int IN_CYCLE = 0;
  localparam int BEFORE = 1;
  localparam int AFTER_RAISE = 2;
  localparam int AFTER_END = 3;
  localparam int SEVERE_IN_CYCLE = 4;
  localparam int SEVERE_ON_END = 5;

  virtual task run();
    longint unsigned b;
    logic [31:0] old_levels;
    env.wait_cycles(10);

    // Period 2: boundaries 3, 5 and 7 end a period
    write_settings(2, HIGH, 0, 1, 0, 0, 3);
    write("GB_CTRL", 1);

    // Boundary 2: one crossing each in the epoch, one more in the boundary cycle or the cycle before
    note("crossings in the boundary cycle and in the cycle before");
    b = boundary(2);
    crossings_at(b - 500, IN_CYCLE, 1);
    crossings_at(b - 500, BEFORE, 1);
    crossings_at(b - 500, AFTER_RAISE, HIGH);
    crossing_in(b, IN_CYCLE);
    crossing_in(b - 1, BEFORE);
    crossing_in(b, AFTER_RAISE);
    expected_level[BEFORE] = 1;
    expected_level[AFTER_RAISE] = 1;
    expect_at("boundary 2", b + 1, '{"GB_LEVELS", "GB_COUNT", "GB_COUNT", "GB_COUNT"},
              '{0, IN_CYCLE, BEFORE, AFTER_RAISE}, '{levels_word(), HIGH, 0, 1});

    // Boundary 3 ends the period: a raise there wins and leaves no raised flag
    note("a period end and a raise at one boundary");
    b = boundary(3);
    crossing_in(b, AFTER_END);
    old_levels = levels_word();
    expected_level[IN_CYCLE] = 1;
    expect_levels("raise at a period end", b, old_levels, 1);
    expect_at("period end of boundary 3", b + 4, '{"GB_COUNT", "GB_COUNT", "GB_CALM_COUNT", "GB_RAISES",
              "GB_LOWERS", "GB_COUNT"}, '{IN_CYCLE, AFTER_RAISE, 5, IN_CYCLE, BEFORE, AFTER_END},
              '{0, 0, 0, 1, 0, 1});

    // Boundary 5: the clean period after the raise at a period end lowers it
    note("lowering after a clean period");
    b = boundary(5);
    old_levels = levels_word();
    expected_level[IN_CYCLE] = 0;
    expected_level[BEFORE] = 0;
    expected_level[AFTER_RAISE] = 0;
    expect_levels("calm periods", b, old_levels, 0);
    expect_at("lower pulses", b + 5, '{"GB_LOWERS", "GB_LOWERS", "GB_LOWERS", "GB_CALM_COUNT", "GB_COUNT"},
              '{IN_CYCLE, BEFORE, AFTER_RAISE, AFTER_END, AFTER_END}, '{1, 1, 1, 0, 0});

    // A severe trip in the boundary cycle that loads GB_SEVERE flags for the next decision
    note("severe trip in the boundary cycle");
    write("GB_SEVERE", 4);
    b = boundary(6);
    crossing_in(b, SEVERE_IN_CYCLE, DEEP_CODE);
    expect_pair_at("flag of a trip in the boundary cycle", "GB_SEVERE_FLAGS", 0, b - 1, 0,
                   32'h1 << SEVERE_IN_CYCLE);
    expect_read_at("no raise at boundary 6", "GB_LEVELS", 0, b + 4, levels_word());
    b = boundary(7);
    old_levels = levels_word();
    expected_level[SEVERE_IN_CYCLE] = 3;
    expect_levels("raise at boundary 7", b, old_levels, 1);

    // A severe trip in the boundary cycle of a period end survives the clear of that period
    note("severe trip in the boundary cycle of a period end");
    b = boundary(9);
    crossing_in(b, SEVERE_ON_END, DEEP_CODE);
    expected_level[SEVERE_IN_CYCLE] = 2;
    expect_pair_at("flag of a trip at a period end", "GB_SEVERE_FLAGS", 0, b - 1, 0,
                   32'h1 << SEVERE_ON_END);
    b = boundary(10);
    old_levels = levels_word();
    expected_level[SEVERE_ON_END] = 3;
    expect_levels("raise at boundary 10", b, old_levels, 1);
    write("GB_CTRL", 0);
    env.wait_cycles(20);
  endtask

endclass
