// Droop ramp down to the warning floor
class test_warn_droop_ramp_floor extends test_warn_base;

  localparam int DWELL = 24;
  localparam int HOLD = 600;
  localparam int DROOP_CLUSTER = 9;
  localparam int WARN_CLUSTER = 2;

  // The warning comes during the droop, the ramp starts after it
  task floor_under_droop(int warn_level);
    longint unsigned c;
    longint unsigned t;
    longint unsigned rearm;
    longint unsigned flag_low;
    logic [31:0] value;
    note($sformatf("droop at level 6 with a warning at level %0d held under it", warn_level));
    write("WARN_LEVEL", warn_level);
    c = env.tick + 10;
    t = c + 20;
    rearm = c + 40;
    crossing(c, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, 6), rearm);
    pulse(t, WARN_CLUSTER, 12, 4);
    expect_all(c + DROOP_PORT_DELAY - 1, 0, 0);
    expect_all(c + DROOP_PORT_DELAY, 6);
    expect_all(t + PORT_DELAY, 6, 0);

    // The ramp steps once per dwell down to the floor and holds there
    expect_ramp('1, rearm + 2, DWELL, 6, warn_level);
    for (longint unsigned i = 1; i < 10; i++)
      expect_all(rearm + 2 + longint'(DWELL * (6 - warn_level)) + 3 + i * 40, warn_level, 0);

    // The flag holds for its hold count, then the ramp goes on from its first dwell cycle
    flag_low = t + HOLD + 4;
    expect_all(flag_low + DWELL + 2, warn_level, 0);
    expect_ramp('1, flag_low, DWELL, warn_level, 0);
    env.wait_tick(rearm + 200);
    read("DRP_GROUP_LEVEL", value);
    check_eq("DRP_GROUP_LEVEL at the floor", value, 32'(warn_level) * 32'h1111);
    read("WARN_TRIPPED", value);
    check_eq("WARN_TRIPPED at the floor", value, 32'h1 << WARN_CLUSTER);
    env.wait_tick(flag_low + longint'(DWELL * warn_level) + 10);
    drain_expectations();
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_HOLD", HOLD);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    floor_under_droop(2);
    floor_under_droop(4);
    check_count(200);
  endtask

endclass
