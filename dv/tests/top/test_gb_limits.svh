// GB_MIN and GB_MAX at the boundaries, GB_MIN above GB_MAX and a fixed guardband
class test_gb_limits extends test_gb_base;

  localparam int FIRST = 0;
  localparam int SECOND = 4;

  // Write a limit in an epoch and check every level after the boundary that ends it
  task limit_case(string what, int n, string reg_name, int value, int new_level);
    longint unsigned b;
    logic [31:0] old_levels;
    b = boundary(n);
    write(reg_name, 32'(value));
    old_levels = levels_word();
    set_all(new_level);
    note(what);
    expect_levels(what, b, old_levels, n % 2);
    expect_at($sformatf("%s: no pulse", what), b + 5, '{"GB_RAISES", "GB_LOWERS", "GB_RAISES", "GB_LOWERS"},
              '{FIRST, FIRST, 9, SECOND}, '{2, 0, 0, 0});
  endtask

  virtual task run();
    longint unsigned b;
    logic [31:0] old_levels;
    env.wait_cycles(10);
    note("reset limits hold every level at 0");
    crossings_at(env.tick + 100, FIRST, 20);
    b = boundary(1);
    expect_read_at("GB_MAX 0 after reset", "GB_LEVELS", 0, b + 1, 0);

    // Raises of one cluster up to GB_MAX 2, then a raise requested at it
    write_settings(16, 1, 0, 4, 0, 0, 2);
    write("GB_CTRL", 1);
    for (int n = 2; n <= 5; n++) begin
      b = boundary(n);
      crossings_at(b - 500, FIRST, 1);
      if (n <= 4) expected_level[FIRST] = n - 2;
      expect_read_at($sformatf("raise %0d", n - 2), "GB_LEVELS", 0, b + 1, levels_word());
    end
    expected_level[FIRST] = 2;
    expect_read_at("held at GB_MAX", "GB_LEVELS", 0, env.tick + 10, levels_word());
    expect_max_bit("raise at GB_MAX", env.tick + 10, 1);

    // GB_MAX below a level pulls it down without a lower pulse
    b = boundary(6);
    write("GB_MAX", 1);
    old_levels = levels_word();
    expected_level[FIRST] = 1;
    expect_levels("GB_MAX 1", b, old_levels, 1);
    expect_read_at("GB_MAX 1: no lower pulse", "GB_LOWERS", FIRST, b + 5, 0);

    // GB_MIN 2 above GB_MAX 1 leaves every level at GB_MAX
    limit_case("GB_MIN 2 above GB_MAX 1", 7, "GB_MIN", 2, 1);

    // GB_MAX 3 under GB_MIN 2 lifts every level to 2
    limit_case("GB_MAX 3 with GB_MIN 2", 8, "GB_MAX", 3, 2);

    // A raise between the limits still pulses
    b = boundary(9);
    crossings_at(b - 500, SECOND, 1);
    old_levels = levels_word();
    expected_level[SECOND] = 3;
    expect_levels("raise between the limits", b, old_levels, 1);
    expect_read_at("raise between the limits counted", "GB_RAISES", SECOND, b + 5, 1);

    // GB_MIN 3, then both limits 0
    b = boundary(10);
    write("GB_MIN", 3);
    old_levels = levels_word();
    set_all(3);
    expect_levels("GB_MIN 3", b, old_levels, 0);
    b = boundary(11);
    write("GB_MIN", 0);
    write("GB_MAX", 0);
    old_levels = levels_word();
    set_all(0);
    expect_levels("both limits 0", b, old_levels, 1);
    expect_at("limits moved no counter", b + 4, '{"GB_LOWERS", "GB_LOWERS", "GB_RAISES", "GB_RAISES"},
              '{FIRST, SECOND, FIRST, SECOND}, '{0, 0, 2, 1});

    // A fixed guardband: GB_MAX 2 with the adaptation off, crossings not counted
    note("fixed guardband");
    write("GB_CTRL", 0);
    write("GB_MAX", 2);
    b = boundary(12);
    old_levels = levels_word();
    set_all(2);
    expect_levels("fixed guardband", b, old_levels, 0);
    crossings_at(b + 100, FIRST, 10);
    expect_read_at("no count with the adaptation off", "GB_COUNT", FIRST, b + 500, 0);
    b = boundary(13);
    expect_at("fixed guardband holds", b + 1, '{"GB_LEVELS", "GB_RAISES", "GB_PERIOD_LEFT"}, '{0, FIRST, 0},
              '{levels_word(), 2, 0});
    env.wait_cycles(20);
  endtask

endclass
