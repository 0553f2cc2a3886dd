// Warning raise and droop escalation of one channel in one cycle
class test_warn_raise_escalation extends test_warn_base;

  localparam int DWELL = 20;
  localparam int HOLD = 100;
  localparam int WARN_CLUSTER = 8;
  localparam int DROOP_CLUSTER = 9;

  // A tripped cluster at severity 1 deepens in sample t + 1, the warning of sample t rises
  task raise_meets_escalation(int floor, int severity);
    longint unsigned c;
    longint unsigned t;
    longint unsigned release_start;
    int top;
    logic [NGROUP-1:0] group;
    note($sformatf("warning floor %0d and escalation to %0d seen in one cycle", floor, severity));
    group = NGROUP'(1) << (DROOP_CLUSTER / 4);
    top = severity > floor ? severity : floor;
    write("WARN_LEVEL", floor);

    // The crossing leaves the cluster tripped at severity 1
    c = env.tick + 10;
    env.detector.force_at(c, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, 1));
    expect_groups(c + DROOP_PORT_DELAY, group, 1);
    t = c + 20;
    pulse(t, WARN_CLUSTER, 12, 4);
    env.detector.force_at(t + 1, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, severity));
    env.detector.force_at(t + 30, DROOP_CLUSTER, NOMINAL_CODE);
    expect_groups(t + PORT_DELAY - 1, group, 1, 0);
    expect_groups(t + PORT_DELAY, group, top);
    expect_groups(t + PORT_DELAY, ~group, 0, 0);

    // Above the floor the droop ramp runs down to it, then the floor releases after the hold
    release_start = t + 32;
    if (top > floor) expect_ramp(group, release_start, DWELL, top, floor);
    else expect_groups(release_start + DWELL + 10, group, top, 0);
    expect_groups(t + HOLD + 3, group, floor, 0);
    expect_ramp(group, t + HOLD + 4, DWELL, floor, 0);
    env.wait_tick(t + HOLD + floor * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("DRP_SCOPE", 1);
    write("WARN_SCOPE", 1);
    write("WARN_BLANK", 0);
    write("WARN_HOLD", HOLD);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    raise_meets_escalation(2, 5);
    raise_meets_escalation(4, 3);
    raise_meets_escalation(3, 3);
    check_count(25);
  endtask

endclass
