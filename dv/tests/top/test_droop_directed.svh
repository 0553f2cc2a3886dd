// Directed droop cases with exact port timing
class test_droop_directed extends test_drp_base;

  // Trip one cluster and release it, checking the rise and the ramp at the ports
  task single_trip(int cluster, int code, int level, int dwell, bit scope_group);
    longint unsigned t;
    longint unsigned release_tick;
    t = env.tick + 4;
    env.detector.force_at(t, cluster, code);
    release_tick = t + 10;
    env.detector.force_at(release_tick, cluster, 48);
    for (int g = 0; g < NGROUP; g++) begin
      if (scope_group && g != cluster / 4) env.expect_thr(t + 6, g, 0, 0);
      else begin
        env.expect_thr(t + 5, g, 0, 0);
        env.expect_thr(t + 6, g, level);
        // The first dwell cycle is two cycles after the re-arm sample
        for (int step = 1; step <= level; step++) begin
          env.expect_thr(release_tick + 2 + longint'(dwell * step) + 2, g, level - step + 1, 0);
          env.expect_thr(release_tick + 2 + longint'(dwell * step) + 3, g, level - step);
        end
      end
    end
    env.wait_tick(release_tick + 2 + longint'(dwell * level) + 8);
    env.detector.force_at(env.tick + 1, cluster, -1);
    drain_expectations();
  endtask

  task latency_every_cluster();
    note("latency of a crossing on every cluster, both scopes");
    write("DRP_RELEASE_DWELL", 5);
    for (int k = 0; k < NCLUSTER; k++) single_trip(k, 30, 1, 5, 0);
    write("DRP_SCOPE", 1);
    for (int k = 0; k < NCLUSTER; k++) single_trip(k, 24, 3, 5, 1);
    write("DRP_SCOPE", 0);
  endtask

  // Trip code 0x2A on cluster 5 with re-arm 0 and a dwell of 96
  task requirement_writes();
    longint unsigned t;
    logic [31:0] value;
    note("DRP_THRESH[5] = 0x2A and DRP_RELEASE_DWELL = 96");
    write("DRP_THRESH", 32'h2A, 5);
    write("DRP_RELEASE_DWELL", 96);
    read("DRP_THRESH", value, 5);
    check_eq("DRP_THRESH[5]", value, 32'h2A);

    // Code 43 is above the trip code and never trips
    t = env.tick + 4;
    env.detector.force_at(t, 5, 43);
    env.expect_thr(t + 6, 0, 0, 0);

    // Code 42 trips, and sitting on it never re-arms
    t = t + 20;
    env.detector.force_at(t, 5, 42);
    for (int g = 0; g < NGROUP; g++) env.expect_thr(t + 6, g, 1);
    for (int i = 20; i < 300; i += 20)
      for (int g = 0; g < NGROUP; g++) env.expect_thr(t + longint'(i), g, 1, 0);
    env.wait_tick(t + 100);
    read("DRP_TRIPPED", value);
    if (!value[5]) error("cluster 5 re-armed while its code sat on the trip code");
    env.wait_tick(t + 300);
    drain_expectations();

    // Code 43 re-arms, and the ramp holds each level for 96 cycles
    t = env.tick + 4;
    env.detector.force_at(t, 5, 43);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(t + 2 + 96 + 2, g, 1, 0);
      env.expect_thr(t + 2 + 96 + 3, g, 0);
    end
    env.wait_tick(t + 120);
    drain_expectations();
    read("DRP_TRIPPED", value);
    if (value[5]) error("cluster 5 did not re-arm at the trip code plus one");

    // Alternate 42 and 43: every 42 after a 43 trips again and holds level 1
    t = env.tick + 4;
    for (int i = 0; i < 40; i++) env.detector.force_at(t + longint'(i), 5, (i % 2 == 0) ? 42 : 43);
    env.detector.force_at(t + 40, 5, 48);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(t + 6, g, 1);
      env.expect_thr(t + 39 + 2 + 96 + 2, g, 1, 0);
      env.expect_thr(t + 39 + 2 + 96 + 3, g, 0);
    end
    env.wait_tick(t + 160);
    drain_expectations();
    env.detector.force_at(env.tick + 1, 5, -1);
    write("DRP_THRESH", reset_value("DRP_THRESH", 5), 5);
  endtask

  // A deepening droop escalates at sample plus 6 each time
  task deepening();
    longint unsigned t;
    int codes[4] = '{31, 27, 19, 8};
    int levels[4] = '{1, 2, 4, 7};
    int offsets[4] = '{0, 3, 5, 8};
    note("deepening droop on cluster 9");
    write("DRP_RELEASE_DWELL", 5);
    t = env.tick + 4;
    for (int i = 0; i < 4; i++) begin
      env.detector.force_at(t + longint'(offsets[i]), 9, codes[i]);
      for (int g = 0; g < NGROUP; g++) env.expect_thr(t + longint'(offsets[i]) + 6, g, levels[i]);
    end
    env.detector.force_at(t + 30, 9, 48);
    for (int step = 1; step <= 7; step++)
      for (int g = 0; g < NGROUP; g++)
        env.expect_thr(t + 30 + 2 + longint'(5 * step) + 3, g, 7 - step);
    env.wait_tick(t + 90);
    drain_expectations();
    env.detector.force_at(env.tick + 1, 9, -1);
  endtask

  // A trip during the release ramp takes the level up and restarts the dwell
  task trip_during_release();
    longint unsigned t;
    longint unsigned rearm_tick;
    note("trip during the release ramp");
    write("DRP_RELEASE_DWELL", 20);
    t = env.tick + 4;
    env.detector.force_at(t, 2, 22);
    for (int g = 0; g < NGROUP; g++) env.expect_thr(t + 6, g, 3);
    env.detector.force_at(t + 10, 2, 48);

    // Level 3 drops to 2 at 10 + 2 + 20 + 3, then a shallow trip holds level 2
    for (int g = 0; g < NGROUP; g++) env.expect_thr(t + 35, g, 2);
    env.detector.force_at(t + 40, 2, 31);
    rearm_tick = t + 60;
    env.detector.force_at(rearm_tick, 2, 48);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(t + 55, g, 2, 0);
      env.expect_thr(rearm_tick + 2 + 20 + 2, g, 2, 0);
      env.expect_thr(rearm_tick + 2 + 20 + 3, g, 1);
    end

    // A deeper trip while the ramp is at level 1 raises the level at sample plus 6
    env.detector.force_at(rearm_tick + 30, 2, 10);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(rearm_tick + 35, g, 1, 0);
      env.expect_thr(rearm_tick + 36, g, 6);
    end
    env.detector.force_at(rearm_tick + 40, 2, 48);
    for (int g = 0; g < NGROUP; g++) env.expect_thr(rearm_tick + 40 + 2 + 20 + 3, g, 5);
    env.wait_tick(rearm_tick + 40 + 2 + 6 * 20 + 10);
    drain_expectations();
    env.detector.force_at(env.tick + 1, 2, -1);
  endtask

  // Two-of-three filter
  task filter_cases();
    longint unsigned t;
    note("two-of-three filter");
    write("DRP_FILTER", 1);
    write("DRP_RELEASE_DWELL", 4);

    // One below sample alone never crosses
    t = env.tick + 4;
    env.detector.force_at(t, 11, 30);
    env.detector.force_at(t + 1, 11, 48);
    for (int g = 0; g < NGROUP; g++) env.expect_thr(t + 7, g, 0, 0);

    // Below, above, below crosses on the third sample
    t = t + 20;
    env.detector.force_at(t, 11, 30);
    env.detector.force_at(t + 1, 11, 48);
    env.detector.force_at(t + 2, 11, 30);
    env.detector.force_at(t + 3, 11, 48);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(t + 7, g, 0, 0);
      env.expect_thr(t + 8, g, 1);
      env.expect_thr(t + 3 + 2 + 4 + 3, g, 0);
    end
    env.wait_tick(t + 30);
    drain_expectations();
    env.detector.force_at(env.tick + 1, 11, -1);
    write("DRP_FILTER", 0);
  endtask

  // A trip-code write that completes in tick w applies to the sample of w + 1
  task write_at_crossing();
    longint unsigned w;
    note("threshold write landing on a crossing");
    write("DRP_RELEASE_DWELL", 4);
    w = env.tick + 10;
    env.detector.force_at(w - 3, 7, 38);
    env.detector.force_at(w + 8, 7, 48);
    fork
      write("DRP_THRESH", 32'h2C28, 7, 0, w - 1);
    join_none
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(w + 6, g, 0, 0);
      env.expect_thr(w + 7, g, 1);
    end
    env.wait_tick(w + 40);
    drain_expectations();

    // Lowering the trip code in the cycle before a crossing hides it
    w = env.tick + 10;
    env.detector.force_at(w + 1, 7, 38);
    fork
      write("DRP_THRESH", 32'h2420, 7, 0, w - 1);
    join_none
    for (int g = 0; g < NGROUP; g++) env.expect_thr(w + 7, g, 0, 0);
    env.wait_tick(w + 20);
    drain_expectations();
    env.detector.force_at(env.tick + 1, 7, -1);
  endtask

  virtual task run();
    env.detector.noise_amp = 1;
    env.wait_cycles(50);
    latency_every_cluster();
    requirement_writes();
    deepening();
    trip_during_release();
    filter_cases();
    write_at_crossing();
    note($sformatf("%0d port expectations checked", env.thr_checked));
    if (env.thr_checked < 500) error("fewer port checks than planned");
  endtask

endclass
