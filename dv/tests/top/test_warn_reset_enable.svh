// Reset under full-rate traffic, then enable
class test_warn_reset_enable extends test_warn_base;

  localparam int FULL_AVG = 256 * 60;
  localparam int RESET_CYCLES = 3;
  localparam int WATCH = 2000;

  virtual function void configure();
    super.configure();

    // Rates come from the core model at full activity
    for (int k = 0; k < NCLUSTER; k++) begin
      env.cores.force_cluster_rate(k, -1);
      env.cores.set_cluster_activity(k, 1000);
    end
  endfunction

  task reset_then_enable(bit low_rise);
    longint unsigned t;
    longint unsigned r;
    longint unsigned c0;
    logic [31:0] value;
    bit slverr;
    int zero[NCLUSTER];

    // Trip every cluster, so that the reset finds the floor up and the rates throttled
    note($sformatf("reset in mid-warning under full-rate traffic%s", low_rise ? ", rise code 1 after it" : ""));
    write("WARN_CTRL", 1);
    t = env.tick + 10;
    for (int k = 0; k < NCLUSTER; k++) begin
      activity_at(t, k, 0);
      activity_at(t + 200, k, 1000);
    end
    expect_all(t + 200 + PORT_DELAY, 2);
    r = t + 200 + 40;
    env.reset_at(r, RESET_CYCLES);
    c0 = r + RESET_CYCLES;

    // No floor, no flag and no count anywhere
    for (longint unsigned i = 1; i <= WATCH / 50; i++) expect_all(c0 + 50 * i, 0, 0);

    // Enable with the setup phase in cycle 0, in force from cycle 2
    env.apb.write(14'(reg_addr("WARN_CTRL")), 1, slverr, 4'hf, -1, c0);
    if (slverr) error("WARN_CTRL write set up in cycle 0 answered PSLVERR");
    expect_read_at("averages after reset", "WARN_AVG", 0, c0 + 3, FULL_AVG << 16 | FULL_AVG);
    if (low_rise)
      for (int k = 0; k < NCLUSTER; k++) warn_thresh(k, 1, 1);
    for (int i = 0; i < 5; i++) begin
      read("WARN_TRIPPED", value);
      check_eq("WARN_TRIPPED after reset", value, 0);
      env.wait_cycles(100);
    end
    env.wait_tick(c0 + WATCH + 10);
    drain_expectations();
    foreach (zero[k]) zero[k] = 0;
    expect_counters("after reset", zero, zero, zero);
    for (int k = 0; k < NCLUSTER; k++)
      expect_reg("settled averages", "WARN_AVG", k, FULL_AVG << 16 | FULL_AVG);
    read("IRQ_STATUS", value);
    if (value[WARN_TRIP]) error("IRQ_STATUS.WARN_TRIP set after the reset");
  endtask

  virtual task run();
    env.wait_cycles(20);
    reset_then_enable(0);
    reset_then_enable(1);
    check_count(2 * (4 + 4 * WATCH / 50));
  endtask

endclass
