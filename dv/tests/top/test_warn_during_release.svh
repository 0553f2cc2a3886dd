// Warnings during a release ramp
class test_warn_during_release extends test_warn_base;

  localparam int DWELL = 30;
  localparam int HOLD = 60;
  localparam int BLANK = 20;
  localparam int DROOP_CLUSTER = 1;
  localparam int WARN_CLUSTER = 8;

  // Droop of one level whose ramp step to 0 is at o_level in the returned cycle
  task droop_to_zero(output longint unsigned decrease);
    longint unsigned c;
    c = env.tick + 10;
    crossing(c, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, 1), c + 5);
    expect_all(c + DROOP_PORT_DELAY, 1);
    decrease = c + 5 + 2 + DWELL;
    expect_all(decrease + 3, 0);
  endtask

  // A decrease in cycle u blanks the decisions of u + 1 to u + BLANK, so the step trips one sample late
  task blank_last_cycle();
    longint unsigned u;
    longint unsigned s;
    note("rise decided in the last blanked cycle trips on the next sample");
    droop_to_zero(u);
    s = u + BLANK - 2;
    pulse(s, WARN_CLUSTER, 12, 4);
    expect_all(s + PORT_DELAY, 0, 0);
    expect_all(s + PORT_DELAY + 1, 2);
    expect_ramp('1, s + 1 + HOLD + 4, DWELL, 2, 0);
    env.wait_tick(s + HOLD + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A decision in the cycle of the decrease is not blanked
  task decrease_cycle();
    longint unsigned u;
    longint unsigned s;
    note("rise decided in the cycle of a decrease trips");
    droop_to_zero(u);
    s = u - 2;
    pulse(s, WARN_CLUSTER, 12, 4);
    expect_all(u + 4, 0, 0);
    expect_all(u + 5, 2);
    expect_ramp('1, s + HOLD + 4, DWELL, 2, 0);
    env.wait_tick(s + HOLD + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A warning while the ramp is above the floor changes nothing until the ramp reaches it
  task warning_above_floor();
    longint unsigned c;
    longint unsigned r;
    longint unsigned t;
    note("warning while the ramp is above the floor");
    c = env.tick + 10;
    crossing(c, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, 5), c + 10);
    r = c + 10 + 2;
    t = r + DWELL + 5;
    pulse(t, WARN_CLUSTER, 12, 4);
    expect_all(c + DROOP_PORT_DELAY, 5);
    expect_all(t + PORT_DELAY, 4, 0);
    expect_ramp('1, r, DWELL, 5, 2);
    expect_all(t + HOLD + 4 + DWELL + 2, 2, 0);
    expect_ramp('1, t + HOLD + 4, DWELL, 2, 0);
    env.wait_tick(t + HOLD + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A warning whose floor is above the ramp raises it at sample plus 7
  task warning_raises_ramp();
    longint unsigned c;
    longint unsigned r;
    longint unsigned t;
    note("warning at level 3 while the ramp is at 2");
    write("WARN_LEVEL", 3);
    c = env.tick + 10;
    crossing(c, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, 5), c + 10);
    r = c + 10 + 2;
    t = r + 3 * DWELL + 5;
    pulse(t, WARN_CLUSTER, 12, 4);
    expect_ramp('1, r, DWELL, 5, 2);
    expect_all(t + PORT_DELAY - 1, 2, 0);
    expect_all(t + PORT_DELAY, 3);
    expect_ramp('1, t + HOLD + 4, DWELL, 3, 0);
    env.wait_tick(t + HOLD + 3 * DWELL + 20);
    drain_expectations();
    write("WARN_LEVEL", 2);
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_HOLD", HOLD);
    write("WARN_BLANK", BLANK);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    blank_last_cycle();
    decrease_cycle();
    write("WARN_BLANK", 0);
    warning_above_floor();
    warning_raises_ramp();
    check_count(150);
  endtask

endclass
