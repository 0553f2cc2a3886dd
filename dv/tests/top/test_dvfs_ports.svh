// DVFS ordering, faults and recovery at the ports
class test_dvfs_ports extends test_drp_base;

  string scenario = "normal";
  int domain = 1;
  int epochs = 24;
  lat_rng pick;

  virtual function void configure();
    void'($value$plusargs("SCENARIO=%s", scenario));
    void'($value$plusargs("DOMAIN=%d", domain));
    void'($value$plusargs("EPOCHS=%d", epochs));
    pick = new(env.seed ^ 64'hD5);
    env.adc.enable = 0;
    env.max_ticks = longint'(epochs + 40) * 1024;
    case (scenario)
      "reg_timeout_twice": env.vreg.fault[domain%NV] = FAULT_MISSING;
      "reg_ack_after_withdraw": begin
        env.vreg.fault[domain%NV] = FAULT_ACK_AFTER_WITHDRAW;
        env.vreg.fault_extra[domain%NV] = 4;
      end
      "reg_held_through_reset": begin
        env.vreg.fault[domain%NV] = FAULT_HELD_THROUGH_RESET;
        env.vreg.fault_extra[domain%NV] = 600;
      end
      "reg_stuck_high": env.vreg.fault[domain%NV] = FAULT_STUCK_HIGH;
      "pll_lock_timeout": env.pll.fault[domain%NF] = FAULT_MISSING;
      "pll_stuck_high": env.pll.fault[domain%NF] = FAULT_STUCK_HIGH;
      default: ;
    endcase
  endfunction

  // Error flag of one domain from a LO/HI register pair
  task read_error(string name, int index, output bit flag);
    logic [31:0] value;
    string word;

    // Build the name first, because a string expression as a task argument crashes Verilator
    word = {name, index < 32 ? "_LO" : "_HI"};
    read(word, value);
    flag = value[index%32];
  endtask

  task clear_error(string name, int index);
    string word;
    word = {name, index < 32 ? "_LO" : "_HI"};
    write(word, 32'h1 << (index % 32));
  endtask

  // Run epochs with new random targets every other epoch
  task run_targets(int count);
    for (int e = 0; e < count; e++) begin
      if (e % 2 == 0) dvfs_targets(pick.range(1, 1 << 30));
      env.wait_epoch_cycle(800);
    end
  endtask

  // Wait until every domain is idle, with a bound in epochs
  task wait_settled(int limit);
    logic [31:0] value;
    for (int i = 0; i < limit * 8; i++) begin
      read("DVFS_STATUS", value);
      if (!value[0]) return;
      env.wait_cycles(128);
    end
    error("DVFS still busy");
  endtask

  // Check that every domain reached the target that was last committed
  task check_targets_reached();
    logic [31:0] fidx;
    logic [31:0] target;
    int wrong;

    // Allow a raise and a lowering to finish, one voltage change per epoch
    env.wait_cycles(6 * 1024);
    for (int f = 0; f < NF; f++) begin
      read("DVFS_FIDX", fidx, f);
      read("ALLOC_TARGET", target, f * NA / NF);
      if (fidx[3:0] != target[3:0]) begin
        wrong++;
        if (wrong < 5)
          error($sformatf("PLL %0d locked at P%0d, target P%0d", f, fidx[3:0], target[3:0]));
      end
    end
  endtask

  // A droop crossing while a regulator request is up keeps its 6-cycle latency
  task droop_during_ramp();
    longint unsigned t;
    wait_vreg_request(0, 6);
    t = env.tick + 2;
    env.detector.force_at(t, 6, 26);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(t + 5, g, 0, 0);
      env.expect_thr(t + 6, g, 2);
    end
    env.detector.force_at(t + 8, 6, 48);
    env.wait_tick(t + 10);
    if (env.vif.vreg_req == '0) note("the regulator request ended during the droop");
    drain_expectations();
    env.detector.force_at(env.tick + 1, 6, -1);
  endtask

  virtual task run();
    bit flag;
    logic [31:0] value;
    string name;
    int index;
    note($sformatf("scenario %s on domain %0d", scenario, domain));
    write("IRQ_ENABLE", 32'h20);
    write("DVFS_VREG_TIMEOUT", 1200);
    write("DVFS_PLL_TIMEOUT", 400);
    write("DRP_RELEASE_DWELL", 4);
    write("DVFS_CTRL", 1);

    case (scenario)
      "normal": begin
        run_targets(epochs / 2);
        droop_during_ramp();
        run_targets(epochs / 2);
        wait_settled(8);
        check_targets_reached();
      end
      "reg_timeout_twice", "pll_lock_timeout", "reg_stuck_high", "pll_stuck_high",
          "reg_ack_after_withdraw": begin
        name  = scenario.substr(0, 2) == "reg" ? "DVFS_VREG_ERR" : "DVFS_PLL_ERR";
        index = scenario.substr(0, 2) == "reg" ? domain % NV : domain % NF;
        run_targets(epochs);
        read_error(name, index, flag);
        if (!flag) error($sformatf("%s[%0d] not set after the faults", name, index));
        read("IRQ_STATUS", value);
        if (!value[5]) error("DVFS_ERR interrupt status not set");
        if (env.vif.irq !== 1'b1) error("o_irq low with DVFS_ERR enabled and set");

        // Repair the device, clear the error and expect a recovery
        env.vreg.fault[domain%NV] = FAULT_NONE;
        env.pll.fault[domain%NF]  = FAULT_NONE;
        env.wait_cycles(600);
        clear_error(name, index);
        write("IRQ_STATUS", 32'h20);
        read_error(name, index, flag);
        if (flag) error($sformatf("%s[%0d] still set after the clear", name, index));
        run_targets(epochs / 2);
        wait_settled(8);
        read_error(name, index, flag);
        if (flag) error($sformatf("%s[%0d] set again after the device was repaired", name, index));
        check_targets_reached();
      end
      "reg_held_through_reset", "late_ack_after_reset": begin
        run_targets(4);
        droop_during_ramp();

        // Reset while the faulty regulator has a request up
        wait_vreg_request(domain % NV, 6);
        env.wait_cycles(pick.range(0, 20));
        note($sformatf("reset with a request of regulator %0d in flight", domain % NV));
        if (scenario == "late_ack_after_reset") begin
          env.vreg.fault[domain%NV] = FAULT_ACK_AFTER_WITHDRAW;
          env.vreg.fault_extra[domain%NV] = 120;
        end
        env.reset(6);

        // The late acknowledge comes and goes inside the request gap
        if (scenario == "late_ack_after_reset") begin
          env.wait_cycles(200);
          env.vreg.fault[domain%NV] = FAULT_NONE;
        end
        write("IRQ_ENABLE", 32'h20);
        write("DVFS_VREG_TIMEOUT", 1200);
        write("DVFS_PLL_TIMEOUT", 400);
        write("DRP_RELEASE_DWELL", 4);
        write("DVFS_CTRL", 1);
        run_targets(epochs);
        wait_settled(8);
        read("DVFS_VREG_ERR_LO", value);
        if (value != 0) error($sformatf("regulator errors 0x%08x after the reset", value));
        check_targets_reached();
      end
      "vf_write_busy": begin
        dvfs_targets(7);
        while (env.vif.pll_req == '0 && env.vif.vreg_req == '0) env.wait_cycles(1);
        write("DVFS_CTRL", 0);
        read("DVFS_STATUS", value);
        if (!value[0]) error("a handshake is in flight but DVFS_STATUS is not busy");
        write("DVFS_VF", 32'h1010, 4, 1);
        wait_settled(8);
        write("DVFS_VF", reset_value("DVFS_VF", 4), 4);
      end
      default: error($sformatf("unknown scenario %s", scenario));
    endcase
    note($sformatf(
         "%0d handshakes checked, %0d voltage changes, %0d safety checks",
         env.handshake_checks,
         env.vchanges,
         env.safety.checks
         ));
    if (env.handshake_checks == 0) error("no handshake was seen");
  endtask

endclass
