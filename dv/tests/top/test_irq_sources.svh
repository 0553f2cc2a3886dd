// Interrupt sources and the status words behind them

// Keep o_irq and one cluster's thermal codes by tick
class lat_irq_trace extends lat_hook;
  bit irq_at[longint unsigned];
  int therm_at[longint unsigned];
  int cluster;

  virtual function void cycle(lat_env env);
    if (env.in_reset) return;
    if ($isunknown(env.vif.irq)) env.log.error(env.tick, "o_irq is X");
    irq_at[env.tick] = env.vif.irq === 1'b1;

    // Hooks run before the plant drives this tick, so these are the inputs of the last one
    if (env.vif.therm_valid[cluster] === 1'b1)
      therm_at[env.tick - 1] = int'(env.vif.therm_code[cluster]);
  endfunction
endclass

class test_irq_sources extends test_drp_base;

  localparam int THERM_CLUSTER = 5;
  localparam int THERM_OVER = 7;
  localparam int CUR_TRIP = 8;
  localparam int DRP_CROSS = 9;
  // Bits this test never sets, and the capping bits that the epoch loop sets on its own
  localparam logic [31:0] QUIET_BITS = 32'h473;
  localparam logic [31:0] CAP_BITS = 32'h00C;

  lat_irq_trace trace;

  virtual function void configure();
    trace = new();
    trace.cluster = THERM_CLUSTER;
    env.hooks.push_back(trace);
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  function void expect_irq(string what, longint unsigned at_tick, bit level);
    if (!trace.irq_at.exists(at_tick))
      error($sformatf("%s: o_irq was not sampled in tick %0d", what, at_tick));
    else if (trace.irq_at[at_tick] != level)
      error($sformatf("%s: o_irq %0d in tick %0d, expected %0d", what, trace.irq_at[at_tick],
                      at_tick, level));
  endfunction

  // Check o_irq over a span of ticks, reporting the first mismatch only
  function void expect_irq_span(string what, longint unsigned first, longint unsigned last,
                                bit level);
    for (longint unsigned t = first; t <= last; t++) begin
      if (trace.irq_at.exists(t) && trace.irq_at[t] == level) continue;
      expect_irq(what, t, level);
      return;
    end
  endfunction

  // Read IRQ_STATUS, with its setup phase in a given tick when that is not 0
  task status(string what, logic [31:0] expected, longint unsigned setup_tick = 0);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr("IRQ_STATUS")), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("%s: IRQ_STATUS read answered PSLVERR", what));
    if ((value & QUIET_BITS) != 0)
      error($sformatf("%s: IRQ_STATUS 0x%08x has a bit set that no event of the test sets", what,
                      value));
    check_eq($sformatf("%s: IRQ_STATUS without the capping bits", what), value & ~CAP_BITS,
             expected);
  endtask

  task expect_reg(string name, logic [31:0] expected, int element = 0);
    logic [31:0] value;
    read(name, value, element);
    check_eq($sformatf("%s[%0d]", name, element), value, expected);
  endtask

  // One crossing of a cluster, re-armed in the next cycle
  function void crossing(longint unsigned at_tick, int cluster, int code);
    env.detector.force_at(at_tick, cluster, code);
    env.detector.force_at(at_tick + 1, cluster, 48);
    env.detector.force_at(at_tick + 2, cluster, -1);
  endfunction

  // First tick from a given one in which the bench sends the thermal cluster's code
  function longint unsigned therm_tick(longint unsigned from);
    longint unsigned t = from;
    while ((t + 64 * THERM_CLUSTER) % env.therm_period != 0) t++;
    return t;
  endfunction

  task run_cross();
    longint unsigned t;
    longint unsigned done;
    note("DRP_CROSS: set, o_irq, clear and the enable");
    status("after reset", 0);
    write("IRQ_ENABLE", 32'h1 << DRP_CROSS);

    // The pulse of a crossing in t is high in t + 2, so the bit reads 1 from t + 3
    t = env.tick + 10;
    crossing(t, 3, 28);
    status("read set up in the pulse cycle", 0, t + 2);
    env.wait_tick(t + 8);
    expect_irq("crossing of cluster 3", t + 2, 0);
    expect_irq("crossing of cluster 3", t + 3, 1);
    status("after the crossing", 32'h1 << DRP_CROSS);
    write("IRQ_STATUS", 32'h1 << DRP_CROSS);
    done = env.apb.last_tick;
    status("after the clear", 0);
    expect_irq("clearing write", done, 1);
    expect_irq("clearing write", done + 1, 0);

    t = env.tick + 10;
    crossing(t, 9, 28);
    status("read set up in the cycle after the pulse", 32'h1 << DRP_CROSS, t + 3);
    write("IRQ_STATUS", 32'h1 << DRP_CROSS);

    // A clear in the pulse cycle loses to the set, a clear one cycle later wins
    note("DRP_CROSS: clear in the pulse cycle and in the cycle after");
    t = env.tick + 10;
    crossing(t, 12, 20);
    write("IRQ_STATUS", 32'h1 << DRP_CROSS, 0, 0, t + 1);
    status("clear in the pulse cycle", 32'h1 << DRP_CROSS);
    expect_irq_span("clear in the pulse cycle", t + 3, env.tick, 1);
    write("IRQ_STATUS", 32'h1 << DRP_CROSS);
    t = env.tick + 10;
    crossing(t, 13, 28);
    write("IRQ_STATUS", 32'h1 << DRP_CROSS, 0, 0, t + 2);
    status("clear one cycle after the pulse", 0);
    expect_irq("clear one cycle after the pulse", t + 3, 1);
    expect_irq("clear one cycle after the pulse", t + 4, 0);

    // With the bit set, o_irq follows the enable from the cycle after each write
    note("IRQ_ENABLE writes with DRP_CROSS set");
    t = env.tick + 10;
    crossing(t, 0, 28);
    env.wait_tick(t + 8);
    write("IRQ_ENABLE", 0);
    done = env.apb.last_tick;
    expect_irq("disabling write", done, 1);
    expect_irq("disabling write", done + 1, 0);
    write("IRQ_ENABLE", 32'h7FF & ~(32'h1 << DRP_CROSS) & ~CAP_BITS);
    env.wait_cycles(20);
    expect_irq_span("other enables only", done + 1, env.tick, 0);
    write("IRQ_ENABLE", 32'h1 << DRP_CROSS);
    done = env.apb.last_tick;
    expect_irq("enabling write", done, 0);
    expect_irq("enabling write", done + 1, 1);
    write("IRQ_STATUS", 32'h1 << DRP_CROSS);
    write("IRQ_ENABLE", 0);
  endtask

  task run_current();
    longint unsigned s;
    longint unsigned done;
    note("CUR_TRIP: trip pulse, hold, release and a clear in the sample cycle");
    write("CT_TRIP_COUNT", 1);
    write("CT_RELEASE_COUNT", 1);
    write("CT_CUR_LIMIT", 1000, 2);
    write("IRQ_ENABLE", 32'h1 << CUR_TRIP);

    // The trip pulse is high in the sample cycle, so the bit reads 1 from the next
    s = env.tick + 10;
    env.adc.sample_at(s, 2, 1500);
    status("read set up in the tripping sample's cycle", 0, s);
    env.wait_tick(s + 6);
    expect_irq("rail 2 trip", s, 0);
    expect_irq("rail 2 trip", s + 1, 1);
    status("after the trip", 32'h1 << CUR_TRIP);
    expect_reg("CT_CUR_HOLD", 32'h4);
    write("IRQ_STATUS", 32'h1 << CUR_TRIP);
    done = env.apb.last_tick;
    expect_irq("clearing write", done + 1, 0);

    // An over sample during the hold is no trip
    s = env.tick + 10;
    env.adc.sample_at(s, 2, 1600);
    env.wait_tick(s + 6);
    status("over sample during the hold", 0);
    expect_irq_span("over sample during the hold", done + 1, env.tick, 0);

    // One sample at the limit releases, and the next over sample trips again
    s = env.tick + 10;
    env.adc.sample_at(s, 2, 1000);
    env.wait_tick(s + 6);
    expect_reg("CT_CUR_HOLD", 0);
    status("release", 0);
    s = env.tick + 10;
    env.adc.sample_at(s, 2, 1001);
    write("IRQ_STATUS", 32'h1 << CUR_TRIP, 0, 0, s - 1);
    status("clear in the sample cycle", 32'h1 << CUR_TRIP);
    expect_irq_span("clear in the sample cycle", s + 1, env.tick, 1);
    write("IRQ_STATUS", 32'h1 << CUR_TRIP);
    write("IRQ_ENABLE", 0);
    s = env.tick + 10;
    env.adc.sample_at(s, 2, 0);
    env.wait_tick(s + 4);
  endtask

  task run_thermal();
    longint unsigned s;
    longint unsigned done;
    logic [31:0] value;
    note("THERM_OVER: first code above the limit, a level held high, limit writes");
    write("CT_THERM_LIMIT", 1, THERM_CLUSTER);
    write("IRQ_ENABLE", 32'h1 << THERM_OVER);
    expect_reg("CT_THERM_OVER", 0);

    // Start the thermal traffic well before the cluster's next slot
    s = therm_tick(env.tick + 200);
    env.wait_tick(s - 100);
    env.therm_enable = 1;
    status("read set up in the cycle after the sample", 0, s + 1);
    env.wait_tick(s + 6);
    if (!trace.therm_at.exists(s)) begin
      error($sformatf("no thermal code of cluster %0d in tick %0d", THERM_CLUSTER, s));
      return;
    end
    if (trace.therm_at[s] <= 1)
      error($sformatf("thermal code %0d is not above the limit of 1", trace.therm_at[s]));
    note($sformatf("cluster %0d sent code %0d in tick %0d against the limit of 1", THERM_CLUSTER,
                   trace.therm_at[s], s));
    expect_irq("first code above the limit", s + 1, 0);
    expect_irq("first code above the limit", s + 2, 1);
    status("after the first code above the limit", 32'h1 << THERM_OVER);
    expect_reg("CT_THERM_LATEST", trace.therm_at[s], THERM_CLUSTER);
    expect_reg("CT_THERM_OVER", 32'h1 << THERM_CLUSTER);

    // The level stays high through the next code, which is no new rise
    write("IRQ_STATUS", 32'h1 << THERM_OVER);
    done = env.apb.last_tick;
    s = therm_tick(env.tick + 1);
    env.wait_tick(s + 20);
    if (!trace.therm_at.exists(s)) error($sformatf("no thermal code in tick %0d", s));
    status("level held through the next code", 0);
    expect_irq_span("level held through the next code", done + 1, env.tick, 0);
    expect_reg("CT_THERM_OVER", 32'h1 << THERM_CLUSTER);

    // A limit write moves the level from the cycle after it completes
    write("CT_THERM_LIMIT", 32'h3FF, THERM_CLUSTER);
    expect_reg("CT_THERM_OVER", 0);
    status("limit raised", 0);
    write("CT_THERM_LIMIT", 1, THERM_CLUSTER);
    done = env.apb.last_tick;
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.THERM_OVER read set up in the cycle after the limit applies",
             value[THERM_OVER], 1);
    expect_irq("limit lowered", done + 1, 0);
    expect_irq("limit lowered", done + 2, 1);
    write("IRQ_STATUS", 32'h1 << THERM_OVER);
    write("IRQ_ENABLE", 0);
    write("CT_THERM_LIMIT", 32'h3FF, THERM_CLUSTER);
    status("thermal done", 0);
  endtask

  // Tripped clusters and group levels in steady holds
  task run_droop_words();
    longint unsigned t;
    note("DRP_TRIPPED and DRP_GROUP_LEVEL");
    expect_reg("DRP_TRIPPED", 0);
    expect_reg("DRP_GROUP_LEVEL", 0);

    // Depth 12 is level 4 and depth 6 level 2 with the reset depths 4, 8, 12 and so on
    write("DRP_SCOPE", 1);
    t = env.tick + 10;
    env.detector.force_at(t, 6, 20);
    env.detector.force_at(t, 13, 26);
    env.wait_tick(t + 40);
    status("two crossings", 32'h1 << DRP_CROSS);
    write("IRQ_STATUS", 32'h1 << DRP_CROSS);
    expect_reg("DRP_TRIPPED", 32'h1 << 6 | 32'h1 << 13);
    expect_reg("DRP_GROUP_LEVEL", 32'h2040);
    write("DRP_SCOPE", 0);
    env.wait_tick(t + 80);
    expect_reg("DRP_GROUP_LEVEL", 32'h4444);
    status("clusters held tripped", 0);

    // Re-arm both, and every group ramps down to 0 in 4 dwells of 16 cycles
    t = env.tick + 10;
    env.detector.force_at(t, 6, 48);
    env.detector.force_at(t, 13, 48);
    env.detector.force_at(t + 1, 6, -1);
    env.detector.force_at(t + 1, 13, -1);
    env.wait_tick(t + 20);
    expect_reg("DRP_TRIPPED", 0);
    env.wait_tick(t + 200);
    expect_reg("DRP_GROUP_LEVEL", 0);
  endtask

  virtual task run();
    run_cross();
    run_current();
    run_thermal();
    run_droop_words();
    env.wait_cycles(50);
  endtask

endclass
