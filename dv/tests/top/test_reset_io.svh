// Ports during reset and inputs sent in reset
class test_reset_io extends test_drp_base;

  localparam int CLUSTER = 6;
  localparam int CODE = 20;
  localparam int RAIL = 2;
  localparam int THERM_CLUSTER = 9;
  localparam int OOS_CORE = 21;

  // Check every output in each reset cycle after the first reset edge
  class reset_hook extends lat_hook;
    bit last_in_reset;
    longint unsigned cycles_checked;

    function void expect_zero(lat_env env, string what, logic [NCORE*4-1:0] value);
      if (value !== '0)
        env.log.error(env.tick, $sformatf("%s is 0x%0x in a reset cycle, its reset value is 0",
                                          what, value));
    endfunction

    virtual function void cycle(lat_env env);
      bit in_reset;
      in_reset = env.vif.rst_n !== 1'b1;
      if (in_reset && last_in_reset) begin
        cycles_checked++;
        expect_zero(env, "o_pready", (NCORE * 4)'(env.vif.pready));
        expect_zero(env, "o_core_thr_level", (NCORE * 4)'(env.vif.core_thr_level));
        expect_zero(env, "o_core_thr_update", (NCORE * 4)'(env.vif.core_thr_update));
        expect_zero(env, "o_core_pstate", (NCORE * 4)'(env.vif.core_pstate));
        expect_zero(env, "o_core_pstate_update", (NCORE * 4)'(env.vif.core_pstate_update));
        expect_zero(env, "o_core_epoch", (NCORE * 4)'(env.vif.core_epoch));
        expect_zero(env, "o_vreg_req", (NCORE * 4)'(env.vif.vreg_req));
        expect_zero(env, "o_pll_req", (NCORE * 4)'(env.vif.pll_req));
        expect_zero(env, "o_irq", (NCORE * 4)'(env.vif.irq));
        expect_zero(env, "o_pslverr", (NCORE * 4)'(env.vif.pslverr));
        expect_zero(env, "o_prdata", (NCORE * 4)'(env.vif.prdata));
      end
      last_in_reset = in_reset;
    endfunction
  endclass

  reset_hook hook;

  virtual function void configure();
    hook = new();
    env.hooks.push_back(hook);
    env.adc.enable = 0;
    env.therm_enable = 0;
    env.detector.noise_amp = 0;
  endfunction

  // Throttle level of a code on the reset trip code and severity table
  function int reset_level(int code);
    int trip;
    int depth;
    int level;
    trip  = int'(reset_value("DRP_THRESH", CLUSTER) & 32'h3F);
    depth = code <= trip ? trip - code : 0;
    level = 1;
    for (int j = 2; j <= 7; j++)
      if (depth >= int'(reset_value("DRP_SEV_DEPTH", j - 2) & 32'h3F)) level = j;
    return level;
  endfunction

  // Bring throttle, P-state, regulator and interrupt outputs away from their reset values
  task busy_outputs();
    int waited;
    write("IRQ_ENABLE", 32'h7FF);
    write("DVFS_CTRL", 1);
    dvfs_uniform(9);
    while (env.vif.core_pstate == '0 && waited < 6000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.vif.core_pstate == '0) error("no P-state landed before the reset");
    env.detector.force_at(env.tick + 2, 1, 12);
    env.wait_cycles(40);
    if (group_level(0) == 0) error("the droop before the reset raised no throttle");
    if (env.vif.irq !== 1'b1) error("o_irq is not high before the reset");

    // Re-arm the cluster so that only the reset takes the ramp down
    env.detector.force_at(env.tick + 1, 1, 48);
    env.wait_cycles(4);
  endtask

  // Drive a thermal code for one cycle, from the tick after the current one
  task therm_pulse(int cluster, int code);
    env.wait_cycles(1);
    env.vif.therm_valid[cluster] = 1'b1;
    env.vif.therm_code[cluster]  = 10'(code);
  endtask

  // Reset with inputs sent in its cycles, and the cluster code from the last reset cycle on
  task reset_with_inputs(string label, int code_at_release, int reset_cycles);
    longint unsigned from;
    longint unsigned release_tick;
    from = env.tick + 2;
    release_tick = from + longint'(reset_cycles);
    note($sformatf("%s: reset from tick %0d to %0d", label, from, release_tick));
    env.reset_at(from, reset_cycles);
    env.detector.force_at(from + 1, CLUSTER, CODE);
    env.detector.force_at(release_tick, CLUSTER, code_at_release);
    for (int i = 1; i < reset_cycles; i++) begin
      env.adc.sample_at(from + longint'(i), RAIL, 4000 + i);
      env.schedule_oos_beat(OOS_CORE, from + longint'(i));
    end
    env.wait_tick(from + 2);
    therm_pulse(THERM_CLUSTER, 700);
    env.wait_tick(release_tick);
    if (env.reset_release_tick != release_tick) error("reset did not end in the planned tick");
  endtask

  // Registers that inputs sent in reset would have loaded
  task check_sensor_state(string label, logic [31:0] irq_status);
    logic [31:0] value;
    read("CT_CUR_LATEST", value, RAIL);
    check_eq($sformatf("%s: CT_CUR_LATEST[%0d]", label, RAIL), value, 0);
    read("CT_CUR_HOLD", value);
    check_eq($sformatf("%s: CT_CUR_HOLD", label), value, 0);
    read("CT_THERM_LATEST", value, THERM_CLUSTER);
    check_eq($sformatf("%s: CT_THERM_LATEST[%0d]", label, THERM_CLUSTER), value, 0);
    read("TLM_OOS_LO", value);
    check_eq($sformatf("%s: TLM_OOS_LO", label), value, 0);
    read("IRQ_STATUS", value);
    check_eq($sformatf("%s: IRQ_STATUS", label), value, irq_status);
    if (env.cycle >= 16) error($sformatf("%s: sensor reads ran to cycle %0d", label, env.cycle));
  endtask

  virtual task run();
    int level;
    level = reset_level(CODE);
    note($sformatf("cluster %0d at code %0d throttles at level %0d", CLUSTER, CODE, level));

    // The code held through the release is the sample of cycle 0, seen at the ports in cycle 6
    busy_outputs();
    reset_with_inputs("code held through the release", CODE, 6);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(env.reset_release_tick + 5, g, 0, 0);
      env.expect_thr(env.reset_release_tick + 6, g, level);
    end

    // The crossing of the sample of cycle 0 sets DRP_CROSS (bit 9), and nothing sent in reset sets a bit
    check_sensor_state("after the first reset", 32'h1 << 9);
    drain_expectations();
    env.detector.force_at(env.tick + 1, CLUSTER, 48);
    env.wait_cycles(200);

    // A code that leaves in cycle 0 was below only in reset cycles and raises nothing
    busy_outputs();
    reset_with_inputs("code released in cycle 0", 48, 5);
    for (int cycle = 1; cycle <= 41; cycle += 4)
      for (int g = 0; g < NGROUP; g++)
        env.expect_thr(env.reset_release_tick + longint'(cycle), g, 0, 0);
    check_sensor_state("after the second reset", 32'h0);
    drain_expectations();

    for (int k = 0; k < NCLUSTER; k++) env.detector.force_at(env.tick + 1, k, -1);
    env.wait_cycles(100);
    note($sformatf("%0d reset cycles checked, %0d throttle expectations", hook.cycles_checked,
                   env.thr_checked));
    if (hook.cycles_checked < 15) error("fewer reset cycles checked than planned");
  endtask

endclass
