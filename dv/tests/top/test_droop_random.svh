// Seeded droop waveforms with traffic
class test_droop_random extends test_drp_base;

  int cycles = 60000;
  int events = 120;
  int filter_mode = 2;
  int scope_mode = 2;
  bit with_writes = 1;
  bit with_dvfs = 1;
  bit with_current = 1;
  lat_rng pick;
  droop_t planned[$];

  virtual function void configure();
    droop_t droop;
    longint unsigned start;
    int kind;
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("EVENTS=%d", events));
    void'($value$plusargs("FILTER=%d", filter_mode));
    void'($value$plusargs("SCOPE=%d", scope_mode));
    void'($value$plusargs("WRITES=%d", with_writes));
    void'($value$plusargs("DVFS=%d", with_dvfs));
    void'($value$plusargs("CURRENT=%d", with_current));
    env.max_ticks = longint'(cycles) + 200000;
    pick = new(env.seed ^ 64'h51);

    // Plan droops on one cluster, one group or the whole package
    for (int i = 0; i < events; i++) begin
      start = 2000 + longint'(pick.range(0, cycles - 4000));
      kind  = pick.range(0, 9);
      if (kind < 5) droop = env.detector.random_droop(start, 16'(1) << pick.range(0, 15), 30);
      else if (kind < 8)
        droop = env.detector.random_droop(start, 16'hF << (4 * pick.range(0, 3)), 30);
      else droop = env.detector.random_droop(start, 16'hFFFF, 30);
      env.detector.add_droop(droop);
      planned.push_back(droop);
    end
    env.detector.noise_amp  = 2;
    env.detector.noise_hold = 8;

    // Let rail current cross a low limit now and then
    if (with_current) env.adc.period = 400;
  endfunction

  // Rewrite thresholds of clusters a few cycles around planned droops
  task threshold_writer();
    droop_t droop;
    int cluster;
    for (int i = 0; i < planned.size(); i++) begin
      droop = planned[i];
      if (!pick.chance(400)) continue;
      if (droop.start + 40 < env.tick) continue;
      env.wait_tick(droop.start + longint'(pick.range(0, 12)));
      cluster = 0;
      while (!droop.clusters[cluster]) cluster++;
      thresh(cluster, pick.range(26, 38), pick.chance(300) ? pick.range(0, 38) : pick.range(34, 50
             ));
    end
  endtask

  // Change the other droop settings at random times
  task settings_writer();
    while (env.tick < longint'(cycles)) begin
      env.wait_cycles(pick.range(300, 3000));
      case (pick.range(
          0, 5
      ))
        0: write("DRP_RELEASE_DWELL", 32'(pick.range(0, 40)));
        1: write("DRP_SEV_DEPTH", 32'(pick.range(0, 24)), pick.range(0, 5));
        2: if (filter_mode == 2) write("DRP_FILTER", 32'(pick.range(0, 1)));
        3: if (scope_mode == 2) write("DRP_SCOPE", 32'(pick.range(0, 1)));
        4: write("CT_CUR_LEVEL", 32'(pick.range(0, 7)));
        default: write("DRP_RELEASE_DWELL", 32'(pick.range(1, 24)));
      endcase
    end
  endtask

  // Drive rail current around a limit of 2000 codes
  task current_driver();
    write("CT_TRIP_COUNT", 2);
    write("CT_RELEASE_COUNT", 2);
    for (int r = 0; r < NRAIL; r++) begin
      write("CT_CUR_LIMIT", 2000, r);
      env.adc.forced[r] = 1;
      env.adc.forced_value[r] = 1500;
    end
    while (env.tick < longint'(cycles)) begin
      env.wait_cycles(pick.range(400, 4000));
      env.adc.forced_value[pick.range(0, 3)] = pick.chance(500) ? pick.range(2001, 2600) :
          pick.range(1200, 2000);
    end
  endtask

  // Move the DVFS targets every few epochs
  task dvfs_driver();
    write("DVFS_CTRL", 1);
    while (env.tick < longint'(cycles)) begin
      dvfs_targets(pick.range(1, 1 << 30));
      env.wait_cycles(pick.range(2000, 6000));
    end
  endtask

  virtual task run();
    note(
        $sformatf(
        "%0d droops over %0d cycles, filter %0d, scope %0d", events, cycles, filter_mode, scope_mode
        ));
    if (filter_mode != 2) write("DRP_FILTER", 32'(filter_mode));
    if (scope_mode != 2) write("DRP_SCOPE", 32'(scope_mode));
    write("DRP_RELEASE_DWELL", 32'(pick.range(2, 30)));
    fork
      if (with_writes) threshold_writer();
      if (with_writes) settings_writer();
      if (with_current) current_driver();
      if (with_dvfs) dvfs_driver();
    join_none
    while (env.tick < longint'(cycles)) begin
      env.wait_cycles(10000);
      note($sformatf(
           "tick %0d, %0d droops started, %0d throttle changes at the ports",
           env.tick,
           env.detector.events_started,
           env.ports.thr_changes
           ));
    end
    env.apb.timeout_cycles = 64;
    if (env.ports.thr_changes < 10) error("the droops raised almost no throttle");
  endtask

endclass
