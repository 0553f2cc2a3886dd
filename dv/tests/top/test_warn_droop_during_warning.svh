// Droops during a warning
class test_warn_droop_during_warning extends test_warn_base;

  localparam int DWELL = 20;
  localparam int HOLD = 200;
  localparam int WARN_CLUSTER = 0;
  localparam int DROOP_CLUSTER = 10;
  localparam int SHALLOW_CLUSTER = 1;

  task droop_in_warning();
    longint unsigned t;
    longint unsigned c;
    longint unsigned r;
    logic [NGROUP-1:0] droop_group;
    note("warning on every group, droop and escalation on one, shallow droop on another");
    droop_group = NGROUP'(1) << (DROOP_CLUSTER / 4);
    t = env.tick + 10;
    pulse(t, WARN_CLUSTER, 12, 4);
    expect_all(t + PORT_DELAY, 2);

    // The droop escalates at sample plus 6, the other groups stay at the floor
    c = t + 20;
    env.detector.force_at(c, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, 5));
    env.detector.force_at(c + 5, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, 7));
    env.detector.force_at(c + 15, DROOP_CLUSTER, NOMINAL_CODE);
    expect_groups(c + DROOP_PORT_DELAY - 1, droop_group, 2, 0);
    expect_groups(c + DROOP_PORT_DELAY, droop_group, 5);
    expect_groups(c + DROOP_PORT_DELAY, ~droop_group, 2, 0);
    expect_groups(c + 5 + DROOP_PORT_DELAY, droop_group, 7);

    // A crossing whose severity is below the floor changes nothing
    crossing(c + 8, SHALLOW_CLUSTER, code_for_level(SHALLOW_CLUSTER, 1), c + 9);
    expect_groups(c + 8 + DROOP_PORT_DELAY, NGROUP'(1) << (SHALLOW_CLUSTER / 4), 2, 0);

    // The droop group ramps to the floor, then every group leaves it after the flag re-arms
    r = c + 15 + 2;
    expect_ramp(droop_group, r, DWELL, 7, 2);
    expect_groups(r + 5 * DWELL + 40, ~droop_group, 2, 0);
    expect_ramp('1, t + HOLD + 4, DWELL, 2, 0);
    env.wait_tick(t + HOLD + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("DRP_SCOPE", 1);
    write("WARN_HOLD", HOLD);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    droop_in_warning();
    check_count(40);
  endtask

endclass
