// Reset with crossings in flight and a read in cycle 0
class test_evt_log_reset_traffic extends test_evt_base;

  virtual task run();
    longint unsigned t;
    longint unsigned cycle_zero;
    logic [31:0] value;
    int entries;
    evt_start();
    write("DRP_RELEASE_DWELL", 2);
    env.wait_cycles(20);

    // Fill the log past full so the count, holding register and interrupt are set
    note("fill and overflow, then reset");
    for (int i = 0; i < 40; i++) trip_at(env.tick + 10 + 3 * longint'(i), i % NCLUSTER, 25);
    env.wait_cycles(10 + 3 * 40 + 4);
    pop_expect(0, 25, timebase(env.tick) - 3 * 40 - 4);
    read("DRP_EVENT_DROPPED", value);
    if (value == 0) error("no crossing dropped before the reset");

    // Cross in the three cycles before reset and during it, then read in cycle 0
    t = env.tick + 10;
    trip_at(t - 1, 2);
    trip_at(t, 3);
    trip_at(t + 1, 4);
    env.reset_at(t + 2, 4);
    cycle_zero = t + 6;
    env.detector.force_at(t + 3, 5, 20);
    env.detector.force_at(cycle_zero + 1, 5, -1);
    read_at("DRP_EVENT_COUNT", cycle_zero, value);
    check_eq("DRP_EVENT_COUNT in cycle 0", value, 0);
    check_eq("reset release tick", env.reset_release_tick, cycle_zero);

    // Cluster 5 held below its trip code through reset crosses at cycle 0
    note("crossing held through reset is logged at cycle 0");
    read("DRP_EVENT_DROPPED", value);
    check_eq("DRP_EVENT_DROPPED after reset", value, 0);
    read("DRP_EVENT_TS_LO", value);
    check_eq("DRP_EVENT_TS_LO after reset", value, 0);
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.EVT_OVERFLOW after reset", value[10], 0);
    pop_expect(5, 20, 0);
    expect_reg("DRP_EVENT_LOG", 0);

    // Reset in the cycle after a pop's setup phase, then pop in cycle 0
    note("pop aborted by reset, pop in cycle 0");
    evt_start();
    t = env.tick + 10;
    trip_at(t, 9);
    env.reset_at(t + 5, 3);
    begin
      bit slverr;
      env.apb.read(14'(reg_addr("DRP_EVENT_LOG")), value, slverr, -1, t + 4);
      if (!env.apb.last_aborted) error("read with its access phase in reset was not aborted");
    end
    read_at("DRP_EVENT_LOG", t + 8, value);
    check_eq("DRP_EVENT_LOG in cycle 0", value, 0);

    // Crossings in cycles 0 to 2 after a reset
    note("crossings right after reset");
    evt_start();
    env.reset_at(env.tick + 5, 2);
    cycle_zero = env.tick + 7;
    trip_at(cycle_zero, 2);
    trip_at(cycle_zero + 1, 10);
    trip_at(cycle_zero + 2, 12);
    read_at("DRP_EVENT_LOG", cycle_zero, value);
    check_eq("DRP_EVENT_LOG in cycle 0", value, 0);
    read_at("DRP_EVENT_LOG", cycle_zero + 3, value);
    check_eq("DRP_EVENT_LOG in cycle 3", value, 0);
    read_at("DRP_EVENT_LOG", cycle_zero + 6, value);
    check_eq("DRP_EVENT_LOG in cycle 6", value, 32'h8000_0000 | 2 << 16 | 30);
    pop_expect(10, 30, 1);
    pop_expect(12, 30, 2);

    // Read with its setup phase in reset
    t = env.tick + 10;
    env.reset_at(t, 3);
    read_at("DRP_EVENT_LOG", t + 2, value, 1);
    env.wait_tick(t + 4);
    drain(entries);
    check_eq("entries after the last reset", entries, 0);
  endtask

endclass
