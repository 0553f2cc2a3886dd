// Every cluster crossing in one cycle, then ringing re-trips
class test_evt_log_burst_ringing extends test_evt_base;

  // Cross every cluster at t, t + 2 and t + 4, re-arming in between
  function void ring_all(longint unsigned t);
    for (int k = 0; k < NCLUSTER; k++) begin
      env.detector.force_at(t, k, 30 - k);
      env.detector.force_at(t + 1, k, 40);
      env.detector.force_at(t + 2, k, 28);
      env.detector.force_at(t + 3, k, 44);
      env.detector.force_at(t + 4, k, k);
      env.detector.force_at(t + 5, k, 48);
      env.detector.force_at(t + 6, k, -1);
    end
  endfunction

  virtual task run();
    longint unsigned t;
    logic [31:0] value;
    int entries;
    evt_start();
    write("DRP_RELEASE_DWELL", 2);
    env.wait_cycles(20);

    // Burst with no reads: 32 entries written, the third wave dropped
    note("16 clusters at t, t + 2 and t + 4 with no pop");
    t = env.tick + 10;
    ring_all(t);
    env.wait_tick(t + 12);
    expect_reg("DRP_EVENT_COUNT", 32);
    expect_reg("DRP_EVENT_DROPPED", 16);
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.EVT_OVERFLOW", value[10], 1);
    for (int k = 0; k < NCLUSTER; k++) pop_expect(k, 30 - k, timebase(t));
    for (int k = 0; k < NCLUSTER; k++) pop_expect(k, 28, timebase(t + 2));
    expect_reg("DRP_EVENT_LOG", 0);
    write("DRP_EVENT_DROPPED", 0);
    write("IRQ_STATUS", 32'h400);
    check_eq("o_irq rises after the first burst", irq_rises, 1);

    // Same burst with a pop in the fourth cycle: one slot frees for cluster 0 of the third wave
    note("same burst with a pop in the fourth cycle");
    t = env.tick + 10;
    ring_all(t);
    read_at("DRP_EVENT_LOG", t + 4, value);
    check_eq("pop in the fourth cycle", value, 32'h8000_0000 | 30);
    env.wait_tick(t + 12);
    expect_reg("DRP_EVENT_COUNT", 32);
    expect_reg("DRP_EVENT_DROPPED", 15);
    for (int k = 1; k < NCLUSTER; k++) pop_expect(k, 30 - k, timebase(t));
    for (int k = 0; k < NCLUSTER; k++) pop_expect(k, 28, timebase(t + 2));
    pop_expect(0, 0, timebase(t + 4));
    expect_reg("DRP_EVENT_LOG", 0);
    write("DRP_EVENT_DROPPED", 0);
    write("IRQ_STATUS", 32'h400);

    // Same burst drained while it arrives
    note("same burst drained as it arrives");
    t = env.tick + 10;
    ring_all(t);
    env.wait_tick(t + 3);
    drain(entries, 48);
    env.wait_tick(t + 12);
    drain(entries);
    expect_reg("DRP_EVENT_COUNT", 0);
    check_eq("o_irq rises", irq_rises, 3);
  endtask

endclass
