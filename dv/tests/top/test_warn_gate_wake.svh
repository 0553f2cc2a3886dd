// Core gated and woken in a warning
class test_warn_gate_wake extends test_warn_base;

  localparam int DWELL = 16;
  localparam int HOLD = 300;
  localparam int CLUSTER = 3;
  localparam int FULL = 15;
  localparam int LOW = 10;

  // A gated core counts 0 whatever rate it drives, so the fast average at shift 0 is the cluster rate
  task expect_fast(string what, longint unsigned setup_tick, int cluster_rate);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr("WARN_AVG", CLUSTER)), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("%s: WARN_AVG read answered PSLVERR", what));
    check_eq($sformatf("%s: fast average set up in tick %0d", what, setup_tick), value & 32'h3FFF,
             256 * cluster_rate);
  endtask

  task gate_in_warning();
    longint unsigned t;
    longint unsigned gate_tick;
    longint unsigned wake_tick;
    note("core gated and woken while the warning holds");
    t = env.tick + 10;
    rate_at(t, CLUSTER, FULL);
    expect_all(t + PORT_DELAY, 2);
    gate_tick = t + 50;
    wake_tick = t + 100;
    gate_at(gate_tick, 4 * CLUSTER, 1);
    gate_at(wake_tick, 4 * CLUSTER, 0);
    expect_fast("gated in the warning", gate_tick + 2, 3 * FULL);
    expect_fast("gated in the warning, last sample before the wake", wake_tick + 1, 3 * FULL);
    expect_fast("woken in the warning", wake_tick + 4, 4 * FULL);

    // The wake rises while the flag is high, so it is no trip and the floor holds for its count
    expect_all(wake_tick + PORT_DELAY, 2, 0);
    expect_all(wake_tick + PORT_DELAY + 1, 2, 0);
    expect_read_at("wake in the warning", "WARN_COUNT", CLUSTER, wake_tick + COUNT_DELAY + 2, 1);
    expect_all(t + HOLD + 4 + DWELL + 2, 2, 0);
    expect_ramp('1, t + HOLD + 4, DWELL, 2, 0);
    env.wait_tick(t + HOLD + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A core of a full-rate cluster gated until the averages settle, then woken, trips on the wake sample
  task wake_trips(int core);
    longint unsigned gate_tick;
    longint unsigned wake_tick;
    note($sformatf("core %0d gated, settled and woken", core));
    gate_tick = env.tick + 10;
    wake_tick = gate_tick + 200;
    gate_at(gate_tick, core, 1);
    gate_at(wake_tick, core, 0);
    expect_all(gate_tick + PORT_DELAY, 0, 0);
    expect_all(gate_tick + PORT_DELAY + 1, 0, 0);
    expect_fast("gated", wake_tick - 1, 3 * FULL);
    expect_all(wake_tick + PORT_DELAY - 1, 0, 0);
    expect_all(wake_tick + PORT_DELAY, 2);
    expect_ramp('1, wake_tick + HOLD + 4, DWELL, 2, 0);
    env.wait_tick(wake_tick + HOLD + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_HOLD", HOLD);
    warn_shift(0, 4);
    rate_at(env.tick + 2, CLUSTER, LOW);
    env.wait_cycles(600);
    write("WARN_CTRL", 1);
    gate_in_warning();
    wake_trips(4 * CLUSTER + 1);
    wake_trips(4 * CLUSTER + 3);
    expect_reg("after the wakes", "WARN_COUNT", CLUSTER, 3);
    check_count(40);
  endtask

endclass
