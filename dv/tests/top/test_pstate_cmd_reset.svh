// P-state commands cut by reset
class test_pstate_cmd_reset extends lat_test_base;

  // Follow every PLL lock to its landing at the core ports, and reset on a chosen lock
  class command_tracker extends lat_hook;
    int boot_code;
    int error_limit = 20;
    int errors;
    bit last_ack[NF];
    bit last_req[NF];
    int last_code[NF];
    bit waiting[NF];
    int waiting_pstate[NF];
    longint unsigned lock_tick[NF];
    int locks[NF];
    int landings[NF];
    int landed_pstate[NF];
    longint unsigned total_locks;
    longint unsigned total_landings;
    longint unsigned lost;
    longint unsigned last_landing_tick;

    // Reset trigger, kind 0 on the first lock after reset, kind 1 on the first lock off boot
    bit armed;
    int arm_kind;
    int arm_delta;
    int arm_cycles;
    bit triggered;
    longint unsigned trigger_tick;
    int trigger_domain;

    function void fail(lat_env env, string text);
      errors++;
      if (errors <= error_limit) env.log.error(env.tick, text);
    endfunction

    function int pstate_of(lat_env env, int code);
      for (int q = 0; q < NPSTATE; q++) if (int'(env.safety.vf[q].fcode) == code) return q;
      return -1;
    endfunction

    virtual function void cycle(lat_env env);
      int cores;
      int q;
      longint unsigned port_tick;

      // Reset drops every command in flight and sends every domain back to boot
      if (env.in_reset) begin
        for (int f = 0; f < NF; f++) begin
          if (waiting[f]) lost++;
          waiting[f] = 0;
          locks[f] = 0;
          landings[f] = 0;
          landed_pstate[f] = 0;
          last_ack[f] = env.pll.ack[f];
          last_req[f] = 0;
        end
        return;
      end
      if (env.first_cycle && (env.vif.core_pstate != '0 || env.vif.core_pstate_update != '0))
        fail(env, "core P-state or its update not 0 in the first cycle after reset");

      // Take a lock when the acknowledge rose at the port in the previous tick under a request
      port_tick = env.tick - 1;
      for (int f = 0; f < NF; f++) begin
        if (env.pll.ack[f] && !last_ack[f] && last_req[f]) begin
          q = pstate_of(env, last_code[f]);
          total_locks++;
          if (q < 0) fail(env, $sformatf("PLL %0d locked at code %0d, not in the table", f,
                                         last_code[f]));
          if (waiting[f])
            fail(env, $sformatf("PLL %0d locked again before its command of tick %0d landed", f,
                                lock_tick[f]));
          if (locks[f] == 0 && last_code[f] != boot_code)
            fail(env, $sformatf("first lock of PLL %0d after reset at code %0d, boot code is %0d",
                                f, last_code[f], boot_code));
          locks[f]++;
          waiting[f] = 1;
          waiting_pstate[f] = q;
          lock_tick[f] = port_tick;
          if (armed && (arm_kind == 0 ? locks[f] == 1 : last_code[f] != boot_code)) begin
            env.reset_at(port_tick + longint'(arm_delta), arm_cycles);
            armed = 0;
            triggered = 1;
            trigger_tick = port_tick;
            trigger_domain = f;
          end
        end
        last_ack[f]  = env.pll.ack[f];
        last_req[f]  = env.vif.pll_req[f] === 1'b1;
        last_code[f] = int'(env.vif.pll_code[f]);
      end

      // Match each landing to the waiting lock of its domain
      if (env.vif.core_pstate_update != '0) begin
        for (int f = 0; f < NF; f++) begin
          cores = 0;
          for (int c = f * CORES_PER_PLL; c < (f + 1) * CORES_PER_PLL; c++)
          if (env.vif.core_pstate_update[c]) begin
            cores++;
            if (waiting[f] && int'(env.vif.core_pstate[c]) != waiting_pstate[f])
              fail(env, $sformatf("core %0d landed P%0d, PLL %0d locked P%0d", c,
                                  env.vif.core_pstate[c], f, waiting_pstate[f]));
          end
          if (cores == 0) continue;
          if (cores != CORES_PER_PLL)
            fail(env, $sformatf("command of PLL %0d landed at %0d of its %0d cores", f, cores,
                                CORES_PER_PLL));
          if (!waiting[f]) begin
            fail(env, $sformatf("landing at the cores of PLL %0d with no lock waiting", f));
            continue;
          end
          waiting[f] = 0;
          landings[f]++;
          landed_pstate[f] = waiting_pstate[f];
          total_landings++;
          last_landing_tick = env.tick;
        end
      end

      // A waiting command lands within NF grants of its request
      for (int f = 0; f < NF; f++) begin
        if (waiting[f] && env.tick > lock_tick[f] + 5 + NF) begin
          fail(env, $sformatf("command of PLL %0d locked in tick %0d has not landed", f,
                              lock_tick[f]));
          waiting[f] = 0;
        end
      end

      // Every core holds the last landed P-state of its domain
      for (int c = 0; c < NCORE; c++) begin
        if (int'(env.vif.core_pstate[c]) != landed_pstate[c/CORES_PER_PLL]) begin
          fail(env, $sformatf("core %0d holds P%0d, its domain last landed P%0d", c,
                              env.vif.core_pstate[c], landed_pstate[c/CORES_PER_PLL]));
          break;
        end
      end
    endfunction
  endclass

  command_tracker tracker;
  lat_rng pick;
  int targets[NF];
  string error_words[4] = '{"DVFS_VREG_ERR_LO", "DVFS_VREG_ERR_HI", "DVFS_PLL_ERR_LO",
                            "DVFS_PLL_ERR_HI"};

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
    env.therm_enable = 0;
    pick = new(env.seed ^ 64'h7A);
    tracker = new();
    tracker.boot_code = int'(env.safety.vf[0].fcode);
    env.hooks.push_back(tracker);
  endfunction

  // Enable the sequencer and give every domain a manual target from the next epoch
  task start_round();
    int raised;
    raised = 0;
    write("DVFS_CTRL", 1);
    write("ALLOC_MANUAL", 1);
    for (int f = 0; f < NF; f++) begin
      targets[f] = pick.chance(200) ? 0 : pick.range(1, NPSTATE - 1);
      if (f == NF - 1 && raised == 0) targets[f] = pick.range(1, NPSTATE - 1);
      if (targets[f] != 0) raised++;
      write("ALLOC_MANUAL_TARGET", targets[f], f);
    end
    write("LIM_COMMIT", 1);
  endtask

  function int regulator_target(int d);
    int best;
    best = 0;
    for (int f = d * F_PER_V; f < (d + 1) * F_PER_V; f++) if (targets[f] > best) best = targets[f];
    return best;
  endfunction

  // Every domain, the sequencer and the plant at the P-states expected
  task check_domains(string when, bit settled);
    logic [31:0] value;
    int want;
    read("DVFS_STATUS", value);
    check_eq($sformatf("%s: DVFS_STATUS", when), value & 1, 0);
    foreach (error_words[i]) begin
      read(error_words[i], value);
      check_eq($sformatf("%s: %s", when, error_words[i]), value, 0);
    end
    for (int f = 0; f < NF; f++) begin
      want = settled ? targets[f] : 0;
      read("DVFS_FIDX", value, f);
      check_eq($sformatf("%s: DVFS_FIDX(%0d)", when, f), value, want);
      check_eq($sformatf("%s: P-state landed at PLL %0d", when, f), tracker.landed_pstate[f],
               want);
      check_eq($sformatf("%s: PLL %0d frequency code", when, f), env.pll.freq_code[f],
               env.safety.vf[want].fcode);
      if (tracker.landings[f] == 0) error($sformatf("%s: no command of PLL %0d landed", when, f));
      if (tracker.waiting[f]) error($sformatf("%s: command of PLL %0d still waiting", when, f));
    end
    for (int d = 0; d < NV; d++) begin
      want = settled ? regulator_target(d) : 0;
      read("DVFS_VIDX", value, d);
      check_eq($sformatf("%s: DVFS_VIDX(%0d)", when, d), value, want);
      check_eq($sformatf("%s: regulator %0d voltage code", when, d), env.vreg.volt_low(d),
               env.safety.vf[want].vcode);
    end
  endtask

  // Reset on a lock of the given kind, delta cycles after the acknowledge rose at the port
  task reset_round(int number, int kind, int delta, int cycles);
    int waited;
    longint unsigned lost_before;
    string kind_name;
    string landing;
    start_round();
    if (kind == 1) begin
      env.wait_tick(env.reset_release_tick + 1010);
      check_domains($sformatf("round %0d after the boot handshakes", number), 0);
    end
    lost_before = tracker.lost;
    tracker.triggered = 0;
    tracker.arm_kind = kind;
    tracker.arm_delta = delta;
    tracker.arm_cycles = cycles;
    tracker.armed = 1;
    waited = 0;
    while (!tracker.triggered && waited < 4 * 1024) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!tracker.triggered) begin
      tracker.armed = 0;
      error($sformatf("round %0d: no lock of kind %0d in 4 epochs", number, kind));
      return;
    end
    while (!env.in_reset) env.wait_cycles(1);
    while (env.in_reset) env.wait_cycles(1);
    kind_name = kind ? "target" : "boot";
    if (tracker.last_landing_tick > tracker.trigger_tick)
      landing = $sformatf("the last landing before it %0d cycles after the lock",
                          tracker.last_landing_tick - tracker.trigger_tick);
    else landing = "no landing after the lock";
    note($sformatf("round %0d: reset for %0d cycles from %0d cycles after the %s lock of PLL %0d, %s, %0d commands dropped",
                   number, cycles, delta, kind_name, tracker.trigger_domain, landing,
                   tracker.lost - lost_before));
  endtask

  virtual task run();
    int number;
    number = 0;

    // Cut the boot commands at every step of their arbitration
    for (int delta = 2; delta <= NF + 8; delta++) begin
      reset_round(number, 0, delta, 1 + number % 3);
      number++;
    end

    // Cut the first commands towards the targets
    for (int delta = 2; delta <= 12; delta++) begin
      reset_round(number, 1, delta, 1 + number % 3);
      number++;
    end

    // Last round runs to the targets
    start_round();
    env.wait_tick(env.reset_release_tick + 1010);
    check_domains("last round after the boot handshakes", 0);
    env.wait_tick(env.reset_release_tick + 4 * 1024 + 100);
    check_domains("last round at the targets", 1);
    note($sformatf("%0d rounds, %0d locks, %0d landings, %0d commands dropped by reset",
                   number + 1, tracker.total_locks, tracker.total_landings, tracker.lost));
  endtask

endclass
