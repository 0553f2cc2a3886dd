// Reset in mid-traffic and the first cycle after reset
class test_reset_traffic extends test_drp_base;

  int rounds = 4;
  lat_rng pick;

  // Flag any request that rises inside the request gap after reset
  class gap_hook extends lat_hook;
    lat_test_base test;
    int gap = 300;
    longint unsigned early;
    virtual function void cycle(lat_env env);
      if (env.in_reset || env.cycle >= longint'(gap)) return;
      if (env.vif.vreg_req != '0 || env.vif.pll_req != '0) begin
        early++;
        if (early < 5)
          env.log.error(env.tick, $sformatf("request high in cycle %0d, inside the gap", env.cycle
                        ));
      end
    endfunction
  endclass

  virtual function void configure();
    gap_hook hook;
    droop_t  droop;
    void'($value$plusargs("ROUNDS=%d", rounds));
    pick = new(env.seed ^ 64'h4E);
    hook = new();
    hook.test = this;
    env.hooks.push_back(hook);
    for (int i = 0; i < 12 * rounds; i++) begin
      droop = env.detector.random_droop(longint'(2000 + 900 * i + pick.range(0, 500)),
                                        16'(1) << pick.range(0, 15), 26);
      env.detector.add_droop(droop);
    end
  endfunction

  task settings_after_reset();
    write("IRQ_ENABLE", 32'h3);
    write("DVFS_CTRL", 1);
    write("DRP_RELEASE_DWELL", 5);
  endtask

  // Read the timebase with a known setup cycle
  task check_timebase();
    logic [31:0] value;
    bit slverr;
    longint unsigned setup;
    setup = env.tick + 3;
    env.apb.read(14'(reg_addr("TIMEBASE_LO")), value, slverr, -1, setup);
    check_eq("TIMEBASE_LO", value, setup - env.reset_release_tick);
  endtask

  // The telemetry of a whole epoch after reset arrives without errors
  task check_telemetry();
    logic [31:0] value;
    env.wait_tick(env.reset_release_tick + 2 * 1024 + 300);
    read("TLM_MISSING_LO", value);
    check_eq("TLM_MISSING_LO after reset", value, 0);
    read("TLM_MISSING_HI", value);
    check_eq("TLM_MISSING_HI after reset", value, 0);
    read("TLM_OOS_LO", value);
    check_eq("TLM_OOS_LO after reset", value, 0);
    read("TLM_OOS_HI", value);
    check_eq("TLM_OOS_HI after reset", value, 0);
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS telemetry bits after reset", value & 3, 0);
  endtask

  virtual task run();
    logic [31:0] value;
    bit slverr;
    longint unsigned reset_tick;
    int wait_limit;

    settings_after_reset();
    dvfs_targets(5);
    check_telemetry();
    for (int round = 0; round < rounds; round++) begin
      // Reach a handshake in flight in the telemetry part of an epoch
      dvfs_targets(pick.range(1, 1000));
      wait_limit = 0;
      while ((env.vif.vreg_req == '0 && env.vif.pll_req == '0) && wait_limit < 8000) begin
        env.wait_cycles(1);
        wait_limit++;
      end
      if (env.vif.vreg_req == '0 && env.vif.pll_req == '0)
        note("no handshake in flight, resetting anyway");
      note($sformatf(
           "round %0d: reset at epoch cycle %0d with an APB write in its access phase",
           round,
           env.cycle % 1024
           ));

      // Reset lands in the access phase of a write
      reset_tick = env.tick + 3;
      env.reset_at(reset_tick, 4 + pick.range(0, 4));
      env.apb.write(14'(reg_addr("DRP_RELEASE_DWELL")), 77, slverr, 4'hf, -1, reset_tick - 1);
      if (!env.apb.last_aborted) error("the write whose access phase was in reset completed");
      env.wait_tick(reset_tick);
      while (env.in_reset) env.wait_cycles(1);

      // The release tick was cycle 0, so the next transfer cannot start in it from here
      read("DRP_RELEASE_DWELL", value);
      check_eq("DRP_RELEASE_DWELL after reset", value, reset_value("DRP_RELEASE_DWELL"));

      // A transfer whose setup phase is in the last reset cycle is refused
      reset_tick = env.tick + 3;
      env.reset_at(reset_tick, 3);
      env.apb.write(14'(reg_addr("DRP_RELEASE_DWELL")), 55, slverr, 4'hf, -1, reset_tick + 2);
      if (!slverr) error("a write with its setup phase in reset was not refused");

      // A transfer whose setup phase is cycle 0 is served
      env.reset_at(env.tick + 3, 2);
      env.apb.read(14'(reg_addr("ID")), value, slverr, -1, env.tick + 3 + 2);
      if (env.apb.last_tick != env.reset_release_tick + 1)
        error("the read of ID did not have its setup phase in cycle 0");
      if (slverr || value != reset_value("ID")) error("read of ID in cycle 0 failed");
      env.reset_at(env.tick + 3, 2);
      env.apb.write(14'(reg_addr("DRP_RELEASE_DWELL")), 33, slverr, 4'hf, -1, env.tick + 3 + 2);
      if (slverr) error("a write in cycle 0 was refused");
      read("DRP_RELEASE_DWELL", value);
      check_eq("DRP_RELEASE_DWELL written in cycle 0", value, 33);

      check_timebase();
      settings_after_reset();
      check_telemetry();
    end
    note($sformatf(
         "%0d handshakes checked, %0d safety checks", env.handshake_checks, env.safety.checks));
  endtask

endclass
