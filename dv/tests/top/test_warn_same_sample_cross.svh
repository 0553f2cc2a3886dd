// Warning trip and droop crossing in one sample
class test_warn_same_sample_cross extends test_warn_base;

  localparam int DWELL = 16;
  localparam int HOLD = 100;
  localparam int WINDOW = 100;

  // Both count, the crossing is unwarned, and the trip keeps its credit for the next crossing
  task same_sample(int cluster);
    longint unsigned t;
    int shallow;
    note($sformatf("trip and crossing of cluster %0d in one sample", cluster));
    shallow = code_for_level(cluster, 1);
    t = env.tick + 10;
    pulse(t, cluster, 12, 4);
    crossing(t, cluster, shallow, t + 1);
    expect_all(t + DROOP_PORT_DELAY - 1, 0, 0);
    expect_all(t + DROOP_PORT_DELAY, 1);
    expect_all(t + PORT_DELAY, 2);
    expect_pair_at("crossing in the trip's sample", "DRP_UNWARNED", cluster, t + COUNT_DELAY - 2,
                   0, 1);
    expect_read_at("crossing in the trip's sample", "WARN_HIT", cluster, t + COUNT_DELAY + 3, 0);

    // The next crossing, inside the window, takes the new trip's credit
    crossing(t + 30, cluster, shallow, t + 31);
    expect_all(t + 30 + DROOP_PORT_DELAY, 2, 0);
    expect_pair_at("crossing after the trip", "WARN_HIT", cluster, t + 30 + COUNT_DELAY - 2, 0, 1);
    expect_read_at("crossing after the trip", "DRP_UNWARNED", cluster, t + 30 + COUNT_DELAY + 3, 1);
    expect_read_at("crossing after the trip", "WARN_COUNT", cluster, t + 30 + COUNT_DELAY + 6, 1);
    settle();
  endtask

  // The warning flag and a crossing reach the channel in one cycle, which takes the larger level
  task same_cycle(int cluster, int droop_level);
    longint unsigned t;
    int top;
    note($sformatf("warning of sample t and severity %0d crossing of sample t + 1 on cluster %0d",
                   droop_level, cluster));
    top = droop_level > 2 ? droop_level : 2;
    t = env.tick + 10;
    pulse(t, cluster, 12, 4);
    crossing(t + 1, cluster, code_for_level(cluster, droop_level), t + 2);
    expect_all(t + PORT_DELAY - 1, 0, 0);
    expect_all(t + PORT_DELAY, top);
    expect_all(t + PORT_DELAY + 1, top, 0);

    // The dwell restarts in that cycle, so a level above the floor steps DWELL cycles after the re-arm
    if (droop_level > 2) expect_ramp('1, t + 4, DWELL, droop_level, 2);
    expect_ramp('1, t + HOLD + 4, DWELL, 2, 0);
    env.wait_tick(t + HOLD + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_HOLD", HOLD);
    write("WARN_WINDOW", WINDOW);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    same_sample(4);
    same_sample(13);
    same_cycle(9, 1);
    same_cycle(1, 5);
    check_count(40);
  endtask

endclass
