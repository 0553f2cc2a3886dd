// Two trips in one window
class test_warn_window_two_trips extends test_warn_base;

  localparam int CLUSTER = 7;
  localparam int WINDOW = 100;
  localparam int CODE = 20;

  virtual task run();
    longint unsigned t;
    int count[NCLUSTER];
    int hit[NCLUSTER];
    int unwarned[NCLUSTER];

    // Level 0 counts without throttling, so no level decrease blanks the second trip
    write("WARN_LEVEL", 0);
    write("WARN_HOLD", 4);
    write("WARN_WINDOW", WINDOW);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);

    // Trips at samples t and t + 40, crossings at t + 60, t + 80 and t + 200
    note("trips at samples t and t + 40, crossings at t + 60, t + 80 and t + 200");
    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 10);
    pulse(t + 40, CLUSTER, 12, 10);
    crossing(t + 60, CLUSTER, CODE, t + 61);
    crossing(t + 80, CLUSTER, CODE, t + 81);
    crossing(t + 200, CLUSTER, CODE, t + 201);
    expect_pair_at("first trip", "WARN_COUNT", CLUSTER, t + COUNT_DELAY - 2, 0, 1);
    expect_pair_at("second trip", "WARN_COUNT", CLUSTER, t + 40 + COUNT_DELAY - 2, 1, 2);
    expect_pair_at("crossing two trips after", "WARN_HIT", CLUSTER, t + 60 + COUNT_DELAY - 2, 0, 1);
    expect_read_at("second crossing", "WARN_HIT", CLUSTER, t + 80 + COUNT_DELAY + 2, 1);
    expect_read_at("second crossing", "DRP_UNWARNED", CLUSTER, t + 80 + COUNT_DELAY + 6, 0);
    expect_pair_at("crossing out of the window", "DRP_UNWARNED", CLUSTER,
                   t + 200 + COUNT_DELAY - 2, 0, 1);
    settle();
    foreach (count[k]) begin
      count[k] = k == CLUSTER ? 2 : 0;
      hit[k] = k == CLUSTER ? 1 : 0;
      unwarned[k] = k == CLUSTER ? 1 : 0;
    end
    expect_counters("two trips in one window", count, hit, unwarned);

    // A window of 0 leaves every crossing unwarned, also one sample after a trip
    note("window 0: a crossing one sample after a trip is unwarned");
    write("WARN_WINDOW", 0);
    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 10);
    crossing(t + 1, CLUSTER, CODE, t + 2);
    expect_pair_at("window 0", "DRP_UNWARNED", CLUSTER, t + 1 + COUNT_DELAY - 2, 1, 2);
    settle();
    count[CLUSTER] = 3;
    unwarned[CLUSTER] = 2;
    expect_counters("window 0", count, hit, unwarned);
  endtask

endclass
