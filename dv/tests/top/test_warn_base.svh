// Early droop warning test helpers

// Cluster rates, core gating, activity and detector toggles applied in the tick they name
class lat_warn_stimulus extends lat_hook;
  lat_schedule rates;
  lat_schedule gates;
  lat_schedule activity;

  // Clusters whose rate alternates from a tick, high first
  int toggle_cluster[$];
  longint unsigned toggle_from[$];
  longint unsigned toggle_until[$];
  int toggle_high[$];
  int toggle_low[$];

  // Clusters whose detector code crosses on every other sample from a tick, nominal first
  int cross_cluster[$];
  longint unsigned cross_from[$];
  longint unsigned cross_until[$];
  int cross_code[$];
  int nominal = 48;

  function new();
    rates = new();
    gates = new();
    activity = new();
  endfunction

  // Apply the entries due in this tick, flag any that were queued too late
  function void apply(lat_env env, lat_schedule items, int kind);
    while (items.due(env.tick)) begin
      if (items.tick[0] < env.tick)
        env.log.error(env.tick, $sformatf("stimulus for tick %0d applied late", items.tick[0]));
      case (kind)
        0: env.cores.force_cluster_rate(items.index[0], items.value[0]);
        1: env.cores.gated[items.index[0]] = items.value[0] != 0;
        default: env.cores.set_cluster_activity(items.index[0], items.value[0]);
      endcase
      items.pop();
    end
  endfunction

  virtual function void cycle(lat_env env);
    apply(env, rates, 0);
    apply(env, gates, 1);
    apply(env, activity, 2);

    // Alternating rates, left at the low value when the span ends
    for (int i = toggle_cluster.size() - 1; i >= 0; i--) begin
      if (env.tick < toggle_from[i]) continue;
      if (env.tick >= toggle_until[i]) begin
        env.cores.force_cluster_rate(toggle_cluster[i], toggle_low[i]);
        toggle_cluster.delete(i);
        toggle_from.delete(i);
        toggle_until.delete(i);
        toggle_high.delete(i);
        toggle_low.delete(i);
        continue;
      end
      env.cores.force_cluster_rate(toggle_cluster[i],
                                   (env.tick - toggle_from[i]) % 2 == 0 ? toggle_high[i]
                                                                        : toggle_low[i]);
    end

    // Alternating detector codes, left at the nominal code when the span ends
    for (int i = cross_cluster.size() - 1; i >= 0; i--) begin
      if (env.tick < cross_from[i]) continue;
      if (env.tick >= cross_until[i]) begin
        env.detector.force_at(env.tick, cross_cluster[i], nominal);
        cross_cluster.delete(i);
        cross_from.delete(i);
        cross_until.delete(i);
        cross_code.delete(i);
        continue;
      end
      env.detector.force_at(env.tick, cross_cluster[i],
                            (env.tick - cross_from[i]) % 2 == 1 ? cross_code[i] : nominal);
    end
  endfunction
endclass

