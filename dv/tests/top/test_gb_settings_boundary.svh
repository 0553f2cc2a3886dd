// Every guardband setting written with its access phase in a boundary cycle and in the cycle before
class test_gb_settings_boundary extends test_gb_base;

  // Severity 1 on the reset trip code, below every GB_SEVERE used here
  localparam int SHALLOW_CODE = 30;

  localparam int HIGH_BEFORE = 0;
  localparam int HIGH_AT = 1;
  localparam int LOW_BEFORE = 2;
  localparam int LOW_AT = 3;
  localparam int SEVERE_BEFORE = 5;
  localparam int SEVERE_AT = 6;
  localparam int SEVERE_OFF = 7;

  task expect_levels_after(string what, int n);
    expect_read_at(what, "GB_LEVELS", 0, boundary(n) + 1, levels_word());
  endtask

  virtual task run();
    longint unsigned b;
    env.wait_cycles(10);
    write_settings(6, 4, 0, 4, 0, 0, 3);

    // GB_CTRL in the cycle before boundary 1: the boundary loads the period
    note("GB_CTRL set in the cycle before a boundary");
    write_in("GB_CTRL", 1, boundary(1) - 1);
    expect_read_at("enabled at boundary 1", "GB_PERIOD_LEFT", 0, boundary(1) + 1, 6);

    // GB_HIGH in the cycle before boundary 2: three crossings raise
    note("GB_HIGH written in the cycle before a boundary");
    crossings_at(boundary(1) + 100, HIGH_BEFORE, 3, SHALLOW_CODE);
    write_in("GB_HIGH", 3, boundary(2) - 1);
    expected_level[HIGH_BEFORE] = 1;
    expect_levels_after("GB_HIGH 3 used at boundary 2", 2);

    // GB_HIGH in boundary 3: the old value keeps three crossings below it until boundary 4
    note("GB_HIGH written in a boundary cycle");
    write("GB_HIGH", 4);
    crossings_at(boundary(2) + 200, HIGH_AT, 3, SHALLOW_CODE);
    write_in("GB_HIGH", 3, boundary(3));
    expect_at("GB_HIGH 4 used at boundary 3", boundary(3) + 2, '{"GB_LEVELS", "GB_COUNT"}, '{0, HIGH_AT},
              '{levels_word(), 3});
    expected_level[HIGH_AT] = 1;
    expect_levels_after("GB_HIGH 3 used at boundary 4", 4);
    write("GB_HIGH", 4);

    // GB_MAX in boundary 5: levels move at boundary 6
    note("GB_MAX written in a boundary cycle");
    write_in("GB_MAX", 0, boundary(5));
    expect_read_at("GB_MAX 3 used at boundary 5", "GB_LEVELS", 0, boundary(5) + 2, levels_word());
    set_all(0);
    expect_levels_after("GB_MAX 0 used at boundary 6", 6);
    write("GB_MAX", 3);

    // GB_PERIOD in the cycle before the period end of boundary 7: the new period loads
    note("GB_PERIOD written in the cycle before a period end");
    write_in("GB_PERIOD", 2, boundary(7) - 1);
    expect_read_at("period 2 loaded at boundary 7", "GB_PERIOD_LEFT", 0, boundary(7) + 1, 2);

    // GB_MIN in the cycle before boundary 8
    note("GB_MIN written in the cycle before a boundary");
    write_in("GB_MIN", 2, boundary(8) - 1);
    set_all(2);
    expect_levels_after("GB_MIN 2 used at boundary 8", 8);

    // GB_PERIOD in the period end of boundary 9: the old period loads, the new one at boundary 11
    note("GB_PERIOD written in a period end");
    write_in("GB_PERIOD", 5, boundary(9));
    expect_read_at("period 2 loaded at boundary 9", "GB_PERIOD_LEFT", 0, boundary(9) + 2, 2);

    // GB_MIN in boundary 10: levels move at boundary 11
    note("GB_MIN written in a boundary cycle");
    write_in("GB_MIN", 3, boundary(10));
    expect_read_at("GB_MIN 2 used at boundary 10", "GB_LEVELS", 0, boundary(10) + 2, levels_word());

    // GB_LOW in the cycle before the period end of boundary 11
    note("GB_LOW written in the cycle before a period end");
    crossings_at(boundary(10) + 100, LOW_BEFORE, 2, SHALLOW_CODE);
    write_in("GB_LOW", 2, boundary(11) - 1);
    set_all(3);
    expect_at("period end of boundary 11", boundary(11) + 1, '{"GB_LEVELS", "GB_CALM_COUNT", "GB_CALM_COUNT",
              "GB_CALM_COUNT", "GB_PERIOD_LEFT"}, '{0, LOW_BEFORE, 4, HIGH_BEFORE, 0}, '{levels_word(), 3, 3, 2, 5});

    // GB_MAX in the cycle before boundary 12, below GB_MIN
    note("GB_MAX written in the cycle before a boundary");
    write_in("GB_MAX", 1, boundary(12) - 1);
    set_all(1);
    expect_levels_after("GB_MAX 1 under GB_MIN 3 at boundary 12", 12);
    write("GB_MIN", 0);
    write("GB_MAX", 3);

    // GB_SEVERE in the cycle before boundary 13 and in boundary 14
    note("GB_SEVERE written in the cycle before a boundary and in a boundary cycle");
    write_in("GB_SEVERE", 4, boundary(13) - 1);
    crossing_in(boundary(13) + 100, SEVERE_BEFORE, DEEP_CODE);
    expect_read_at("GB_SEVERE 4 from boundary 13", "GB_SEVERE_FLAGS", 0, boundary(13) + 200,
                   32'h1 << SEVERE_BEFORE);
    write_in("GB_SEVERE", 0, boundary(14));
    expected_level[SEVERE_BEFORE] = 3;
    expect_read_at("severe raise at boundary 14", "GB_LEVELS", 0, boundary(14) + 2, levels_word());
    crossing_in(boundary(14) + 100, SEVERE_AT, DEEP_CODE);
    expect_read_at("GB_SEVERE 4 kept through boundary 14", "GB_SEVERE_FLAGS", 0, boundary(14) + 200,
                   32'h1 << SEVERE_AT);
    expected_level[SEVERE_AT] = 3;
    expect_levels_after("severe raise at boundary 15", 15);
    crossing_in(boundary(15) + 100, SEVERE_OFF, DEEP_CODE);
    expect_read_at("GB_SEVERE 0 from boundary 15", "GB_SEVERE_FLAGS", 0, boundary(15) + 200, 0);

    // GB_CALM in the period end of boundary 16: the old 4 leaves the clusters at 3 calm periods
    note("GB_CALM written in a period end");
    write_in("GB_CALM", 3, boundary(16));
    for (int k = 0; k < NCLUSTER; k++) expected_level[k] = 0;
    expected_level[HIGH_BEFORE] = 1;
    expected_level[HIGH_AT] = 1;
    expected_level[SEVERE_BEFORE] = 3;
    expected_level[SEVERE_AT] = 3;
    expect_at("period end of boundary 16", boundary(16) + 2, '{"GB_LEVELS", "GB_CALM_COUNT", "GB_CALM_COUNT",
              "GB_LOWERS"}, '{0, HIGH_BEFORE, SEVERE_OFF, SEVERE_OFF}, '{levels_word(), 3, 0, 1});

    // GB_LOW in the period end of boundary 21: the old 2 makes one crossing calm
    note("GB_LOW written in a period end");
    crossings_at(boundary(20) + 300, LOW_AT, 1, SHALLOW_CODE);
    write_in("GB_LOW", 0, boundary(21));
    expected_level[HIGH_BEFORE] = 0;
    expected_level[HIGH_AT] = 0;
    expect_at("period end of boundary 21", boundary(21) + 2, '{"GB_LEVELS", "GB_CALM_COUNT", "GB_CALM_COUNT",
              "GB_LOWERS"}, '{0, LOW_AT, SEVERE_BEFORE, HIGH_BEFORE}, '{levels_word(), 1, 1, 1});

    // GB_CALM in the cycle before the period end of boundary 26
    note("GB_CALM written in the cycle before a period end");
    write_in("GB_CALM", 1, boundary(26) - 1);
    expected_level[SEVERE_BEFORE] = 2;
    expected_level[SEVERE_AT] = 2;
    expect_levels_after("GB_CALM 1 used at boundary 26", 26);

    // GB_CTRL in boundary 27: boundary 27 still decides, boundary 28 sets GB_MAX
    note("GB_CTRL cleared in a boundary cycle");
    write_in("GB_CTRL", 0, boundary(27));
    expect_read_at("enabled at boundary 27", "GB_PERIOD_LEFT", 0, boundary(27) + 2, 4);
    set_all(3);
    expect_at("disabled at boundary 28", boundary(28) + 1, '{"GB_LEVELS", "GB_PERIOD_LEFT"}, '{0, 0},
              '{levels_word(), 0});
    env.wait_cycles(20);
  endtask

endclass
