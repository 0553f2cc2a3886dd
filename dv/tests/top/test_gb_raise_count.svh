// Guardband raises from the crossing count, up to GB_MAX and past it
class test_gb_raise_count extends test_gb_base;

  localparam int HIGH = 4;
  localparam int SLOW = 3;
  localparam int FAST = 7;
  localparam int FULL = 12;

  virtual task run();
    longint unsigned b;
    logic [31:0] old_levels;
    env.wait_cycles(10);
    write_settings(16, HIGH, 0, 4, 0, 0, 3);
    write("IRQ_ENABLE", 32'h1 << GB_MAX_RAISE);
    write("GB_CTRL", 1);

    // First enabled boundary loads the period without ending one
    b = boundary(1);
    note("first enabled boundary");
    expect_pair_at("first enabled boundary", "GB_PERIOD_LEFT", 0, b, 0, 16);

    // Three, four and 300 crossings in one epoch
    crossings_at(b + 100, SLOW, HIGH - 1);
    crossings_at(b + 100, FAST, HIGH);
    crossings_at(b + 100, FULL, 300);
    expect_at("counts before the boundary", b + 800, '{"GB_COUNT", "GB_COUNT", "GB_COUNT", "GB_LEVELS"},
              '{SLOW, FAST, FULL, 0}, '{HIGH - 1, HIGH, 255, 0});

    // A count at GB_HIGH raises by one, one below it is kept
    b = boundary(2);
    note("raise from a count at GB_HIGH");
    old_levels = levels_word();
    expected_level[FAST] = 1;
    expected_level[FULL] = 1;
    expect_levels("count at GB_HIGH", b, old_levels, 1);
    expect_at("after the first raise", b + 4, '{"GB_COUNT", "GB_COUNT", "GB_COUNT", "GB_RAISES", "GB_RAISES",
              "GB_PERIOD_LEFT"}, '{SLOW, FAST, FULL, FAST, SLOW, 0}, '{HIGH - 1, 0, 0, 1, 0, 15});

    // One more crossing takes the slow cluster to GB_HIGH, the fast one rises again
    crossings_at(b + 200, SLOW, 1);
    crossings_at(b + 200, FAST, HIGH);
    b = boundary(3);
    old_levels = levels_word();
    expected_level[SLOW] = 1;
    expected_level[FAST] = 2;
    expect_levels("second raise", b, old_levels);
    expect_at("second raise counted", b + 5, '{"GB_RAISES", "GB_RAISES"}, '{FAST, SLOW}, '{2, 1});

    // The raise pulse of b + 1 is counted at the end of that cycle
    crossings_at(b + 200, FAST, HIGH + 2);
    b = boundary(4);
    expected_level[FAST] = 3;
    expect_pair_at("raise counted at the end of b + 1", "GB_RAISES", FAST, b + 1, 2, 3);
    expect_read_at("third raise", "GB_LEVELS", 0, b + 6, levels_word());

    // A raise requested at GB_MAX holds the level, clears the count and sets GB_MAX_RAISE
    note("raise requested at GB_MAX");
    crossings_at(b + 600, FAST, HIGH);
    b = boundary(5);
    expect_read_at("count before the raise at GB_MAX", "GB_COUNT", FAST, b - 20, HIGH);
    expect_max_bit("cycle of the max pulse", b + 1, 0);
    expect_max_bit("cycle after the max pulse", b + 4, 1);
    expect_at("raise at GB_MAX", b + 7, '{"GB_LEVELS", "GB_COUNT", "GB_RAISES"}, '{0, FAST, FAST},
              '{levels_word(), 0, 3});
    expect_irq("max pulse", b + 1, 0);
    expect_irq("status set at the end of b + 1", b + 2, 1);
    expect_irq("status set at the end of b + 1", b + 3, 1);

    // Clear the status, o_irq falls in the cycle after the clear
    write("IRQ_STATUS", 32'h1 << GB_MAX_RAISE);
    env.wait_cycles(2);
    expect_irq("clear", env.apb.last_tick, 1);
    expect_irq("clear", env.apb.last_tick + 1, 0);

    // GB_HIGH 0 raises every cluster below GB_MAX at the next boundary
    note("GB_HIGH 0");
    write("GB_HIGH", 0);
    b = boundary(6);
    old_levels = levels_word();
    for (int k = 0; k < NCLUSTER; k++) if (expected_level[k] < 3) expected_level[k]++;
    expect_pair_at("raise counted from b + 2", "GB_RAISES", 0, b, 0, 1);
    expect_read_at("GB_HIGH 0", "GB_LEVELS", 0, b + 5, levels_word());
    expect_at("raises of GB_HIGH 0", b + 8, '{"GB_RAISES", "GB_RAISES", "GB_RAISES"}, '{SLOW, FAST, FULL},
              '{2, 3, 2});
    expect_max_bit("max pulse of the cluster at GB_MAX", b + 15, 1);
    write("GB_CTRL", 0);
    env.wait_cycles(20);
  endtask

endclass
