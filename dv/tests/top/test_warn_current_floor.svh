// Rail-current trips and holds under a warning floor
class test_warn_current_floor extends test_warn_base;

  localparam int DWELL = 20;
  localparam int HOLD = 300;
  localparam int CUR_LEVEL = 5;
  localparam int LIMIT = 2000;
  localparam int CLUSTER = 0;

  // Rail 1 trips above the floor and releases to it, rail 2 holds its group past the flag
  task trips_under_floor();
    longint unsigned t;
    longint unsigned s1;
    longint unsigned s2;
    longint unsigned flag_end;
    logic [NGROUP-1:0] rail1;
    logic [NGROUP-1:0] rail2;
    note("current trips of rails 1 and 2 while a warning holds every group at 2");
    rail1 = NGROUP'(1) << 1;
    rail2 = NGROUP'(1) << 2;
    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 4);
    expect_all(t + PORT_DELAY, 2);
    flag_end = t + HOLD + 4;

    // Rail 1: trip to 5 in s1 + 4, an over sample during the hold, release by dwell to the floor
    s1 = t + 30;
    env.adc.sample_at(s1, 1, LIMIT + 100);
    env.adc.sample_at(s1 + 50, 1, LIMIT + 500);
    env.adc.sample_at(s1 + 100, 1, LIMIT - 1000);
    expect_groups(s1 + 3, rail1, 2, 0);
    expect_groups(s1 + 4, rail1, CUR_LEVEL);
    expect_groups(s1 + 4, ~rail1, 2, 0);
    expect_groups(s1 + 100 + 1 + DWELL + 2, rail1, CUR_LEVEL, 0);
    expect_ramp(rail1, s1 + 101, DWELL, CUR_LEVEL, 2);
    expect_groups(flag_end - 1, rail1, 2, 0);

    // Rail 2: trip to 5 while the floor holds, hold through the flag's end, then the ramp to 0
    s2 = t + 200;
    env.adc.sample_at(s2, 2, LIMIT + 100);
    env.adc.sample_at(s2 + 200, 2, LIMIT - 1000);
    expect_groups(s2 + 4, rail2, CUR_LEVEL);
    expect_ramp(~rail2, flag_end, DWELL, 2, 0);
    expect_groups(flag_end + 2 * DWELL + 10, rail2, CUR_LEVEL, 0);
    expect_ramp(rail2, s2 + 201, DWELL, CUR_LEVEL, 0);
    env.wait_tick(s2 + 201 + CUR_LEVEL * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A current trip at the floor's own level changes no port, and its hold keeps the floor's level
  task trip_at_floor();
    longint unsigned t;
    longint unsigned s;
    logic [NGROUP-1:0] rail3;
    note("current trip of rail 3 at the warning level, hold past the flag");
    rail3 = NGROUP'(1) << 3;
    write("CT_CUR_LEVEL", 2);
    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 4);
    expect_all(t + PORT_DELAY, 2);
    s = t + 40;
    env.adc.sample_at(s, 3, LIMIT + 100);
    env.adc.sample_at(s + HOLD, 3, LIMIT - 1000);
    expect_groups(s + 4, rail3, 2, 0);
    expect_ramp(~rail3, t + HOLD + 4, DWELL, 2, 0);
    expect_groups(t + HOLD + 4 + 2 * DWELL + 10, rail3, 2, 0);
    expect_ramp(rail3, s + HOLD + 1, DWELL, 2, 0);
    env.wait_tick(s + HOLD + 2 * DWELL + 20);
    drain_expectations();
    write("CT_CUR_LEVEL", CUR_LEVEL);
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    for (int r = 0; r < NRAIL; r++) write("CT_CUR_LIMIT", LIMIT, r);
    write("CT_TRIP_COUNT", 1);
    write("CT_RELEASE_COUNT", 1);
    write("CT_CUR_LEVEL", CUR_LEVEL);
    write("WARN_BLANK", 0);
    write("WARN_HOLD", HOLD);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    trips_under_floor();
    trip_at_floor();
    check_count(60);
  endtask

endclass
