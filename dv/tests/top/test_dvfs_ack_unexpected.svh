// Unexpected acknowledges at the device ports and the interrupt that follows them

// Keep o_irq by tick and raise chosen acknowledges over the plant's own
class lat_ack_injector extends lat_hook;
  bit irq_at[longint unsigned];
  longint unsigned vreg_from[NV];
  longint unsigned vreg_until[NV];
  longint unsigned pll_from[NF];
  longint unsigned pll_until[NF];

  virtual function void cycle(lat_env env);
    if (!env.in_reset) begin
      if ($isunknown(env.vif.irq)) env.log.error(env.tick, "o_irq is X");
      irq_at[env.tick] = env.vif.irq === 1'b1;
    end
  endfunction

  // Drive the acknowledges of each tick after the plant has driven its own
  task drive(lat_env env);
    forever begin
      @(negedge env.vif.clk);
      #1;
      for (int d = 0; d < NV; d++)
      if (env.tick >= vreg_from[d] && env.tick < vreg_until[d]) env.vif.vreg_ack[d] = 1'b1;
      for (int f = 0; f < NF; f++)
      if (env.tick >= pll_from[f] && env.tick < pll_until[f]) env.vif.pll_ack[f] = 1'b1;
    end
  endtask
endclass

class test_dvfs_ack_unexpected extends lat_test_base;

  localparam int ACK_UNEXPECTED = 6;
  localparam int DVFS_ERR = 5;
  localparam int SYNC_AND_FLAG = 4;

  lat_ack_injector inject;
  int rises_checked;

  virtual function void configure();
    inject = new();
    env.hooks.push_back(inject);
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  function void expect_irq(string what, longint unsigned at_tick, bit level);
    if (!inject.irq_at.exists(at_tick))
      error($sformatf("%s: o_irq was not sampled in tick %0d", what, at_tick));
    else if (inject.irq_at[at_tick] != level)
      error($sformatf("%s: o_irq %0d in tick %0d, expected %0d", what, inject.irq_at[at_tick],
                      at_tick, level));
  endfunction

  function void expect_irq_span(string what, longint unsigned first, longint unsigned last,
                                bit level);
    for (longint unsigned t = first; t <= last; t++) begin
      if (inject.irq_at.exists(t) && inject.irq_at[t] == level) continue;
      expect_irq(what, t, level);
      return;
    end
  endfunction

  // Raise one acknowledge from tick at for a number of ticks
  function void raise_ack(bit pll, int domain, longint unsigned at, int ticks);
    if (pll) begin
      inject.pll_from[domain] = at;
      inject.pll_until[domain] = at + longint'(ticks);
    end else begin
      inject.vreg_from[domain] = at;
      inject.vreg_until[domain] = at + longint'(ticks);
    end
  endfunction

  // An acknowledge high at the port in tick p is seen in p + 2, flagged in p + 3 and raises
  // o_irq in p + 4
  task idle_case(string what, bit pll, int domain);
    longint unsigned at;
    logic [31:0] value;
    at = env.tick + 20;
    note($sformatf("%s: acknowledge high from tick %0d for 40 ticks", what, at));
    raise_ack(pll, domain, at, 40);
    env.wait_tick(at + 10);
    expect_irq_span({what, " before the flag"}, at - 10, at + SYNC_AND_FLAG - 1, 0);
    expect_irq({what, " flagged"}, at + SYNC_AND_FLAG, 1);
    rises_checked++;

    // A clear while the same level stays high must not bring the flag back
    write("IRQ_STATUS", 32'h1 << ACK_UNEXPECTED);
    env.wait_tick(at + 60);
    expect_irq_span({what, " after the clear, same level"}, env.apb.last_tick + 1, at + 59, 0);
    read("IRQ_STATUS", value);
    check_eq({what, " IRQ_STATUS.DVFS_ERR"}, value[DVFS_ERR], 0);
    check_eq({what, " IRQ_STATUS.ACK_UNEXPECTED after the level"}, value[ACK_UNEXPECTED], 0);

    // The next high level is flagged again
    at = env.tick + 20;
    raise_ack(pll, domain, at, 3);
    env.wait_tick(at + 10);
    expect_irq_span({what, " second level before the flag"}, at, at + SYNC_AND_FLAG - 1, 0);
    expect_irq({what, " second level flagged"}, at + SYNC_AND_FLAG, 1);
    rises_checked++;
    write("IRQ_STATUS", 32'h1 << ACK_UNEXPECTED);
    env.wait_cycles(4);
    expect_irq({what, " after the second clear"}, env.apb.last_tick + 1, 0);
  endtask

  virtual task run();
    logic [31:0] value;
    int gap;
    fork
      inject.drive(env);
    join_none

    // An acknowledge seen only in Gap and Low after reset is never unexpected
    write("IRQ_ENABLE", 32'h1 << ACK_UNEXPECTED);
    read("DVFS_REQ_GAP", value);
    gap = int'(value);
    note($sformatf("acknowledges of regulator 0 and PLL 1 high in the request gap of %0d cycles",
                   gap));
    raise_ack(0, 0, env.tick + 20, 30);
    raise_ack(1, 1, env.tick + 40, gap);
    env.wait_tick(env.reset_release_tick + longint'(gap) + 200);
    expect_irq_span("acknowledges in Gap and Low", env.apb.last_tick + 1, env.tick - 1, 0);
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.ACK_UNEXPECTED after Gap and Low", value[ACK_UNEXPECTED], 0);

    // Every engine is now Idle, because the sequencer is disabled and has raised no request
    idle_case("regulator 0", 0, 0);
    idle_case($sformatf("regulator %0d", NV - 1), 0, NV - 1);
    idle_case("PLL 0", 1, 0);
    idle_case($sformatf("PLL %0d", NF - 1), 1, NF - 1);
    if (env.vif.vreg_req != '0 || env.vif.pll_req != '0)
      error("a request rose although the sequencer is disabled");
    note($sformatf("%0d flag rises checked at their cycle", rises_checked));
  endtask

endclass
