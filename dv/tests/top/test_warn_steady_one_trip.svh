// One trip on a steady full-rate load
class test_warn_steady_one_trip extends test_warn_base;

  localparam int CLUSTER = 6;
  localparam int LONG_WAIT = 6000;

  virtual function void configure();
    super.configure();

    // Rates come from the core model, every core idle from reset
    for (int k = 0; k < NCLUSTER; k++) begin
      env.cores.force_cluster_rate(k, -1);
      env.cores.set_cluster_activity(k, 0);
    end
  endfunction

  task expect_quiet_groups(string what);
    logic [31:0] value;
    read("DRP_GROUP_LEVEL", value);
    check_eq({what, ": DRP_GROUP_LEVEL"}, value, 0);
    for (int g = 0; g < NGROUP; g++)
      if (group_level(g) != 0) error($sformatf("%s: group %0d at level %0d", what, g, group_level(g)));
    read("WARN_TRIPPED", value);
    check_eq({what, ": WARN_TRIPPED"}, value, 0);
  endtask

  // Averages at 0 give a rise of 13 rate units on the first full-rate sample, so it trips there
  task one_cluster();
    longint unsigned t;
    int count[NCLUSTER];
    int zero[NCLUSTER];
    note($sformatf("cluster %0d from idle to full rate", CLUSTER));
    t = env.tick + 10;
    activity_at(t, CLUSTER, 1000);
    expect_all(t + PORT_DELAY - 1, 0, 0);
    expect_all(t + PORT_DELAY, 2);
    expect_list_at("cycles before the flag and the count", '{"WARN_TRIPPED", "WARN_COUNT"},
                   '{0, CLUSTER}, t + FLAG_DELAY - 1, '{0, 0});
    env.wait_cycles(LONG_WAIT);
    drain_expectations();
    expect_quiet_groups("after the load settled");
    foreach (count[k]) begin
      count[k] = k == CLUSTER ? 1 : 0;
      zero[k] = 0;
    end
    expect_counters("one cluster", count, zero, zero);
  endtask

  task every_cluster();
    longint unsigned t;
    int count[NCLUSTER];
    int zero[NCLUSTER];
    logic [31:0] value;
    note("every cluster from idle to full rate in one sample");
    for (int k = 0; k < NCLUSTER; k++) activity_at(env.tick + 2, k, 0);
    env.wait_cycles(2000);
    clear_counters();
    t = env.tick + 10;
    for (int k = 0; k < NCLUSTER; k++) activity_at(t, k, 1000);
    expect_all(t + PORT_DELAY - 1, 0, 0);
    expect_all(t + PORT_DELAY, 2);
    expect_list_at("cycles of the flags and the count", '{"WARN_TRIPPED", "WARN_COUNT"}, '{0, 0},
                   t + FLAG_DELAY, '{32'hFFFF, 1});
    env.wait_cycles(LONG_WAIT);
    drain_expectations();
    expect_quiet_groups("after every cluster settled");
    foreach (count[k]) begin
      count[k] = 1;
      zero[k] = 0;
    end
    expect_counters("every cluster", count, zero, zero);
    read("IRQ_STATUS", value);
    if (!value[WARN_TRIP]) error("IRQ_STATUS.WARN_TRIP is not set after the trips");
  endtask

  virtual task run();
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    one_cluster();
    every_cluster();
    check_count(16);
  endtask

endclass
