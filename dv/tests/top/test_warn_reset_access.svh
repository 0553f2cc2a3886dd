// Reset in mid-warning with APB accesses
class test_warn_reset_access extends test_warn_base;

  localparam int RESET_CYCLES = 3;
  localparam int CLUSTER = 5;
  localparam int STEP_CLUSTER = 7;

  // Reset while the floor is up, then reads set up from cycle 0
  task reset_mid_warning();
    longint unsigned t;
    longint unsigned c0;
    logic [13:0] addrs[$];
    logic [31:0] values[$];
    logic [31:0] expected[$];
    bit errors[$];
    longint unsigned setups[$];
    note("reset in mid-warning, reads set up from cycle 0");
    write("WARN_HOLD", 500);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 4);
    expect_all(t + PORT_DELAY, 2);
    env.reset_at(t + 40, RESET_CYCLES);
    c0 = t + 40 + RESET_CYCLES;
    addrs = '{14'(reg_addr("WARN_TRIPPED")), 14'(reg_addr("DRP_GROUP_LEVEL")),
              14'(reg_addr("WARN_AVG", CLUSTER)), 14'(reg_addr("WARN_COUNT", CLUSTER)),
              14'(reg_addr("WARN_HOLD")), 14'(reg_addr("WARN_CTRL"))};
    expected = '{0, 0, 256 * 4 * BASE_RATE << 16 | 256 * 4 * BASE_RATE, 0,
                 reset_value("WARN_HOLD"), 0};
    expect_all(c0 + 10, 0, 0);
    expect_all(c0 + 50, 0, 0);
    env.apb.read_list(addrs, c0, values, errors, setups);
    foreach (values[i]) begin
      if (errors[i]) error($sformatf("read of 0x%04x set up in tick %0d answered PSLVERR", addrs[i],
                                     setups[i]));
      check_eq($sformatf("read of 0x%04x set up %0d cycles after reset", addrs[i], setups[i] - c0),
               values[i], expected[i]);
    end
    env.wait_cycles(100);
    drain_expectations();
  endtask

  // An access phase in cycle 0 answers PSLVERR and changes nothing
  task access_in_cycle_zero(bit write_access);
    longint unsigned r;
    logic [31:0] value;
    bit slverr;
    note($sformatf("%s with its access phase in cycle 0", write_access ? "write" : "read"));
    write("WARN_LEVEL", 5);
    r = env.tick + 10;
    env.reset_at(r, RESET_CYCLES);
    if (write_access)
      env.apb.write(14'(reg_addr("WARN_CTRL")), 1, slverr, 4'hf, -1, r + RESET_CYCLES - 1);
    else env.apb.read(14'(reg_addr("WARN_LEVEL")), value, slverr, -1, r + RESET_CYCLES - 1);
    if (env.apb.last_tick != r + RESET_CYCLES)
      error($sformatf("access phase in tick %0d, not in cycle 0", env.apb.last_tick));
    if (!slverr) error("access phase in cycle 0 did not answer PSLVERR");
    if (!write_access) check_eq("read data of the refused read", value, 0);
    expect_reg("after the refused access", "WARN_CTRL", 0, 0);
    expect_reg("after the refused access", "WARN_LEVEL", 0, reset_value("WARN_LEVEL"));
  endtask

  // Warnings enabled in cycle 1 trip on sample 1, the earliest that can
  task enable_in_cycle_zero();
    longint unsigned r;
    longint unsigned c0;
    logic [13:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    longint unsigned setups[$];
    bit slverr;
    note("enable set up in cycle 0 and a rise on sample 1");
    rate_at(env.tick + 2, STEP_CLUSTER, 3);
    env.wait_cycles(10);
    r = env.tick + 10;
    env.reset_at(r, RESET_CYCLES);
    c0 = r + RESET_CYCLES;

    // Reset shifts: a step from 12 to 60 gives a rise of 10.5 on its first sample
    pulse(c0 + 1, STEP_CLUSTER, 15, 4, 3);
    expect_all(c0 + 1 + PORT_DELAY - 1, 0, 0);
    expect_all(c0 + 1 + PORT_DELAY, 2);
    env.apb.write(14'(reg_addr("WARN_CTRL")), 1, slverr, 4'hf, -1, c0);
    if (slverr) error("WARN_CTRL write set up in cycle 0 answered PSLVERR");
    addrs = '{14'(reg_addr("WARN_TRIPPED")), 14'(reg_addr("WARN_TRIPPED")),
              14'(reg_addr("WARN_COUNT", STEP_CLUSTER))};
    env.apb.read_list(addrs, c0 + 3, values, errors, setups);
    check_eq("WARN_TRIPPED set up in cycle 3", values[0], 0);
    check_eq("WARN_TRIPPED set up in cycle 5", values[1], 32'h1 << STEP_CLUSTER);
    check_eq("WARN_COUNT set up in cycle 7", values[2], 1);
    foreach (errors[i]) if (errors[i]) error($sformatf("read %0d of the list answered PSLVERR", i));
    settle();
  endtask

  virtual task run();
    env.wait_cycles(20);
    reset_mid_warning();
    access_in_cycle_zero(1);
    access_in_cycle_zero(0);
    enable_in_cycle_zero();
    check_count(12);
  endtask

endclass
