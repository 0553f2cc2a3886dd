// Floor released by a rise code of 0
class test_warn_rise_zero_release extends test_warn_base;

  localparam int DWELL = 20;
  localparam int HOLD = 1000;
  localparam int CLUSTER = 11;
  localparam int RISE = 8;
  localparam int REARM = 4;

  // Rise code 0 with its access phase in w: the flag is low from w + 2, the first dwell cycle
  task release_by_write(int scope);
    longint unsigned t;
    longint unsigned w;
    logic [NGROUP-1:0] groups;
    note($sformatf("rise code 0 written while cluster %0d holds, scope %0d", CLUSTER, scope));
    write("WARN_SCOPE", scope);
    groups = scope ? NGROUP'(1) << (CLUSTER / 4) : '1;
    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 4);
    expect_groups(t + PORT_DELAY, groups, 2);
    expect_groups(t + PORT_DELAY, ~groups, 0, 0);
    w = t + 100;
    expect_read_at("flag held", "WARN_TRIPPED", 0, w - 4, 32'h1 << CLUSTER);
    warn_thresh(CLUSTER, 0, REARM, 0, w - 1);
    if (env.apb.last_tick != w) error($sformatf("rise write completed in tick %0d, not %0d",
                                                env.apb.last_tick, w));
    expect_read_at("flag after the write", "WARN_TRIPPED", 0, w + 2, 0);
    expect_groups(w + 2 + DWELL + 2, groups, 2, 0);
    expect_ramp(groups, w + 2, DWELL, 2, 0);
    env.wait_tick(w + 2 + 2 * DWELL + 10);
    drain_expectations();
    warn_thresh(CLUSTER, RISE, REARM);
    write("WARN_SCOPE", 0);
    settle();
  endtask

  // A rise during rise code 0 trips in the first decision after a nonzero code is in force
  task trip_after_write();
    longint unsigned s;
    longint unsigned w;
    note("rise under rise code 0, then the code written back while the rise lasts");
    warn_thresh(CLUSTER, 0, REARM);
    s = env.tick + 10;
    rate_at(s, CLUSTER, 15);
    w = s + 8;
    expect_all(s + PORT_DELAY, 0, 0);
    expect_all(s + PORT_DELAY + 1, 0, 0);
    warn_thresh(CLUSTER, RISE, REARM, 0, w - 1);
    if (env.apb.last_tick != w) error($sformatf("rise write completed in tick %0d, not %0d",
                                                env.apb.last_tick, w));
    expect_all(w + 5, 0, 0);
    expect_all(w + 6, 2);
    rate_at(w + 20, CLUSTER, BASE_RATE);
    env.wait_tick(w + 30);
    drain_expectations();
    expect_reg("after the late trip", "WARN_COUNT", CLUSTER, 3);
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_HOLD", HOLD);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    release_by_write(0);
    release_by_write(1);
    trip_after_write();
    check_count(40);
  endtask

endclass
