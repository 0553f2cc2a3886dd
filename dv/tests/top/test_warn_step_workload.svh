// Step workload with warnings off and on
class test_warn_step_workload extends test_drp_base;

  // Replay the activity steps, timed from the reset release
  class step_player extends lat_hook;
    longint unsigned at[$];
    int cluster[$];
    int activity[$];
    int next;
    bit playing;

    // Queue a step after those already queued for the same cycle
    function void add(longint unsigned at_cycle, int k, int value);
      int position;
      position = at.size();
      while (position > 0 && at[position-1] > at_cycle) position--;
      at.insert(position, at_cycle);
      cluster.insert(position, k);
      activity.insert(position, value);
    endfunction

    virtual function void cycle(lat_env env);
      if (env.in_reset || !playing) return;
      while (next < at.size() && at[next] <= env.cycle) begin
        env.cores.set_cluster_activity(cluster[next], activity[next]);
        next++;
      end
    endfunction
  endclass

  longint unsigned cycles = 150000;
  int gain = 36;
  lat_rng pick;
  step_player player;
  int low_activity[NCLUSTER];
  bit draining;
  bit drain_running;
  longint unsigned logged[NCLUSTER];
  longint unsigned drains;

  virtual function void configure();
    longint unsigned t;
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("GAIN=%d", gain));
    pick = new(env.seed ^ 64'h57);
    env.max_ticks = 2 * cycles + 100000;
    env.detector.noise_amp = 0;
    env.detector.current_gain = gain;
    env.adc.enable = 0;
    env.therm_enable = 0;
    player = new();
    env.hooks.push_back(player);

    // Each cluster alternates between its low activity and full activity
    foreach (low_activity[k]) begin
      low_activity[k] = pick.range(100, 600);
      env.cores.set_cluster_activity(k, low_activity[k]);
    end
    for (int k = 0; k < NCLUSTER; k++) begin
      t = 2000 + longint'(pick.range(0, 1500));
      while (t + 1500 < cycles) begin
        player.add(t, k, pick.range(950, 1000));
        t += longint'(pick.range(200, 1200));
        player.add(t, k, low_activity[k]);
        t += longint'(pick.range(300, 1500));
      end
    end
  endfunction

  // Pop every entry of the event log and count it by cluster
  task drain_log();
    logic [31:0] value;
    int entries;
    entries = 0;
    do begin
      read("DRP_EVENT_LOG", value);
      if (value[31]) begin
        logged[value[19:16]]++;
        entries++;
      end
    end while (value[31] && entries <= 200);
    if (entries > 200) error("event log drain did not end");
    drains++;
  endtask

  task drain_loop();
    drain_running = 1;
    while (draining) begin
      env.wait_cycles(200);
      drain_log();
    end
    drain_running = 0;
  endtask

  // Sum one statistics counter over the clusters, failing on a saturated one
  task counter_sum(string name, output longint unsigned sum, output longint unsigned value[NCLUSTER]);
    logic [31:0] word;
    sum = 0;
    for (int k = 0; k < NCLUSTER; k++) begin
      read(name, word, k);
      value[k] = longint'(word[15:0]);
      if (word[15:0] == 16'hFFFF)
        error($sformatf("%s(%0d) saturated, so the counts cannot be compared", name, k));
      sum += value[k];
    end
  endtask

  // Run the workload once from cycle 0 and count its crossings and warnings
  task run_half(bit warn_on, output longint unsigned crossings, output longint unsigned trips);
    string label;
    logic [31:0] word;
    longint unsigned dropped;
    longint unsigned unwarned;
    longint unsigned hits;
    longint unsigned unwarned_of[NCLUSTER];
    longint unsigned trips_of[NCLUSTER];
    longint unsigned hits_of[NCLUSTER];
    label = warn_on ? "warnings on" : "warnings off";

    // Start the workload from the low activity of every cluster
    for (int k = 0; k < NCLUSTER; k++) env.cores.set_cluster_activity(k, low_activity[k]);
    foreach (logged[k]) logged[k] = 0;
    player.next = 0;
    player.playing = 1;
    write("WARN_CTRL", 32'(warn_on));
    note($sformatf("step workload: %s, %0d steps over %0d cycles", label, player.at.size(), cycles));

    // Drain the event log while the steps run, then let every level return to 0
    draining = 1;
    fork
      drain_loop();
    join_none
    env.wait_tick(env.reset_release_tick + cycles);
    wait_idle(20000);
    env.wait_cycles(500);
    draining = 0;
    while (drain_running) env.wait_cycles(1);
    drain_log();
    player.playing = 0;

    // Crossings from the log, warnings from the counters
    read("DRP_EVENT_DROPPED", word);
    dropped = longint'(word[15:0]);
    crossings = dropped;
    foreach (logged[k]) crossings += logged[k];
    counter_sum("DRP_UNWARNED", unwarned, unwarned_of);
    counter_sum("WARN_COUNT", trips, trips_of);
    counter_sum("WARN_HIT", hits, hits_of);
    read("IRQ_STATUS", word);
    note($sformatf(
         "step workload: %s, %0d crossings (%0d logged, %0d dropped), %0d trips, %0d hits, %0d unwarned",
         label,
         crossings,
         crossings - dropped,
         dropped,
         trips,
         hits,
         unwarned
         ));

    // Counters against the log
    if (crossings == 0) error($sformatf("no crossing with %s, so the half measured nothing", label));
    if (warn_on) begin
      if (trips == 0) error("no warning trip with warnings on, so the half measured nothing");
      if (!word[test_warn_base::WARN_TRIP]) error("IRQ_STATUS.WARN_TRIP low after warning trips");
      if (unwarned + hits > crossings)
        error($sformatf("%0d unwarned and %0d hit crossings, more than the %0d logged", unwarned,
                        hits, crossings));
      for (int k = 0; k < NCLUSTER; k++) begin
        if (hits_of[k] > trips_of[k])
          error($sformatf("cluster %0d: %0d hits from %0d trips", k, hits_of[k], trips_of[k]));
        if (dropped == 0 && unwarned_of[k] + hits_of[k] > logged[k])
          error($sformatf("cluster %0d: %0d unwarned and %0d hit crossings, %0d logged", k,
                          unwarned_of[k], hits_of[k], logged[k]));
      end
    end else begin
      check_eq("WARN_COUNT sum with warnings off", trips, 0);
      check_eq("WARN_HIT sum with warnings off", hits, 0);
      check_eq("IRQ_STATUS.WARN_TRIP with warnings off", word[test_warn_base::WARN_TRIP], 0);
      check_eq("DRP_UNWARNED sum against the crossings", unwarned, crossings);
      if (dropped == 0)
        for (int k = 0; k < NCLUSTER; k++)
          check_eq($sformatf("DRP_UNWARNED(%0d) against the log", k), unwarned_of[k], logged[k]);
    end
  endtask

  virtual task run();
    longint unsigned crossings_off;
    longint unsigned crossings_on;
    longint unsigned trips_off;
    longint unsigned trips_on;
    run_half(0, crossings_off, trips_off);
    env.reset(16);
    run_half(1, crossings_on, trips_on);
    note($sformatf("step workload: crossings warnings off %0d, warnings on %0d", crossings_off,
                   crossings_on));
  endtask

endclass
