// GB_CTRL.ENABLE cleared and set around the boundaries
class test_gb_enable_off extends test_gb_base;

  localparam int PERIOD = 4;
  localparam int SEVERE = 4;

  // Severity 1 on the reset trip code, below GB_SEVERE
  localparam int SHALLOW_CODE = 30;

  localparam int RAISED = 4;
  localparam int COUNTED = 5;
  localparam int FLAGGED = 6;
  localparam int LATE = 8;

  virtual task run();
    longint unsigned b;
    logic [31:0] old_levels;
    env.wait_cycles(10);
    write_settings(PERIOD, 1, 0, 4, SEVERE, 0, 3);
    write("GB_CTRL", 1);

    // Two raises of one cluster
    for (int n = 2; n <= 3; n++) begin
      b = boundary(n);
      crossings_at(b - 600, RAISED, 1, SHALLOW_CODE);
      expected_level[RAISED] = n - 1;
      expect_read_at("raise", "GB_LEVELS", 0, b + 1, levels_word());
    end

    // A count, a severe flag and a crossing in the boundary cycle when the enable drops
    note("enable cleared with its access phase in the cycle before the boundary");
    b = boundary(4);
    write("GB_MAX", 1);
    crossings_at(b - 600, COUNTED, 1, SHALLOW_CODE);
    crossing_in(b - 500, FLAGGED, DEEP_CODE);
    crossing_in(b, LATE, DEEP_CODE);
    expect_at("before the boundary", b - 100, '{"GB_COUNT", "GB_SEVERE_FLAGS", "GB_PERIOD_LEFT"}, '{COUNTED, 0, 0},
              '{1, 32'h1 << FLAGGED, 2});
    write_in("GB_CTRL", 0, b - 1);
    set_all(1);
    expect_read_at("every level at GB_MAX", "GB_LEVELS", 0, b + 1, levels_word());
    expect_at("cleared by the enable", b + 4, '{"GB_COUNT", "GB_COUNT", "GB_SEVERE_FLAGS", "GB_PERIOD_LEFT",
              "GB_LOWERS", "GB_RAISES", "GB_CALM_COUNT"}, '{COUNTED, LATE, 0, 0, RAISED, FLAGGED, 0},
              '{0, 0, 0, 0, 0, 0, 0});

    // Nothing counts while the enable is low, and GB_MAX still applies at every boundary
    crossings_at(b + 100, COUNTED, 5, SHALLOW_CODE);
    crossing_in(b + 300, FLAGGED, DEEP_CODE);
    expect_at("nothing counted", b + 400, '{"GB_COUNT", "GB_SEVERE_FLAGS"}, '{COUNTED, 0}, '{0, 0});
    write("GB_MAX", 2);
    b = boundary(5);
    old_levels = levels_word();
    set_all(2);
    expect_levels("GB_MAX with the enable low", b, old_levels, 0);

    // An enable written in the boundary cycle is used from the next boundary
    note("enable set with its access phase in the boundary cycle");
    b = boundary(6);
    write_in("GB_CTRL", 1, b);
    crossings_at(b + 100, COUNTED, 2, SHALLOW_CODE);
    expect_at("still disabled after the boundary", b + 200, '{"GB_PERIOD_LEFT", "GB_COUNT"}, '{0, COUNTED},
              '{0, 0});
    write("GB_MAX", 3);

    // The first enabled boundary loads the period and ends none
    b = boundary(7);
    expect_pair_at("first enabled boundary", "GB_PERIOD_LEFT", 0, b - 1, 0, PERIOD);
    crossings_at(b + 100, COUNTED, 1, SHALLOW_CODE);
    b = boundary(8);
    old_levels = levels_word();
    expected_level[COUNTED] = 3;
    expect_levels("raise after the enable", b, old_levels, 0);

    // An enable cleared in the boundary cycle still decides there, the next boundary disables
    note("enable cleared with its access phase in the boundary cycle");
    b = boundary(9);
    crossings_at(b - 400, RAISED, 1, SHALLOW_CODE);
    write_in("GB_CTRL", 0, b);
    expected_level[RAISED] = 3;
    expect_at("decided with the enable in force", b + 2, '{"GB_LEVELS", "GB_PERIOD_LEFT"}, '{0, 0},
              '{levels_word(), PERIOD - 2});
    write("GB_MAX", 2);
    b = boundary(10);
    old_levels = levels_word();
    set_all(2);
    expect_levels("disabled at the next boundary", b, old_levels, 1);
    expect_at("no lower pulse", b + 4, '{"GB_LOWERS", "GB_LOWERS", "GB_PERIOD_LEFT"}, '{RAISED, COUNTED, 0},
              '{0, 0, 0});
    env.wait_cycles(20);
  endtask

endclass
