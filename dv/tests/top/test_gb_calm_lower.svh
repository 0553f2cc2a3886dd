// Lowering after calm periods, busy periods and raised clusters
class test_gb_calm_lower extends test_gb_base;

  localparam int PERIOD = 2;
  localparam int HIGH = 3;
  localparam int LOW = 1;
  localparam int CALM = 2;
  localparam int LAST = 17;

  // Cluster 0 is calm, 1 has GB_LOW crossings a period, 2 a busy period, 3 a raise in a period
  localparam int QUIET = 0;
  localparam int AT_LOW = 1;
  localparam int BUSY = 2;
  localparam int RAISED = 3;

  // Levels and calm counts after boundaries 1 to 17
  int quiet_level[LAST] = '{3, 3, 3, 3, 2, 2, 2, 2, 1, 1, 1, 1, 0, 0, 0, 0, 0};
  int busy_level[LAST] = '{3, 3, 3, 3, 3, 3, 3, 3, 2, 2, 2, 2, 1, 1, 1, 1, 0};
  int raised_level[LAST] = '{3, 3, 3, 3, 3, 3, 2, 2, 2, 2, 1, 1, 1, 1, 0, 0, 0};
  int quiet_calm[LAST] = '{0, 0, 1, 1, 0, 0, 1, 1, 0, 0, 1, 1, 0, 0, 1, 1, 0};
  int raised_calm[LAST] = '{0, 0, 0, 0, 1, 1, 0, 0, 1, 1, 0, 0, 1, 1, 0, 0, 1};

  virtual task run();
    longint unsigned b;
    env.wait_cycles(10);

    // GB_MIN 3 sets every level to 3 at the first enabled boundary, then goes back to 0
    write_settings(PERIOD, HIGH, LOW, CALM, 0, 3, 3);
    write("GB_CTRL", 1);
    for (int n = 1; n <= LAST; n++) begin
      b = boundary(n);
      env.wait_tick(b - 200);

      // Stimulus of the epoch that starts at this boundary
      if (n == 1) crossings_at(b + 200, RAISED, HIGH);
      if (n % 2 == 0) crossings_at(b + 300, AT_LOW, LOW);
      if (n == 3) crossings_at(b + 300, BUSY, LOW + 1);

      for (int k = 0; k < NCLUSTER; k++) expected_level[k] = quiet_level[n - 1];
      expected_level[BUSY] = busy_level[n - 1];
      expected_level[RAISED] = raised_level[n - 1];
      expect_at($sformatf("after boundary %0d", n), b + 1, '{"GB_LEVELS", "GB_CALM_COUNT", "GB_CALM_COUNT",
                "GB_CALM_COUNT", "GB_CALM_COUNT", "GB_COUNT", "GB_PERIOD_LEFT"},
                '{0, QUIET, AT_LOW, BUSY, RAISED, AT_LOW, 0},
                '{levels_word(), quiet_calm[n - 1], quiet_calm[n - 1], quiet_calm[n - 1], raised_calm[n - 1], 0,
                  n % 2 == 1 ? PERIOD : 1});
      if (n == 1) write("GB_MIN", 0);
    end

    // Three lowerings each, none at level 0, and the one max pulse of the raise in period 1
    note("lower counts");
    expect_at("lower counts", env.tick + 10, '{"GB_LOWERS", "GB_LOWERS", "GB_LOWERS", "GB_LOWERS", "GB_RAISES"},
              '{QUIET, AT_LOW, BUSY, RAISED, RAISED}, '{3, 3, 3, 3, 0});
    expect_max_bit("raise at GB_MAX in the first period", env.tick + 10, 1);
    write("GB_CTRL", 0);
    env.wait_cycles(20);
  endtask

endclass
