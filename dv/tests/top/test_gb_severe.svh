// Severe flags and the raise to GB_MAX
class test_gb_severe extends test_gb_base;

  localparam int SEVERE = 4;

  // Severities 3, 4 and 7 on the reset trip code and depths
  localparam int CODE_3 = 24;
  localparam int CODE_4 = 20;
  localparam int CODE_7 = 8;

  localparam int DEEP = 2;
  localparam int SHALLOW = 5;
  localparam int HELD = 8;
  localparam int LATE = 9;
  localparam int MAXED = 10;

  virtual task run();
    longint unsigned b;
    longint unsigned c;
    logic [31:0] old_levels;
    env.wait_cycles(10);
    write_settings(16, 200, 0, 4, SEVERE, 0, 3);
    write("GB_CTRL", 1);

    // Severity 4 sets the flag from the cycle after the front end shows it, severity 3 does not
    b = boundary(1);
    note("severity at GB_SEVERE and one below");
    c = b + 300;
    crossing_in(c, DEEP, CODE_4);
    crossing_in(c, SHALLOW, CODE_3);
    expect_pair_at("flag of severity 4", "GB_SEVERE_FLAGS", 0, c, 0, 32'h1 << DEEP);
    expect_read_at("count of the severity 3 crossing", "GB_COUNT", SHALLOW, c + 10, 1);

    // A severity read while tripped after a shallow crossing sets the flag too
    c = b + 600;
    env.detector.force_at(c - FRONT_DELAY, MAXED, 30);
    env.detector.force_at(c - FRONT_DELAY + 6, MAXED, CODE_4);
    env.detector.force_at(c - FRONT_DELAY + 10, MAXED, NOMINAL_CODE);
    expect_pair_at("flag of a tripped cycle", "GB_SEVERE_FLAGS", 0, c + 5, 32'h1 << DEEP,
                   32'h1 << DEEP | 32'h1 << MAXED);

    // Every flagged cluster goes to GB_MAX at once, the flags clear
    b = boundary(2);
    note("severe flags raise to GB_MAX");
    expected_level[DEEP] = 3;
    expected_level[MAXED] = 3;
    expect_levels("severe raise", b, 0, 1);
    expect_at("after the severe raise", b + 4, '{"GB_SEVERE_FLAGS", "GB_RAISES", "GB_RAISES", "GB_COUNT",
              "GB_COUNT"}, '{0, DEEP, SHALLOW, SHALLOW, DEEP}, '{0, 1, 0, 1, 0});

    // GB_SEVERE written to 0 in an epoch still flags in it, and a flag at GB_MAX pulses max
    note("GB_SEVERE written to 0 takes effect at the next boundary");
    write("GB_SEVERE", 0);
    c = b + 500;
    crossing_in(c, HELD, CODE_7);
    crossing_in(c, DEEP, CODE_7);
    expect_read_at("flag under the setting in force", "GB_SEVERE_FLAGS", 0, c + 3,
                   32'h1 << HELD | 32'h1 << DEEP);
    b = boundary(3);
    old_levels = levels_word();
    expected_level[HELD] = 3;
    expect_levels("second severe raise", b, old_levels);
    expect_max_bit("raise of a severe flag at GB_MAX", b + 5, 1);
    expect_read_at("no raise pulse at GB_MAX", "GB_RAISES", DEEP, b + 8, 1);

    // With GB_SEVERE 0 in force no severity sets a flag
    note("GB_SEVERE 0");
    c = b + 400;
    env.detector.force_at(c - FRONT_DELAY, LATE, CODE_7);
    env.detector.force_at(c - FRONT_DELAY + 20, LATE, NOMINAL_CODE);
    expect_read_at("severity 7 with the rule off", "GB_SEVERE_FLAGS", 0, c + 10, 0);
    b = boundary(4);
    expect_read_at("no raise with the rule off", "GB_LEVELS", 0, b + 1, levels_word());
    expect_read_at("count of the crossing", "GB_COUNT", LATE, b + 4, 1);
    write("GB_CTRL", 0);
    env.wait_cycles(20);
  endtask

endclass
