// Outputs in the first cycle of a reset, before the first clock edge with reset low
class test_spec_reset_first_cycle extends test_reset_io;

  // Compare every output that has a reset value with it
  class first_cycle_check;
    int checks;
    int failures;
    string failed[$];

    function void expect_zero(lat_env env, string when, string what, logic [NCORE*4-1:0] value);
      checks++;
      if (value !== '0) begin
        failures++;
        failed.push_back(what);
        env.log.error(env.tick, $sformatf("%s: %s is 0x%0x, its reset value is 0", when, what, value
                                          ));
      end
    endfunction

    function void outputs(lat_env env, string when);
      expect_zero(env, when, "o_pready", (NCORE * 4)'(env.vif.pready));
      expect_zero(env, when, "o_pslverr", (NCORE * 4)'(env.vif.pslverr));
      expect_zero(env, when, "o_prdata", (NCORE * 4)'(env.vif.prdata));
      expect_zero(env, when, "o_irq", (NCORE * 4)'(env.vif.irq));
      expect_zero(env, when, "o_core_thr_level", (NCORE * 4)'(env.vif.core_thr_level));
      expect_zero(env, when, "o_core_thr_update", (NCORE * 4)'(env.vif.core_thr_update));
      expect_zero(env, when, "o_core_pstate", (NCORE * 4)'(env.vif.core_pstate));
      expect_zero(env, when, "o_core_pstate_update", (NCORE * 4)'(env.vif.core_pstate_update));
      expect_zero(env, when, "o_core_epoch", (NCORE * 4)'(env.vif.core_epoch));
      expect_zero(env, when, "o_vreg_req", (NCORE * 4)'(env.vif.vreg_req));
      expect_zero(env, when, "o_pll_req", (NCORE * 4)'(env.vif.pll_req));
    endfunction
  endclass

  // Check the outputs in the first cycle of every later reset
  class first_cycle_hook extends lat_hook;
    first_cycle_check check;
    bit last_in_reset = 1;
    int resets;

    virtual function void cycle(lat_env env);
      bit in_reset;
      in_reset = env.vif.rst_n !== 1'b1;
      if (in_reset && !last_in_reset) begin
        resets++;
        check.outputs(env, $sformatf("first cycle of reset %0d", resets));
      end
      last_in_reset = in_reset;
    endfunction
  endclass

  first_cycle_check check;
  first_cycle_hook first_hook;
  bit powered_up_checked;

  virtual function void configure();
    check = new();
    first_hook = new();
    first_hook.check = check;
    env.hooks.push_back(first_hook);
    env.adc.enable = 0;
    env.therm_enable = 0;
    env.detector.noise_amp = 0;

    // Sample just before the first rising edge, which is the first with reset low
    fork
      begin
        #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS);
        if (env.vif.rst_n !== 1'b0) env.log.error(env.tick, "reset is not low at power-up");
        check.outputs(env, "power-up, before the first clock edge");
        powered_up_checked = 1;
      end
    join_none
  endfunction

  virtual task run();
    longint unsigned from;
    if (!powered_up_checked) error("the outputs before the first clock edge were not sampled");

    // Drive the outputs away from their reset values, then reset in three different states
    for (int round = 0; round < 3; round++) begin
      busy_outputs();
      if (round == 1) env.wait_epoch_cycle(2);
      if (round == 2) env.wait_epoch_cycle(20);
      from = env.tick + 1;
      note($sformatf("reset %0d from tick %0d, epoch cycle %0d", round + 1, from,
                     (env.cycle + 1) % EPOCH_CYCLES));
      env.reset(4 + round);
      env.detector.force_at(env.tick + 1, 1, -1);
      env.wait_cycles(400);
    end
    if (first_hook.resets != 3) error($sformatf("%0d resets checked, 3 planned", first_hook.resets));
    note($sformatf("%0d output checks in first reset cycles, %0d failed", check.checks,
                   check.failures));
  endtask

endclass