virtual class test_warn_base extends test_drp_base;

  // Cycles from a sample to its results
  localparam int FLAG_DELAY = 3;
  localparam int PORT_DELAY = 7;
  localparam int COUNT_DELAY = 5;
  localparam int DROOP_PORT_DELAY = 6;

  // IRQ_STATUS bit of a warning trip
  localparam int WARN_TRIP = 11;

  // Per-core rate every cluster drives unless a test moves it
  localparam int BASE_RATE = 5;
  localparam int NOMINAL_CODE = 48;

  lat_warn_stimulus stim;

  virtual function void configure();
    stim = new();
    env.hooks.push_back(stim);
    env.adc.enable = 0;
    env.therm_enable = 0;
    env.detector.noise_amp = 0;

    // Forced from the first sample, so every average starts exactly at its rate
    for (int k = 0; k < NCLUSTER; k++) env.cores.force_cluster_rate(k, BASE_RATE);
  endfunction

  // Drive a per-core rate on every core of a cluster from a tick on
  function void rate_at(longint unsigned at_tick, int cluster, int value);
    stim.rates.add(at_tick, cluster, value);
  endfunction

  // Raise a cluster for some samples, then return it to a rate
  function void pulse(longint unsigned at_tick, int cluster, int high, int samples,
                      int low = BASE_RATE);
    rate_at(at_tick, cluster, high);
    rate_at(at_tick + longint'(samples), cluster, low);
  endfunction

  function void gate_at(longint unsigned at_tick, int core, bit value);
    stim.gates.add(at_tick, core, value);
  endfunction

  function void activity_at(longint unsigned at_tick, int cluster, int value);
    stim.activity.add(at_tick, cluster, value);
  endfunction

  function void toggle(int cluster, longint unsigned from, longint unsigned stop, int high,
                       int low);
    stim.toggle_cluster.push_back(cluster);
    stim.toggle_from.push_back(from);
    stim.toggle_until.push_back(stop);
    stim.toggle_high.push_back(high);
    stim.toggle_low.push_back(low);
  endfunction

  function void cross_every_other(int cluster, longint unsigned from, longint unsigned stop,
                                  int code);
    stim.cross_cluster.push_back(cluster);
    stim.cross_from.push_back(from);
    stim.cross_until.push_back(stop);
    stim.cross_code.push_back(code);
  endfunction

  // One droop crossing of a cluster at a sample, re-armed at another
  function void crossing(longint unsigned at_tick, int cluster, int code,
                         longint unsigned rearm_tick);
    env.detector.force_at(at_tick, cluster, code);
    env.detector.force_at(rearm_tick, cluster, NOMINAL_CODE);
  endfunction

  // Detector code whose severity is a level on the reset trip code and depth table
  function int code_for_level(int cluster, int level);
    int trip;
    int depth;
    int best;
    trip = int'(reset_value("DRP_THRESH", cluster) & 32'h3F);
    for (int code = trip; code >= 0; code--) begin
      depth = trip - code;
      best = 1;
      for (int j = 2; j <= 7; j++)
        if (depth >= int'(reset_value("DRP_SEV_DEPTH", j - 2) & 32'h3F)) best = j;
      if (best == level) return code;
    end
    error($sformatf("no code gives severity %0d", level));
    return 0;
  endfunction

  // Check every group, or the groups of a mask, at a level in a tick
  function void expect_all(longint unsigned at_tick, int level, bit must_change = 1);
    for (int g = 0; g < NGROUP; g++) env.expect_thr(at_tick, g, level, must_change);
  endfunction

  function void expect_groups(longint unsigned at_tick, logic [NGROUP-1:0] groups, int level,
                              bit must_change = 1);
    for (int g = 0; g < NGROUP; g++) if (groups[g]) env.expect_thr(at_tick, g, level, must_change);
  endfunction

  // Ramp of every group in a mask from a level to a floor, the first step D cycles after dwell_start
  function void expect_ramp(logic [NGROUP-1:0] groups, longint unsigned dwell_start, int dwell,
                            int from, int floor);
    longint unsigned step_tick;
    for (int level = from - 1; level >= floor; level--) begin
      step_tick = dwell_start + longint'(dwell * (from - level)) + 3;
      expect_groups(step_tick - 1, groups, level + 1, 0);
      expect_groups(step_tick, groups, level);
    end
  endfunction

  // Warning settings
  task warn_thresh(int cluster, int rise, int rearm, bit expect_error = 0,
                   longint unsigned setup_tick = 0);
    write("WARN_THRESH", 32'((rearm & 63) << 8 | (rise & 63)), cluster, expect_error, setup_tick);
  endtask

  task warn_shift(int fast, int slow);
    write("WARN_SHIFT", 32'((slow & 7) << 4 | (fast & 3)));
  endtask

  // Read with the setup phase in an exact tick and compare
  task expect_read_at(string what, string reg_name, int element, longint unsigned setup_tick,
                      logic [31:0] expected);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr(reg_name, element)), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("%s: %s[%0d] read answered PSLVERR", what, reg_name, element));
    check_eq($sformatf("%s: %s[%0d] set up in tick %0d", what, reg_name, element, setup_tick),
             value, expected);
  endtask

  // Two reads of one register set up two cycles apart
  task expect_pair_at(string what, string reg_name, int element, longint unsigned setup_tick,
                      logic [31:0] first, logic [31:0] second);
    logic [31:0] values[$];
    longint unsigned setups[$];
    env.apb.burst_read(14'(reg_addr(reg_name, element)), 2, setup_tick, values, setups);
    check_eq($sformatf("%s: %s[%0d] set up in tick %0d", what, reg_name, element, setups[0]),
             values[0], first);
    check_eq($sformatf("%s: %s[%0d] set up in tick %0d", what, reg_name, element, setups[1]),
             values[1], second);
  endtask

  // Reads of a list of registers set up two cycles apart from a tick, each compared
  task expect_list_at(string what, string names[$], int elements[$], longint unsigned setup_tick,
                      logic [31:0] expected[$]);
    logic [13:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    longint unsigned setups[$];
    foreach (names[i]) addrs.push_back(14'(reg_addr(names[i], elements[i])));
    env.apb.read_list(addrs, setup_tick, values, errors, setups);
    foreach (values[i]) begin
      if (errors[i]) error($sformatf("%s: %s[%0d] read answered PSLVERR", what, names[i], elements[i]));
      check_eq($sformatf("%s: %s[%0d] set up in tick %0d", what, names[i], elements[i], setups[i]),
               values[i], expected[i]);
    end
  endtask

  task expect_reg(string what, string reg_name, int element, logic [31:0] expected);
    logic [31:0] value;
    read(reg_name, value, element);
    check_eq($sformatf("%s: %s[%0d]", what, reg_name, element), value, expected);
  endtask

  // Compare the three counters of every cluster with expected values
  task expect_counters(string what, int count[NCLUSTER], int hit[NCLUSTER],
                       int unwarned[NCLUSTER]);
    for (int k = 0; k < NCLUSTER; k++) begin
      expect_reg(what, "WARN_COUNT", k, 32'(count[k]));
      expect_reg(what, "WARN_HIT", k, 32'(hit[k]));
      expect_reg(what, "DRP_UNWARNED", k, 32'(unwarned[k]));
    end
  endtask

  task clear_counters();
    for (int k = 0; k < NCLUSTER; k++) begin
      write("WARN_COUNT", 0, k);
      write("WARN_HIT", 0, k);
      write("DRP_UNWARNED", 0, k);
    end
  endtask

  // Average after one update
  function int avg_next(int average, int rate, int shift);
    return average - (average >> shift) + (rate << (8 - shift));
  endfunction

  function int slow_shift_of(int fast, int slow);
    return slow > fast + 1 ? slow : fast + 1;
  endfunction

  // Wait until every group is at 0 and no blanking count can still run
  task settle();
    wait_idle(20000);
    drain_expectations();
    env.wait_cycles(600);
  endtask

  // Fail when fewer port expectations were checked than the test placed
  function void check_count(int planned);
    note($sformatf("%0d port expectations checked", env.thr_checked));
    if (env.thr_checked < longint'(planned))
      error($sformatf("%0d port expectations checked, %0d planned", env.thr_checked, planned));
  endfunction

  virtual task run();
    error("test_warn_base is a helper class and has no test of its own");
  endtask

endclass
