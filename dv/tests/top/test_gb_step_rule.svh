// GB_STEP under the VF table's write rule
class test_gb_step_rule extends test_gb_base;

  localparam int LOCK_DVFS = 6;

  // Long enough that the PLL boot handshakes are still up when the sequencer is disabled
  localparam int LOCK_CYCLES = 400;

  virtual function void configure();
    super.configure();
    env.pll.lock_cycles = LOCK_CYCLES;
  endfunction

  function bit ports_high();
    return (|env.vif.vreg_req) || (|env.vif.vreg_ack) || (|env.vif.pll_req) || (|env.vif.pll_ack);
  endfunction

  // Write GB_STEP and compare PSLVERR with the expected answer
  task step_write(string what, int value, bit refused, int prot = -1);
    bit slverr;
    env.apb.write(14'(reg_addr("GB_STEP")), 32'(value), slverr, 4'hf, prot);
    if (slverr != refused)
      error($sformatf("%s: GB_STEP write of %0d in tick %0d answered PSLVERR %0d, expected %0d", what, value,
                      env.apb.last_tick, slverr, refused));
  endtask

  virtual task run();
    int waited;
    bit busy_at_access;
    env.wait_cycles(10);

    note("GB_STEP in the start-up gap");
    step_write("start-up gap", 3, 1);
    expect_reg("refused in the gap", "GB_STEP", 0, 0);

    note("GB_STEP with the sequencer disabled and idle");
    env.wait_tick(tick_of(400));
    step_write("idle", 5, 0);
    expect_reg("taken when idle", "GB_STEP", 0, 5);
    step_write("unprivileged", 9, 1, 0);
    expect_reg("unprivileged write refused", "GB_STEP", 0, 5);

    note("GB_STEP with the sequencer enabled");
    write("DVFS_CTRL", 1);
    step_write("enabled", 6, 1);
    expect_reg("refused while enabled", "GB_STEP", 0, 5);

    // Disabled during the boot handshakes, the sequencer stays busy until they end
    note("GB_STEP with the sequencer disabled and busy");
    waited = 0;
    while (!(|env.vif.pll_req) && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!(|env.vif.pll_req)) error("no PLL request rose after the enable");
    write("DVFS_CTRL", 0);
    step_write("busy", 7, 1);
    busy_at_access = ports_high();
    if (!busy_at_access) error("the ports were idle when the busy write completed");
    expect_reg("refused while busy", "GB_STEP", 0, 5);

    // Idle again once every port has been low for a while
    waited = 0;
    while (waited < 300) begin
      env.wait_cycles(1);
      waited = ports_high() ? 0 : waited + 1;
    end
    note("GB_STEP after the handshakes ended");
    step_write("idle after the handshakes", 7, 0);
    expect_reg("taken after the handshakes", "GB_STEP", 0, 7);

    // LOCK.DVFS refuses GB_STEP and the settings, not the counters or the estimator table
    note("LOCK.DVFS");
    write("LOCK", 32'h1 << LOCK_DVFS);
    step_write("locked", 1, 1);
    write("GB_CTRL", 1, 0, 1);
    write("GB_MAX", 2, 0, 1);
    write("GB_RAISES", 0, 3);
    write("GB_LOWERS", 0, 3);
    write("GB_EST_SCALE", 900, 5);
    expect_at("under LOCK.DVFS", env.tick + 5, '{"GB_STEP", "GB_CTRL", "GB_MAX"}, '{0, 0, 0}, '{7, 0, 0});
    env.wait_cycles(20);
  endtask

endclass
