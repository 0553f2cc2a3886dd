// Status, interrupt and event-log registers while every group is locked
class test_lock_status_usable extends test_lock_base;

  lat_irq_logger irq_log;

  virtual function void configure();
    irq_log = new();
    env.hooks.push_back(irq_log);
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  virtual task run();
    longint unsigned t;
    logic [31:0] value;
    write("LOCK", 32'h7F);
    expect_reg("LOCK", 32'h7F);

    // Interrupt enable and W1C status
    note("IRQ_ENABLE and IRQ_STATUS under lock");
    write("IRQ_ENABLE", 32'h1 << 9);
    expect_reg("IRQ_ENABLE", 32'h1 << 9);
    t = env.tick + 10;
    env.detector.force_at(t, 6, 28);
    env.detector.force_at(t + 1, 6, 48);
    env.detector.force_at(t + 2, 6, -1);
    env.wait_tick(t + 8);
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.DRP_CROSS after a crossing", value[9], 1);
    check_eq("o_irq with DRP_CROSS enabled", env.vif.irq, 1);
    write("IRQ_STATUS", 32'h1 << 9);
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.DRP_CROSS after the clear", value[9], 0);
    env.wait_cycles(1);
    check_eq("o_irq after the clear", env.vif.irq, 0);
    write("IRQ_ENABLE", 0);

    // The event log pops and its drop count clears
    note("event log under lock");
    read("DRP_EVENT_LOG", value);
    check_eq("DRP_EVENT_LOG under lock", value, 32'h8000_0000 | 6 << 16 | 28);
    read("DRP_EVENT_TS_LO", value);
    check_eq("DRP_EVENT_TS_LO under lock", value, 32'(t - env.reset_release_tick));
    write("DRP_EVENT_DROPPED", 0);
    expect_reg("DRP_EVENT_COUNT", 0);

    // Every other W1C register takes a write
    note("W1C registers under lock");
    write("TLM_MISSING_LO", 32'hFFFF_FFFF);
    write("TLM_MISSING_HI", 32'hFFFF_FFFF);
    write("TLM_OOS_LO", 32'hFFFF_FFFF);
    write("TLM_OOS_HI", 32'hFFFF_FFFF);
    write("DVFS_VREG_ERR_LO", 32'hFFFF_FFFF);
    write("DVFS_VREG_ERR_HI", 32'hFFFF_FFFF);
    write("DVFS_PLL_ERR_LO", 32'hFFFF_FFFF);
    write("DVFS_PLL_ERR_HI", 32'hFFFF_FFFF);
    write("IRQ_STATUS", 32'hFFFF_FFFF);
    write("LOCK", 32'h7F);

    // Every group still refuses
    note("every group still locked");
    for (int group = 0; group < NGROUPS; group++) begin
      string names[$];
      logic [31:0] held;
      group_regs(group, names);
      foreach (names[i]) begin
        read(names[i], held);
        write(names[i], other_value(names[i], held), 0, 1);
      end
    end
    write("LIM_COMMIT", 1, 0, 1);
  endtask

endclass
