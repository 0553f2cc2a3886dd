// Setting writes during the release ramp
class test_droop_ramp_writes extends test_drp_base;

  virtual function void configure();
    env.adc.enable = 0;
    env.therm_enable = 0;
    env.detector.noise_amp = 0;
  endfunction

  // Write with the access phase in the tick before the first sample it applies to
  task write_for_sample(string name, logic [31:0] data, int element, longint unsigned sample);
    fork
      write(name, data, element, 0, sample - 2);
    join_none
  endtask

  // A shorter dwell steps at once when the count already reaches it
  task dwell_rewrite();
    longint unsigned t;
    longint unsigned w;
    note("DRP_RELEASE_DWELL 20 lowered to 5 twelve cycles into a level");
    write("DRP_RELEASE_DWELL", 20);
    t = env.tick + 10;
    env.detector.force_at(t, 2, 22);
    env.detector.force_at(t + 10, 2, 48);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(t + 5, g, 0, 0);
      env.expect_thr(t + 6, g, 3);
      env.expect_thr(t + 34, g, 3, 0);
      env.expect_thr(t + 35, g, 2);
    end

    // The level 2 step is in cycle t + 31, so cycle w = t + 43 has n + 1 = 12
    w = t + 43;
    write_for_sample("DRP_RELEASE_DWELL", 5, 0, w);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(w + 3, g, 2, 0);
      env.expect_thr(w + 4, g, 1);
      env.expect_thr(w + 8, g, 1, 0);
      env.expect_thr(w + 9, g, 0);
    end
    env.wait_tick(w + 30);
    drain_expectations();
  endtask

  // A scope write that brings a tripped cluster into scope holds one ramp and raises other groups
  task scope_hold();
    longint unsigned t;
    longint unsigned s;
    note("DRP_SCOPE 1 to 0 while cluster 0 holds level 1 and group 1 ramps from 6");
    write("DRP_RELEASE_DWELL", 20);
    write("DRP_SCOPE", 1);
    t = env.tick + 10;
    env.detector.force_at(t, 0, 30);
    env.detector.force_at(t + 2, 4, 12);
    env.detector.force_at(t + 10, 4, 48);
    env.expect_thr(t + 6, 0, 1);
    env.expect_thr(t + 8, 1, 6);
    env.expect_thr(t + 8, 2, 0, 0);
    env.expect_thr(t + 35, 1, 5);

    // Scope 0 applies to sample s, and the sequencer sees it with that sample in s + 2
    s = t + 39;
    write_for_sample("DRP_SCOPE", 0, 0, s);
    for (int g = 2; g < NGROUP; g++) begin
      env.expect_thr(s + 5, g, 0, 0);
      env.expect_thr(s + 6, g, 1);
    end
    env.expect_thr(t + 55, 1, 5, 0);
    env.expect_thr(t + 100, 1, 5, 0);
    env.expect_thr(t + 100, 0, 1, 0);

    // Cluster 0 re-arms in sample t + 120, and every group ramps from t + 122
    env.detector.force_at(t + 120, 0, 48);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(t + 144, g, g == 1 ? 5 : 1, 0);
      env.expect_thr(t + 145, g, g == 1 ? 4 : 0);
    end
    env.expect_thr(t + 165, 1, 3);
    env.expect_thr(t + 225, 1, 0);
    env.wait_tick(t + 240);
    drain_expectations();
  endtask

  // A trip code of 63 puts every code below it, so the cluster never re-arms
  task top_trip_code();
    longint unsigned c;
    longint unsigned w;
    int level;
    note("DRP_THRESH(11) trip code 63 with re-arm 0");
    write("DRP_RELEASE_DWELL", 4);
    env.detector.force_at(env.tick + 1, 11, 48);
    env.wait_cycles(4);

    // Depth 15 from code 48 gives the largest level whose reset depth is at most 15
    level = 1;
    for (int j = 2; j <= 7; j++)
      if (15 >= int'(reset_value("DRP_SEV_DEPTH", j - 2) & 32'h3F)) level = j;
    c = env.tick + 10;
    write_for_sample("DRP_THRESH", 32'h003F, 11, c);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(c + 5, g, 0, 0);
      env.expect_thr(c + 6, g, level);
      for (int i = 50; i <= 500; i += 50) env.expect_thr(c + longint'(i), g, level, 0);
    end
    env.wait_tick(c + 501);
    drain_expectations();

    // The reset codes re-arm code 48 in the sample the write applies to
    w = env.tick + 10;
    write_for_sample("DRP_THRESH", reset_value("DRP_THRESH", 11), 11, w);
    for (int g = 0; g < NGROUP; g++) begin
      env.expect_thr(w + 2 + 4 + 2, g, level, 0);
      env.expect_thr(w + 2 + 4 + 3, g, level - 1);
    end
    env.wait_tick(w + 60);
    drain_expectations();
    env.detector.force_at(env.tick + 1, 11, -1);
  endtask

  virtual task run();
    env.wait_cycles(30);
    dwell_rewrite();
    scope_hold();
    write("DRP_SCOPE", 0);
    for (int k = 0; k < NCLUSTER; k++) env.detector.force_at(env.tick + 1, k, -1);
    env.wait_cycles(20);
    top_trip_code();
    note($sformatf("%0d throttle expectations checked", env.thr_checked));
    if (env.thr_checked < 60) error("fewer throttle expectations than planned");
  endtask

endclass
