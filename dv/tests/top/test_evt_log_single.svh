// One crossing at a time through the event log
class test_evt_log_single extends test_evt_base;

  virtual task run();
    longint unsigned t;
    logic [31:0] value;
    evt_start();
    env.wait_cycles(20);

    // Cross cluster 7 and read in its write cycle, one cycle before the entry is visible
    note("single crossing, read before and after it is visible");
    t = env.tick + 10;
    trip_at(t, 7, 30);
    read_at("DRP_EVENT_COUNT", t + 3, value);
    check_eq("DRP_EVENT_COUNT in the cycle before the entry is visible", value, 0);
    read_at("DRP_EVENT_COUNT", t + 6, value);
    check_eq("DRP_EVENT_COUNT after one crossing", value, 1);
    pop_expect(7, 30, timebase(t));
    expect_reg("DRP_EVENT_COUNT", 0);

    // Pop in the first cycle the entry is visible
    note("pop in the fourth cycle after the crossing");
    t = env.tick + 10;
    trip_at(t, 12, 17);
    read_at("DRP_EVENT_LOG", t + 4, value);
    check_eq("DRP_EVENT_LOG at the fourth cycle", value, 32'h8000_0000 | 12 << 16 | 17);
    expect_reg("DRP_EVENT_TS_LO", 32'(timebase(t)));
    expect_reg("DRP_EVENT_TS_HI", 32'(timebase(t) >> 32));

    // A pop one cycle early finds the log empty, and the entry stays for the next pop
    note("pop one cycle early");
    t = env.tick + 10;
    trip_at(t, 0, 31);
    read_at("DRP_EVENT_LOG", t + 3, value);
    check_eq("DRP_EVENT_LOG in the write cycle", value, 0);
    pop_expect(0, 31, timebase(t));

    // Every cluster once, one at a time, at codes down to 0
    note("every cluster in turn");
    for (int k = 0; k < NCLUSTER; k++) begin
      t = env.tick + 5;
      trip_at(t, k, (3 * k) % 33);
      env.wait_tick(t + 6);
      pop_expect(k, (3 * k) % 33, timebase(t));
    end
    expect_reg("DRP_EVENT_LOG", 0);
    expect_reg("DRP_EVENT_DROPPED", 0);
    check_eq("o_irq rises", irq_rises, 0);
  endtask

endclass
