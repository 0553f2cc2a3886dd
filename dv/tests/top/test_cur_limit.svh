// Rail-current throttle and release ramp
class test_cur_limit extends test_drp_base;

  virtual function void configure();
    env.adc.enable = 0;
  endfunction

  // Send samples on one rail every 400 cycles from a tick, returning the last tick
  function longint unsigned samples(longint unsigned from, int rail, int values[$]);
    foreach (values[i]) env.adc.sample_at(from + 400 * longint'(i), rail, values[i]);
    return from + 400 * longint'(values.size() - 1);
  endfunction

  virtual task run();
    longint unsigned t;
    longint unsigned trip_tick;
    longint unsigned release_tick;
    int dwell = 10;
    int level = 5;
    logic [31:0] value;

    write("CT_CUR_LIMIT", 2000, 1);
    write("CT_TRIP_COUNT", 3);
    write("CT_RELEASE_COUNT", 2);
    write("CT_CUR_LEVEL", level);
    write("DRP_RELEASE_DWELL", dwell);

    // Two over samples, one under, then three over, and the third of the run trips
    note("rail 1 trips on the third consecutive over-limit sample");
    t = env.tick + 20;
    trip_tick = samples(t, 1, '{2100, 2300, 1900, 2001, 2500, 2400});
    for (int g = 0; g < NGROUP; g++) env.expect_thr(trip_tick + 3, g, 0, 0);
    env.expect_thr(trip_tick + 4, 1, level);
    for (int g = 0; g < NGROUP; g++) if (g != 1) env.expect_thr(trip_tick + 4, g, 0, 0);

    // Over samples during the hold change nothing, and two under samples release
    release_tick = samples(trip_tick + 400, 1, '{3000, 2000, 1999});
    env.expect_thr(release_tick - 400 + 3, 1, level, 0);
    for (int step = 1; step <= level; step++) begin
      env.expect_thr(release_tick + 1 + longint'(dwell * step) + 2, 1, level - step + 1, 0);
      env.expect_thr(release_tick + 1 + longint'(dwell * step) + 3, 1, level - step);
    end
    env.wait_tick(trip_tick + 100);
    read("CT_CUR_HOLD", value);
    check_eq("CT_CUR_HOLD during the trip", value & 32'hF, 32'h2);
    read("CT_CUR_LATEST", value, 1);
    check_eq("CT_CUR_LATEST[1]", value, 2400);
    env.wait_tick(release_tick + 1 + longint'(dwell * level) + 20);
    drain_expectations();
    read("CT_CUR_HOLD", value);
    check_eq("CT_CUR_HOLD after the release", value & 32'hF, 0);

    // A droop on top of a current hold takes the maximum and releases by the ramp
    note("droop on a rail that holds a current trip");
    write("CT_CUR_LEVEL", 2);
    write("CT_CUR_LIMIT", 2000, 3);
    t = env.tick + 20;
    trip_tick = samples(t, 3, '{2100, 2100, 2100});
    env.expect_thr(trip_tick + 4, 3, 2);
    env.detector.force_at(trip_tick + 50, 14, 14);
    for (int g = 0; g < NGROUP; g++) env.expect_thr(trip_tick + 56, g, 5);
    env.detector.force_at(trip_tick + 60, 14, 48);

    // The rail still holds, so its group stays up while the others ramp down
    env.expect_thr(trip_tick + 1000, 3, 5, 0);
    env.expect_thr(trip_tick + 1000, 0, 0, 0);
    env.wait_tick(trip_tick + 2000);
    drain_expectations();
    env.detector.force_at(env.tick + 1, 14, -1);
    release_tick = samples(env.tick + 10, 3, '{100, 100});
    env.wait_tick(release_tick + 200);
    if (group_level(3) != 0) error("group 3 did not release after the current fell");
  endtask

endclass
