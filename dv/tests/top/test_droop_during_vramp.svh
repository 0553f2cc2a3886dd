// Droop during a voltage ramp and a PLL handshake
class test_droop_during_vramp extends test_dvfs_ports;

  localparam int DROOPS = 4;
  localparam int WAIT_LIMIT = 6000;

  int hits;

  virtual function void configure();
    super.configure();
    env.max_ticks = longint'(epochs + 80) * 1024;
  endfunction

  // Send half of the voltage domains to the top of the table and half to the bottom
  task split_targets(int phase);
    logic [31:0] pending;
    int volt_domain;
    do begin
      read("LIM_PENDING", pending);
      if (pending[0]) env.wait_cycles(64);
    end while (pending[0]);
    for (int d = 0; d < NA; d++) begin
      volt_domain = d * NV / NA;
      write("ALLOC_MANUAL_TARGET", (volt_domain % 2) == phase ? 15 : 0, d);
    end
    write("ALLOC_MANUAL", 1);
    write("LIM_COMMIT", 1);
  endtask

  // First regulator that is slewing under an open request, or -1
  function int slewing_regulator();
    for (int d = 0; d < NV; d++)
    if (env.vif.vreg_req[d] === 1'b1 && env.vif.vreg_ack[d] === 1'b0 &&
        env.vreg.volt_code[d] != real'(env.vreg.target[d]))
      return d;
    return -1;
  endfunction

  // First PLL with an open request that has not locked, or -1
  function int relocking_pll();
    for (int f = 0; f < NF; f++)
    if (env.vif.pll_req[f] === 1'b1 && env.vif.pll_ack[f] === 1'b0) return f;
    return -1;
  endfunction

  // Wait for a regulator mid-slew and an outstanding PLL handshake at once
  task wait_both(output int regulator, output int pll, output bit found);
    found = 0;
    for (int i = 0; i < WAIT_LIMIT; i++) begin
      regulator = slewing_regulator();
      pll = relocking_pll();
      if (regulator >= 0 && pll >= 0) begin
        found = 1;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Cross the trip code of one cluster and expect every group at level 2 six cycles later
  task droop_now(int cluster, int regulator, int pll);
    longint unsigned t;
    t = env.tick + 2;
    env.detector.force_at(t, cluster, 26);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(t + 5, g, 0, 0);
      env.expect_thr(t + 6, g, 2);
    end
    env.detector.force_at(t + 8, cluster, 48);
    env.wait_tick(t + 1);
    note($sformatf(
         "crossing on cluster %0d in tick %0d with regulator %0d at code %0.2f toward %0d and PLL %0d relocking",
         cluster, t, regulator, env.vreg.volt_code[regulator], env.vreg.target[regulator], pll));
    env.wait_tick(t + 10);
    if (env.vif.vreg_req[regulator] !== 1'b1)
      note("the regulator request ended during the droop");
    drain_expectations();
    env.detector.force_at(env.tick + 1, cluster, -1);
    wait_idle(4000);
  endtask

  virtual task run();
    int regulator;
    int pll;
    bit found;
    logic [31:0] value;
    int clusters[DROOPS] = '{6, 1, 13, 10};

    write("IRQ_ENABLE", 32'h20);
    write("DVFS_VREG_TIMEOUT", 1200);
    write("DVFS_PLL_TIMEOUT", 400);
    write("DRP_RELEASE_DWELL", 4);
    write("DVFS_CTRL", 1);

    // Start with alternate voltage domains at the two ends of the table
    split_targets(1);
    env.wait_cycles(2 * 1024);
    wait_settled(8);

    // Swing the domains and drop the supply while both handshakes are open
    for (int n = 0; n < DROOPS; n++) begin
      split_targets(n % 2);
      wait_both(regulator, pll, found);
      if (!found) begin
        error($sformatf("swing %0d: no cycle with a regulator mid-slew and a PLL relocking", n));
        continue;
      end
      droop_now(clusters[n], regulator, pll);
      hits++;
      wait_settled(8);
    end

    // The handshakes finish as if no droop had come
    check_targets_reached();
    read("DVFS_VREG_ERR_LO", value);
    check_eq("DVFS_VREG_ERR_LO after the droops", value, 0);
    read("DVFS_PLL_ERR_LO", value);
    check_eq("DVFS_PLL_ERR_LO after the droops", value, 0);
    if (NF > 32) begin
      read("DVFS_VREG_ERR_HI", value);
      check_eq("DVFS_VREG_ERR_HI after the droops", value, 0);
      read("DVFS_PLL_ERR_HI", value);
      check_eq("DVFS_PLL_ERR_HI after the droops", value, 0);
    end
    note($sformatf(
         "%0d droops during a ramp, %0d handshakes checked, %0d voltage changes, %0d safety checks",
         hits,
         env.handshake_checks,
         env.vchanges,
         env.safety.checks
         ));
    if (hits < DROOPS) error($sformatf("only %0d of %0d droops met both handshakes", hits, DROOPS));
  endtask

endclass
