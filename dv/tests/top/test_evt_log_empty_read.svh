// Reads of an empty event log
class test_evt_log_empty_read extends test_evt_base;

  virtual task run();
    longint unsigned t;
    logic [31:0] value;

    // Read the empty log from cycle 0
    note("empty log after reset");
    read_at("DRP_EVENT_LOG", env.tick + 1, value);
    check_eq("DRP_EVENT_LOG after reset", value, 0);
    expect_reg("DRP_EVENT_TS_LO", 0);
    expect_reg("DRP_EVENT_TS_HI", 0);
    expect_reg("DRP_EVENT_COUNT", 0);
    expect_reg("DRP_EVENT_DROPPED", 0);
    evt_start();

    // Pop one entry, then read the empty log twice
    note("the holding register keeps the last entry");
    t = env.tick + 100;
    trip_at(t, 9, 25);
    env.wait_tick(t + 8);
    pop_expect(9, 25, timebase(t));
    for (int i = 0; i < 2; i++) begin
      expect_reg("DRP_EVENT_LOG", 0);
      expect_reg("DRP_EVENT_TS_LO", 32'(timebase(t)));
      expect_reg("DRP_EVENT_TS_HI", 0);
      expect_reg("DRP_EVENT_COUNT", 0);
    end

    // Read empty back to back with no gap
    note("back-to-back empty reads");
    begin
      logic [31:0] values[$];
      longint unsigned setups[$];
      env.apb.burst_read(14'(reg_addr("DRP_EVENT_LOG")), 4, env.tick + 2, values, setups);
      foreach (values[i]) check_eq("back-to-back empty read", values[i], 0);
    end

    // Write the drop count of an empty log
    write("DRP_EVENT_DROPPED", 32'hFFFF_FFFF);
    expect_reg("DRP_EVENT_DROPPED", 0);
    expect_reg("DRP_EVENT_TS_LO", 32'(timebase(t)));

    // A read in the crossing's write cycle is empty and the next read of the burst pops it
    note("empty read racing a crossing");
    t = env.tick + 10;
    trip_at(t, 15, 0);
    begin
      logic [31:0] values[$];
      longint unsigned setups[$];
      env.apb.burst_read(14'(reg_addr("DRP_EVENT_LOG")), 3, t + 2, values, setups);
      check_eq("read in the crossing's second cycle", values[0], 0);
      check_eq("read in the crossing's fourth cycle", values[1], 32'h8000_0000 | 15 << 16);
      check_eq("read after the only entry", values[2], 0);
    end
    expect_reg("DRP_EVENT_TS_LO", 32'(timebase(t)));
    check_eq("o_irq rises", irq_rises, 0);
  endtask

endclass
