// Guardband epoch loop

// Track the detector codes and margin terms of every cycle after reset
class lat_margin_watch extends lat_hook;
  int lowest = 63;
  int largest_term;

  virtual function void cycle(lat_env env);
    if (env.in_reset) return;
    for (int k = 0; k < NCLUSTER; k++) begin
      if (int'(env.detector.code[k]) < lowest) lowest = int'(env.detector.code[k]);
      if (env.detector.volt_term[k] > largest_term) largest_term = env.detector.volt_term[k];
    end
  endfunction
endclass

// The stimulus comes from the program that the pre script writes
class test_gb_loop extends test_dvfs_traffic;
  lat_margin_watch watch;

  // Log the detector codes for the guardband replay of the post script
  virtual function void configure();
    super.configure();
    env.log_codes = 1;
    watch = new();
    env.hooks.push_back(watch);
  endfunction

  virtual task run();
    super.run();
    env.log.line($sformatf("GBM %0d %0d %0d %0d %0d %0d", env.tick, env.margin_acks,
                           env.margin_ambiguous, env.margin_unresolved, watch.lowest,
                           watch.largest_term));
    note($sformatf("detector margin: %0d acknowledges, lowest code %0d, largest term %0d",
                   env.margin_acks, watch.lowest, watch.largest_term));
  endtask
endclass
