// Periods of 1 and 256 epochs
class test_gb_period_edges extends test_gb_base;

  localparam int CLUSTER = 6;
  localparam int LONG = 256;

  virtual task run();
    longint unsigned b;
    int r;
    env.wait_cycles(10);

    // Period 1: every boundary after the first ends a period, so a raise and a lowering alternate
    note("period 1");
    write_settings(1, 1, 0, 1, 0, 0, 3);
    write("GB_CTRL", 1);
    for (int n = 1; n <= 8; n++) begin
      b = boundary(n);
      if (n % 2 == 1) crossings_at(b + 300, CLUSTER, 1);
      expected_level[CLUSTER] = (n > 1 && n % 2 == 0) ? 1 : 0;
      expect_at($sformatf("period 1, boundary %0d", n), b + 1, '{"GB_LEVELS", "GB_PERIOD_LEFT", "GB_CALM_COUNT"},
                '{0, 0, CLUSTER}, '{levels_word(), 1, 0});
    end
    expect_at("period 1 pulses", env.tick + 10, '{"GB_RAISES", "GB_LOWERS"}, '{CLUSTER, CLUSTER}, '{4, 3});

    // Period 0 is 256: it loads at the next period end, where a raise starts the long period clean
    note("period 0, which is 256");
    write("GB_PERIOD", 0);
    crossings_at(boundary(8) + 300, CLUSTER, 1);
    b = boundary(9);
    expected_level[CLUSTER] = 2;
    expect_at("256 loaded at a period end", b + 1, '{"GB_LEVELS", "GB_PERIOD_LEFT"}, '{0, 0},
              '{levels_word(), LONG});
    expect_read_at("one boundary later", "GB_PERIOD_LEFT", 0, boundary(10) + 1, LONG - 1);
    r = 9 + LONG - 1;
    expect_at("last boundary of the long period", boundary(r) + 1, '{"GB_LEVELS", "GB_PERIOD_LEFT",
              "GB_CALM_COUNT"}, '{0, 0, CLUSTER}, '{levels_word(), 1, 0});

    // The period end 256 boundaries after the load lowers the cluster
    r++;
    expected_level[CLUSTER] = 1;
    expect_at("end of the long period", boundary(r) + 1, '{"GB_LEVELS", "GB_PERIOD_LEFT", "GB_LOWERS",
              "GB_RAISES"}, '{0, 0, CLUSTER, CLUSTER}, '{levels_word(), LONG, 4, 5});
    write("GB_CTRL", 0);
    env.wait_cycles(20);
  endtask

endclass
