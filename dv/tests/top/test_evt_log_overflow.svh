// Event log overflow, drop count and its saturation
class test_evt_log_overflow extends test_evt_base;

  virtual task run();
    longint unsigned t;
    longint unsigned first;
    logic [31:0] value;
    logic [31:0] dropped;
    int popped;
    int entries;
    evt_ringer ring;
    evt_start();
    write("DRP_RELEASE_DWELL", 3);
    env.wait_cycles(20);

    // Cross 40 times, one cluster every 50 cycles, popping every 400 cycles
    note("40 crossings with a pop every 400 cycles");
    first = env.tick + 10;
    for (int i = 0; i < 40; i++) trip_at(first + 50 * longint'(i), (5 * i) % NCLUSTER, 8 + i % 20);
    popped = 0;
    for (int i = 1; i <= 4; i++) begin
      env.wait_tick(first + 400 * longint'(i));
      read("DRP_EVENT_LOG", value);
      if (value[31]) popped++;
    end
    env.wait_tick(first + 50 * 40 + 10);
    read("DRP_EVENT_DROPPED", dropped);
    read("DRP_EVENT_COUNT", value);
    check_eq("entries held", value, 32);
    check_eq("popped, held and dropped crossings", popped + 32 + int'(dropped), 40);
    check_eq("o_irq rises", irq_rises, 1);
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.EVT_OVERFLOW", value[10], 1);

    // Clear the interrupt and the count, then drain the 32 entries in order
    write("IRQ_STATUS", 32'h400);
    env.wait_cycles(2);
    check_eq("o_irq after the clear", env.vif.irq, 0);
    write("DRP_EVENT_DROPPED", 0);
    expect_reg("DRP_EVENT_DROPPED", 0);
    for (int i = popped; i < 32 + popped; i++) begin
      t = first + 50 * longint'(i);
      pop_expect((5 * i) % NCLUSTER, 8 + i % 20, timebase(t));
    end
    expect_reg("DRP_EVENT_LOG", 0);

    // Fill the log again
    note("drop in the cycle of a drop-count clear");
    for (int i = 0; i < 32; i++) trip_at(env.tick + 10 + 20 * longint'(i), i % NCLUSTER);
    env.wait_cycles(10 + 20 * 32 + 10);
    expect_reg("DRP_EVENT_COUNT", 32);

    // Clear with the access phase in the cycle that drops three crossings
    t = env.tick + 10;
    trip_mask(t, 16'h0124);
    write("DRP_EVENT_DROPPED", 0, 0, 0, t + 2);
    expect_reg("DRP_EVENT_DROPPED", 3);
    write("IRQ_STATUS", 32'h400);

    // Set beats clear: a drop in the cycle of the W1C write keeps the bit
    t = env.tick + 10;
    trip_at(t, 6);
    write("IRQ_STATUS", 32'h400, 0, 0, t + 2);
    read("IRQ_STATUS", value);
    check_eq("EVT_OVERFLOW set in the cycle of its clear", value[10], 1);
    expect_reg("DRP_EVENT_DROPPED", 4);

    // Ring every cluster for 8,400 cycles into the full log to saturate the count
    note("saturate the drop count");
    write("IRQ_STATUS", 32'h400);
    ring = new();
    ring.from = env.tick + 10;
    ring.stop = ring.from + 8400;
    ring.mask = 16'hFFFF;
    env.hooks.push_back(ring);
    env.wait_tick(ring.from + 4100);
    read("DRP_EVENT_DROPPED", value);
    if (value < 30000 || value >= 32'hFFFF) error($sformatf("drop count %0d halfway", value));
    env.wait_tick(ring.stop + 10);
    expect_reg("DRP_EVENT_DROPPED", 32'hFFFF);
    expect_reg("DRP_EVENT_COUNT", 32);
    drain(entries);
    check_eq("entries after saturation", entries, 32);
    write("DRP_EVENT_DROPPED", 0);
    expect_reg("DRP_EVENT_DROPPED", 0);
    check_eq("o_irq rises", irq_rises, 4);
  endtask

endclass
