// Trip and crossing in one sample inside an earlier trip's window
class test_warn_trip_cross_credit extends test_warn_base;

  localparam int CLUSTER = 3;
  localparam int WINDOW = 100;

  task credit_case();
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned t2;
    int shallow;
    note("trip at t0, trip and crossing at t0 + 40, crossing at t0 + 60");
    shallow = code_for_level(CLUSTER, 1);
    t0 = env.tick + 10;
    t1 = t0 + 40;
    t2 = t1 + 20;
    pulse(t0, CLUSTER, 12, 4);
    pulse(t1, CLUSTER, 12, 4);
    crossing(t1, CLUSTER, shallow, t1 + 1);
    crossing(t2, CLUSTER, shallow, t2 + 1);

    // The first trip warns the crossing of t1, which takes its credit
    expect_list_at("after the first trip", '{"WARN_COUNT", "WARN_TRIPPED"}, '{CLUSTER, 0},
                   t0 + COUNT_DELAY, '{1, 32'h1 << CLUSTER});
    expect_pair_at("trip and crossing in one sample", "WARN_HIT", CLUSTER, t1 + COUNT_DELAY - 2, 0,
                   1);
    expect_list_at("trip and crossing in one sample", '{"DRP_UNWARNED", "WARN_COUNT"},
                   '{CLUSTER, CLUSTER}, t1 + COUNT_DELAY + 3, '{0, 2});

    // The new trip keeps its own credit for the next crossing
    expect_pair_at("crossing after both trips", "WARN_HIT", CLUSTER, t2 + COUNT_DELAY - 2, 1, 2);
    expect_read_at("crossing after both trips", "DRP_UNWARNED", CLUSTER, t2 + COUNT_DELAY + 3, 0);
    settle();
    expect_reg("end", "WARN_COUNT", CLUSTER, 2);
    expect_reg("end", "WARN_HIT", CLUSTER, 2);
    expect_reg("end", "DRP_UNWARNED", CLUSTER, 0);
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", 16);
    write("WARN_LEVEL", 0);
    write("WARN_BLANK", 0);
    write("WARN_HOLD", 10);
    write("WARN_WINDOW", WINDOW);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    credit_case();
  endtask

endclass
