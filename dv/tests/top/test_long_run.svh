// Long run of seeded droops, warnings and guardband moves with window boundary checks
class test_long_run extends test_drp_base;

  // Step one cluster at a time from low to high activity while its groups sit quiet at level 0
  class warn_step_hook extends lat_hook;
    lat_rng pick;
    bit active;
    bit scope_group;
    int blank_max = 256;
    int low_hold = 300;
    int gap_min = 200;
    int gap_max = 1000;
    int low_activity[NCLUSTER];
    bit high[NCLUSTER];
    longint unsigned changed[NCLUSTER];
    longint unsigned high_until[NCLUSTER];
    int last_level[NGROUP];
    longint unsigned quiet_from[NGROUP];
    longint unsigned next_try;
    longint unsigned steps;
    longint unsigned raises_seen;
    longint unsigned step_tick[$];
    logic [NGROUP-1:0] step_groups[$];

    function new(longint unsigned seed);
      pick = new(seed);
      foreach (low_activity[k]) low_activity[k] = pick.range(100, 350);
    endfunction

    function void start(lat_env env);
      for (int k = 0; k < NCLUSTER; k++) env.cores.set_cluster_activity(k, low_activity[k]);
    endfunction

    virtual function void cycle(lat_env env);
      int level;
      int k;
      logic [NGROUP-1:0] groups;
      logic [NGROUP-1:0] rose;
      if (env.in_reset) return;

      // Follow the level of each group at the ports
      rose = '0;
      for (int g = 0; g < NGROUP; g++) begin
        level = int'(env.vif.core_thr_level[16*g]);
        rose[g] = level > last_level[g];
        if (level != 0) quiet_from[g] = env.tick + 1;
        last_level[g] = level;
      end

      // Count a raise of a stepped group 7 to 40 cycles after the step
      while (step_tick.size() > 0 && env.tick > step_tick[0] + 40) begin
        void'(step_tick.pop_front());
        void'(step_groups.pop_front());
      end
      foreach (step_tick[i]) begin
        if (env.tick >= step_tick[i] + 7 && (rose & step_groups[i]) != '0) begin
          raises_seen++;
          step_groups[i] = '0;
        end
      end

      // Return clusters to their low activity
      for (k = 0; k < NCLUSTER; k++) begin
        if (high[k] && env.tick >= high_until[k]) begin
          env.cores.set_cluster_activity(k, low_activity[k]);
          high[k] = 0;
          changed[k] = env.tick;
        end
      end

      // Step one settled cluster whose groups in scope are quiet and past blanking
      if (!active || env.tick < next_try) return;
      k = pick.range(0, NCLUSTER - 1);
      if (high[k] || env.tick < changed[k] + longint'(low_hold)) return;
      groups = scope_group ? NGROUP'(1) << (k / 4) : '1;
      for (int g = 0; g < NGROUP; g++)
        if (groups[g] && (last_level[g] != 0 || env.tick < quiet_from[g] + longint'(blank_max) + 8))
          return;
      env.cores.set_cluster_activity(k, pick.range(900, 1000));
      high[k] = 1;
      changed[k] = env.tick;
      high_until[k] = env.tick + longint'(pick.range(100, 600));
      steps++;
      step_tick.push_back(env.tick);
      step_groups.push_back(groups);
      next_try = env.tick + longint'(pick.range(gap_min, gap_max));
    endfunction
  endclass

  longint unsigned cycles = 10000000;
  int events = 10000;
  lat_rng pick;
  lat_rng drain_pick;
  longint unsigned short_next;
  longint unsigned long_next;
  int short_len;
  int long_len;
  int short_pending_len;
  int long_pending_len;
  bit commit_pending;
  longint unsigned boundaries_checked;
  longint unsigned events_seen;
  longint unsigned entries_drained;
  longint unsigned drains;
  int warnings = 10000;
  lat_rng warn_pick;
  warn_step_hook stepper;
  int warn_blank;
  int warn_rewrites;
  bit gb_fixed;
  int gb_changes = 1000;
  lat_rng gb_pick;
  lat_rng target_pick;
  lat_rng fault_pick;
  lat_margin_watch watch;
  longint unsigned level_reads;
  longint unsigned level_sum;
  int gb_rewrites;
  int target_rewrites;
  int retries_planned;
  int errors_planned;
  int faults_unused;

  virtual function void configure();
    droop_t droop;
    longint unsigned start;
    longint unsigned spacing;
    int kind;
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("EVENTS=%d", events));
    void'($value$plusargs("WARNINGS=%d", warnings));
    void'($value$plusargs("GB_FIXED=%d", gb_fixed));
    void'($value$plusargs("GB_CHANGES=%d", gb_changes));
    pick = new(env.seed ^ 64'h10);
    drain_pick = new(env.seed ^ 64'h20);
    warn_pick = new(env.seed ^ 64'h30);
    stepper = new(env.seed ^ 64'h40);
    gb_pick = new(env.seed ^ 64'h50);
    target_pick = new(env.seed ^ 64'h60);
    fault_pick = new(env.seed ^ 64'h70);
    stepper.start(env);
    env.hooks.push_back(stepper);
    env.max_ticks = cycles + 100000;
    env.detector.noise_amp = 0;
    env.adc.enable = 0;
    env.therm_enable = 0;

    // Let the guardband raise the detector codes through the acknowledged voltage
    env.detector.volt_gain = 0.25;
    watch = new();
    env.hooks.push_back(watch);

    // Spread the droops evenly with random jitter, some package-wide
    spacing = (cycles - 20000) / longint'(events);
    for (int i = 0; i < events; i++) begin
      start = 10000 + longint'(i) * spacing + longint'(pick.range(0, int'(spacing / 2)));
      kind  = pick.range(0, 19);
      if (kind < 12) droop = env.detector.random_droop(start, 16'(1) << pick.range(0, 15), 30);
      else if (kind < 17)
        droop = env.detector.random_droop(start, 16'hF << (4 * pick.range(0, 3)), 30);
      else droop = env.detector.random_droop(start, 16'hFFFF, 30);
      env.detector.add_droop(droop);
    end
  endfunction

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  task read64(string name, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    string word;
    word = {name, "_LO"};
    read(word, low);
    word = {name, "_HI"};
    read(word, high);
    value = {high, low};
  endtask

  // Check one window after its boundary and compute the next one
  task check_boundary(string window, longint unsigned boundary, int length);
    longint unsigned last;
    longint unsigned next;
    string word;
    word = {"WIN_", window, "_LAST"};
    read64(word, last);
    word = {"WIN_", window, "_NEXT"};
    read64(word, next);
    boundaries_checked++;
    if (last != boundary || next != boundary + 1024 * longint'(length))
      error($sformatf(
            "%s window: last %0d next %0d, expected %0d and %0d",
            window,
            last,
            next,
            boundary,
            boundary + 1024 * longint'(length)
            ));
  endtask

  // Change the window lengths now and then through a commit
  task maybe_commit();
    logic [31:0] pending;
    if (commit_pending || !pick.chance(3)) return;
    read("LIM_PENDING", pending);
    if (pending[2:0] != 0) return;
    short_pending_len = pick.range(1, 6);
    long_pending_len  = pick.range(short_pending_len, 20);
    write("WIN_SHORT_LEN", 32'(short_pending_len));
    write("WIN_LONG_LEN", 32'(long_pending_len));
    write("LIM_COMMIT", 1);
    commit_pending = 1;
    note($sformatf("committed window lengths %0d and %0d", short_pending_len, long_pending_len));
  endtask

  // Read the event log until VALID is low, then the drop count and the overflow bit
  task drain_log();
    logic [31:0] value;
    logic [31:0] stamp;
    int entries;
    entries = 0;
    do begin
      read("DRP_EVENT_LOG", value);
      if (value[31]) begin
        entries++;
        read("DRP_EVENT_TS_LO", stamp);
        read("DRP_EVENT_TS_HI", stamp);
      end
    end while (value[31] && entries <= 200);

    // Crossings keep arriving during a drain, so only a drain that never ends is an error
    if (entries > 200) error("event log drain did not end");
    entries_drained += longint'(entries);
    drains++;
    read("DRP_EVENT_DROPPED", value);
    if (value != 0 && drain_pick.chance(200)) write("DRP_EVENT_DROPPED", 0);
    read("IRQ_STATUS", value);
    if (value[10]) write("IRQ_STATUS", 32'h400);
  endtask

  // Write the rise and re-arm codes of one cluster
  task warn_thresh(int cluster);
    int rise;
    int rearm;
    rise  = warn_pick.range(5, 10);
    rearm = warn_pick.range(1, 6);
    write("WARN_THRESH", 32'(rearm << 8 | rise), cluster);
  endtask

  // Blanking that the stepper waits out, the longer of the old and new count
  task warn_blank_write(int value);
    int longer;
    longer = value > warn_blank ? value : warn_blank;
    stepper.blank_max = longer;
    write("WARN_BLANK", 32'(value));
    env.wait_cycles(longer + 1);
    warn_blank = value;
    stepper.blank_max = value;
  endtask

  // Warning settings at the start, with every floor level above 0
  task warn_setup();
    for (int k = 0; k < NCLUSTER; k++) warn_thresh(k);
    write("WARN_LEVEL", 32'(warn_pick.range(1, 7)));
    stepper.scope_group = warn_pick.chance(700);
    write("WARN_SCOPE", 32'(stepper.scope_group));
    write("WARN_HOLD", 32'(warn_pick.range(16, 128)));
    warn_blank = warn_pick.range(32, 256);
    stepper.blank_max = warn_blank;
    write("WARN_BLANK", 32'(warn_blank));
    write("WARN_WINDOW", 32'(warn_pick.range(0, 4095)));
    write("WARN_CTRL", 1);
    stepper.active = 1;
  endtask

  // Rewrite one warning setting now and then
  task warn_traffic();
    bit scope;
    int off_cycles;
    int fast;
    int slow;
    forever begin
      env.wait_cycles(warn_pick.range(20000, 60000));
      warn_rewrites++;
      case (warn_pick.range(
          0, 7
      ))
        0: write("WARN_LEVEL", 32'(warn_pick.range(1, 7)));
        1: begin
          // Wait for quiet groups under both scopes until the new one is in force
          scope = warn_pick.chance(700);
          stepper.scope_group = 0;
          write("WARN_SCOPE", 32'(scope));
          env.wait_cycles(1);
          stepper.scope_group = scope;
        end
        2: warn_thresh(warn_pick.range(0, NCLUSTER - 1));
        3: write("WARN_HOLD", 32'(warn_pick.range(16, 128)));
        4: warn_blank_write(warn_pick.range(32, 256));
        5: write("WARN_WINDOW", 32'(warn_pick.range(0, 4095)));
        6: begin
          fast = warn_pick.range(0, 3);
          slow = warn_pick.range(3, 7);
          write("WARN_SHIFT", 32'(slow << 4 | fast));
        end
        default: begin
          off_cycles = warn_pick.range(100, 2000);
          stepper.active = 0;
          write("WARN_CTRL", 0);
          env.wait_cycles(off_cycles);
          write("WARN_CTRL", 1);
          env.wait_cycles(1);
          stepper.active = 1;
        end
      endcase
    end
  endtask

  // Random manual target for every cluster, around a common P-state
  task write_targets();
    int centre;
    centre = target_pick.range(0, 15);
    for (int k = 0; k < NA; k++) begin
      int target;
      target = centre + target_pick.range(-3, 3);
      if (target < 0) target = 0;
      if (target > 15) target = 15;
      write("ALLOC_MANUAL_TARGET", 32'(target), k);
    end
  endtask

  // Move the manual targets now and then through a commit of the epoch group
  task maybe_retarget();
    logic [31:0] pending;
    if (commit_pending || !target_pick.chance(300)) return;
    read("LIM_PENDING", pending);
    if (pending[2:0] != 0) return;
    write_targets();
    write("LIM_COMMIT", 1);
    target_rewrites++;
  endtask

  // Guardband settings, GB_STEP after the start-up gap, manual targets and the sequencer on
  task gb_setup();
    logic [31:0] status;
    do begin
      env.wait_cycles(16);
      read("DVFS_STATUS", status);
    end while (status[0]);
    write("GB_STEP", 5);
    write("GB_PERIOD", 2);
    write("GB_HIGH", 1);
    write("GB_LOW", 0);
    write("GB_CALM", 1);
    write("GB_SEVERE", 5);
    write("GB_MIN", 0);
    write("GB_MAX", 3);
    write("GB_CTRL", gb_fixed ? 0 : 1);
    write_targets();
    write("ALLOC_MANUAL", 1);
    write("LIM_COMMIT", 1);
    write("DVFS_CTRL", 1);
  endtask

  // Read the cluster levels once every epoch for the checks of the post script
  task level_traffic();
    logic [31:0] value;
    forever begin
      env.wait_epoch_cycle(8);
      read("GB_LEVELS", value);
      level_reads++;
      for (int k = 0; k < NCLUSTER; k++) level_sum += longint'((value >> (2 * k)) & 3);
    end
  endtask

  // Rewrite one guardband setting now and then
  task gb_traffic();
    int value;
    forever begin
      env.wait_cycles(gb_pick.range(20000, 60000));
      gb_rewrites++;
      value = gb_pick.range(0, 5);
      case (value)
        0: write("GB_HIGH", 32'(gb_pick.range(1, 3)));
        1: write("GB_PERIOD", 32'(gb_pick.range(1, 4)));
        2: write("GB_CALM", 32'(gb_pick.range(1, 3)));
        3: write("GB_SEVERE", 32'(gb_pick.chance(200) ? 0 : gb_pick.range(4, 7)));
        4: write("GB_MIN", 32'(gb_pick.chance(800) ? 0 : 1));
        default: begin
          // A fixed guardband stays at 3
          value = gb_pick.range(2, 3);
          if (!gb_fixed) write("GB_MAX", 32'(value));
        end
      endcase
    end
  endtask

  // Wait for a regulator request to reach a level, with a bound
  task wait_vreq(int domain, bit level, int limit, output bit reached);
    int waited;
    waited = 0;
    while (env.vif.vreg_req[domain] !== level && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    reached = env.vif.vreg_req[domain] === level;
  endtask

  // Leave a move unanswered, then repair the regulator for its retry or after its error
  task fault_traffic();
    int domain;
    bit to_error;
    bit reached;
    int episode;
    episode = 0;
    forever begin
      env.wait_cycles(fault_pick.range(100000, 250000));
      domain   = fault_pick.range(0, NV - 1);
      to_error = episode % 2 == 1;
      episode++;
      wait_vreq(domain, 0, 10000, reached);
      env.vreg.fault[domain] = FAULT_MISSING;
      wait_vreq(domain, 1, 200000, reached);
      if (reached) wait_vreq(domain, 0, 10000, reached);
      if (reached && to_error) begin
        wait_vreq(domain, 1, 10000, reached);
        if (reached) wait_vreq(domain, 0, 10000, reached);
      end
      env.vreg.fault[domain] = FAULT_NONE;
      if (!reached) begin
        faults_unused++;
        note($sformatf("regulator %0d fault left without the timeouts it was set for", domain));
        continue;
      end
      if (!to_error) begin
        retries_planned++;
        continue;
      end
      env.wait_cycles(fault_pick.range(500, 5000));
      write("DVFS_VREG_ERR_LO", 32'(1) << domain);
      errors_planned++;
    end
  endtask

  // Droop settings writes in the background
  task traffic();
    forever begin
      env.wait_cycles(pick.range(20000, 60000));
      case (pick.range(
          0, 3
      ))
        0: thresh(pick.range(0, 15), pick.range(28, 36), pick.range(0, 44));
        1: write("DRP_RELEASE_DWELL", 32'(pick.range(1, 12)));
        2: write("DRP_SCOPE", 32'(pick.range(0, 1)));
        default: write("DRP_FILTER", 32'(pick.range(0, 1)));
      endcase
    end
  endtask

  virtual task run();
    longint unsigned next_report;
    longint unsigned boundary;
    bit short_first;
    real started;
    short_len  = int'(reset_value("WIN_SHORT_LEN"));
    long_len   = int'(reset_value("WIN_LONG_LEN"));
    short_next = 1024 * longint'(short_len);
    long_next  = 1024 * longint'(long_len);
    write("DRP_RELEASE_DWELL", 6);
    fork
      level_traffic();
    join_none
    warn_setup();
    gb_setup();
    note($sformatf("%0d droops and at least %0d warnings over %0d cycles", events, warnings, cycles));
    note($sformatf(
         "guardband %s with at least %0d level changes, retries and recoveries",
         gb_fixed ? "fixed" : "adaptive",
         gb_fixed ? 0 : gb_changes
         ));
    fork
      traffic();
      warn_traffic();
      gb_traffic();
      fault_traffic();
    join_none
    next_report = 1000000;
    while (env.cycle < cycles) begin
      // Visit the nearer boundary a few cycles after it
      short_first = short_next <= long_next;
      boundary = short_first ? short_next : long_next;
      if (boundary + 8 >= cycles) break;
      env.wait_tick(tick_of(boundary + 4));

      // A pending commit applies at each window's boundary
      if (short_first) begin
        if (commit_pending && short_pending_len != 0) begin
          short_len = short_pending_len;
          short_pending_len = 0;
        end
        check_boundary("SHORT", boundary, short_len);
        short_next = boundary + 1024 * longint'(short_len);
      end
      if (long_next == boundary) begin
        if (commit_pending && long_pending_len != 0) begin
          long_len = long_pending_len;
          long_pending_len = 0;
        end
        check_boundary("LONG", boundary, long_len);
        long_next = boundary + 1024 * longint'(long_len);
      end
      if (commit_pending && short_pending_len == 0 && long_pending_len == 0) commit_pending = 0;
      if (drain_pick.chance(500)) drain_log();
      if (env.cycle + 3000 < short_next && env.cycle + 3000 < long_next) maybe_commit();
      maybe_retarget();

      if (env.cycle >= next_report) begin
        note($sformatf(
             "cycle %0d: %0d droops started, %0d rate steps, %0d raised a level within 40 cycles, %0d throttle changes, %0d boundaries checked, %0d safety checks, %0d log entries drained",
             env.cycle,
             env.detector.events_started,
             stepper.steps,
             stepper.raises_seen,
             env.ports.thr_changes,
             boundaries_checked,
             env.safety.checks,
             entries_drained
             ));
        note($sformatf(
             "cycle %0d: %0d level reads, mean level %0.3f, %0d target and %0d guardband rewrites, %0d retries and %0d errors set up",
             env.cycle,
             level_reads,
             level_reads == 0 ? 0.0 : real'(level_sum) / real'(16 * level_reads),
             target_rewrites,
             gb_rewrites,
             retries_planned,
             errors_planned
             ));
        next_report += 1000000;
      end
    end
    env.wait_tick(tick_of(cycles));
    drain_log();
    note($sformatf(
         "done: %0d droops, %0d throttle changes, %0d window boundaries on their cycles, %0d log entries in %0d drains",
         env.detector.events_started,
         env.ports.thr_changes,
         boundaries_checked,
         entries_drained,
         drains
         ));
    note($sformatf(
         "done: %0d rate steps, %0d of them raised a level at the ports within 40 cycles, %0d warning setting rewrites",
         stepper.steps,
         stepper.raises_seen,
         warn_rewrites
         ));
    note($sformatf(
         "done: %0d level reads, %0d target and %0d guardband rewrites, %0d retries and %0d errors set up, %0d faults unused",
         level_reads,
         target_rewrites,
         gb_rewrites,
         retries_planned,
         errors_planned,
         faults_unused
         ));
    note($sformatf(
         "detector margin: %0d acknowledges, %0d ambiguous, %0d unresolved, lowest code %0d, largest term %0d",
         env.margin_acks,
         env.margin_ambiguous,
         env.margin_unresolved,
         watch.lowest,
         watch.largest_term
         ));
    if (env.detector.events_started < longint'(events)) error("not every planned droop ran");
    if (!gb_fixed && (retries_planned == 0 || errors_planned == 0))
      error("the run set up no regulator retry or no error");
  endtask

endclass
