// IRQ_STATUS.WARN_TRIP cleared around the cycle a trip sets it
class test_warn_irq_set_clear extends test_warn_base;

  localparam int DWELL = 20;
  localparam int CLUSTER = 6;

  lat_irq_trace trace;
  lat_irq_logger irq_log;

  virtual function void configure();
    super.configure();
    trace = new();
    irq_log = new();
    env.hooks.push_back(trace);
    env.hooks.push_back(irq_log);
  endfunction

  function void expect_irq(string what, longint unsigned at_tick, bit level);
    if (!trace.irq_at.exists(at_tick))
      error($sformatf("%s: o_irq not sampled in tick %0d", what, at_tick));
    else if (trace.irq_at[at_tick] != level)
      error($sformatf("%s: o_irq %0d in tick %0d, expected %0d", what, trace.irq_at[at_tick],
                      at_tick, level));
  endfunction

  task expect_trip_bit(string what, longint unsigned setup_tick, bit expected);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr("IRQ_STATUS")), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("%s: IRQ_STATUS read answered PSLVERR", what));
    if (value[WARN_TRIP] != expected)
      error($sformatf("%s: IRQ_STATUS.WARN_TRIP set up in tick %0d reads %0d, expected %0d", what,
                      setup_tick, value[WARN_TRIP], expected));
  endtask

  // Clear with its access phase in t + offset of a trip of sample t, the bit set or not before
  task clear_case(int offset, bit set_before);
    string what;
    longint unsigned t;
    longint unsigned a;
    longint unsigned set_tick;
    bit slverr;
    what = $sformatf("clear in t + %0d with the bit %0s before", offset, set_before ? "set" : "clear");
    note(what);
    if (!set_before) write("IRQ_STATUS", 32'h1 << WARN_TRIP);
    expect_trip_bit(what, 0, set_before);
    t = env.tick + 10;
    a = t + longint'(offset);
    set_tick = t + COUNT_DELAY;
    pulse(t, CLUSTER, 12, 4);
    expect_all(t + PORT_DELAY, 2);
    env.apb.write(14'(reg_addr("IRQ_STATUS")), 32'h1 << WARN_TRIP, slverr, 4'hf, -1, a - 1);
    if (slverr) error($sformatf("%s: the clear answered PSLVERR", what));

    // Set wins in t + 4, a clear before it is undone by the set, a clear after it holds
    expect_trip_bit(what, a + 2, a < set_tick);
    for (longint unsigned i = t; i <= a + 2; i++)
      expect_irq(what, i, i >= set_tick ? (a < set_tick || i <= a) : (set_before && i <= a));
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_BLANK", 0);
    write("WARN_HOLD", 10);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    write("IRQ_ENABLE", 32'h1 << WARN_TRIP);
    env.wait_cycles(20);
    clear_case(4, 0);
    clear_case(4, 1);
    clear_case(3, 1);
    clear_case(5, 1);
    write("IRQ_ENABLE", 0);
    write("IRQ_STATUS", 32'hFFF);
    check_count(16);
  endtask

endclass
