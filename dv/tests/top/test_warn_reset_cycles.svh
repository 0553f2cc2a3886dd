// Averages in the first cycles after reset, and resets that meet a pulse or a blanking load
class test_warn_reset_cycles extends test_warn_base;

  localparam int DWELL = 20;
  localparam int HIGH = 12;

  function logic [31:0] avg_word(int fast, int slow);
    return 32'(slow) << 16 | 32'(fast);
  endfunction

  // Reads of WARN_AVG set up from a cycle after reset, with the rate changed in cycles 0 and 1
  task averages_after_reset(longint unsigned first_read);
    localparam int CLUSTER = 6;
    localparam int RESET_CYCLES = 3;
    longint unsigned r;
    longint unsigned c0;
    logic [31:0] values[$];
    longint unsigned setups[$];
    logic [31:0] expected[longint unsigned];
    note($sformatf("WARN_AVG set up in cycles %0d and %0d after reset", first_read,
                   first_read + 2));

    // Reset shifts: rate 60 in sample 0, 12 in sample 1
    expected[0] = 0;
    expected[1] = 0;
    expected[2] = avg_word(256 * 60, 256 * 60);
    expected[3] = avg_word(avg_next(256 * 60, 12, 2), avg_next(256 * 60, 12, 5));
    r = env.tick + 10;
    env.reset_at(r, RESET_CYCLES);
    c0 = r + RESET_CYCLES;
    rate_at(c0, CLUSTER, 15);
    rate_at(c0 + 1, CLUSTER, 3);
    env.apb.burst_read(14'(reg_addr("WARN_AVG", CLUSTER)), 2, c0 + first_read, values, setups);
    foreach (values[i])
      check_eq($sformatf("WARN_AVG[%0d] set up in cycle %0d after reset", CLUSTER, setups[i] - c0),
               values[i], expected[setups[i] - c0]);
    rate_at(env.tick + 2, CLUSTER, BASE_RATE);
    env.wait_cycles(300);
  endtask

  // Reset whose first cycle carries the statistics pulses of a trip and a crossing
  task reset_on_pulse();
    localparam int CLUSTER = 3;
    longint unsigned t;
    longint unsigned c0;
    logic [13:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    longint unsigned setups[$];
    note("reset whose first cycle is the statistics pulse cycle of a trip");
    warn_shift(0, 4);
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_BLANK", 0);
    write("WARN_HOLD", 10);
    write("WARN_CTRL", 1);
    write("IRQ_ENABLE", 32'h1 << WARN_TRIP);

    // An earlier trip leaves every counter to clear above 0
    t = env.tick + 10;
    pulse(t, CLUSTER, HIGH, 4);
    crossing(t, CLUSTER, code_for_level(CLUSTER, 1), t + 1);
    crossing(t + 20, CLUSTER, code_for_level(CLUSTER, 1), t + 21);
    expect_pair_at("before the reset", "WARN_HIT", CLUSTER, t + 20 + 3, 0, 1);
    expect_list_at("before the reset", '{"WARN_COUNT", "DRP_UNWARNED"}, '{CLUSTER, CLUSTER},
                   t + 30, '{1, 1});
    env.wait_tick(t + 120);

    // The pulses of sample t are in W4 in t + 4, the reset's only cycle
    t = env.tick + 10;
    pulse(t, CLUSTER, HIGH, 4);
    crossing(t, CLUSTER, code_for_level(CLUSTER, 1), t + 1);
    env.reset_at(t + 4, 1);
    c0 = t + 5;
    expect_all(t + PORT_DELAY, 0, 0);
    addrs = '{14'(reg_addr("WARN_COUNT", CLUSTER)), 14'(reg_addr("WARN_HIT", CLUSTER)),
              14'(reg_addr("DRP_UNWARNED", CLUSTER)), 14'(reg_addr("IRQ_STATUS")),
              14'(reg_addr("WARN_TRIPPED"))};
    env.apb.read_list(addrs, c0, values, errors, setups);
    foreach (values[i]) begin
      if (errors[i]) error($sformatf("read of 0x%04x set up in cycle %0d answered PSLVERR",
                                     addrs[i], setups[i] - c0));
      check_eq($sformatf("read of 0x%04x set up in cycle %0d after reset", addrs[i], setups[i] - c0),
               i == 3 ? values[i] & (32'h1 << WARN_TRIP) : values[i], 0);
    end
    env.wait_cycles(300);
  endtask

  // Reset whose only cycle sees a level decrease, then a rise on the earliest sample that trips
  task reset_on_blank_load();
    localparam int TRIP_CLUSTER = 9;
    localparam int CLUSTER = 11;
    localparam int HOLD = 10;
    longint unsigned t;
    longint unsigned u;
    longint unsigned c0;
    bit slverr;
    note("reset whose first cycle is a blanking load");
    warn_shift(0, 4);
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_LEVEL", 1);
    write("WARN_HOLD", HOLD);
    write("WARN_BLANK", 100);
    write("WARN_CTRL", 1);

    // Cluster 11 sits at 12 before the reset, so sample 1 steps it from 12 to 60
    rate_at(env.tick + 2, CLUSTER, 3);
    t = env.tick + 30;
    pulse(t, TRIP_CLUSTER, HIGH, 4);
    expect_all(t + PORT_DELAY, 1);
    u = t + HOLD + 4 + DWELL;
    expect_all(u - 1, 1, 0);
    env.reset_at(u, 1);
    c0 = u + 1;

    // Reset settings from here: level 2, and the enable written in cycle 1
    pulse(c0 + 1, CLUSTER, 15, 4, 3);
    expect_all(c0 + PORT_DELAY, 0, 0);
    expect_all(c0 + 1 + PORT_DELAY, 2);
    env.wait_tick(c0 - 1);
    env.apb.write(14'(reg_addr("WARN_CTRL")), 1, slverr, 4'hf, -1, c0);
    if (slverr) error("WARN_CTRL write set up in cycle 0 answered PSLVERR");
    expect_read_at("after the reset", "WARN_TRIPPED", 0, c0 + 5, 32'h1 << CLUSTER);
    env.wait_tick(c0 + 100);
    drain_expectations();
    rate_at(env.tick + 2, CLUSTER, BASE_RATE);
    settle();
  endtask

  virtual task run();
    env.wait_cycles(20);
    averages_after_reset(0);
    averages_after_reset(1);
    reset_on_pulse();
    reset_on_blank_load();
    check_count(12);
  endtask

endclass
