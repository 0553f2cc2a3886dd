// Resets in mid-period and in the boundary and pulse cycles, with accesses around them
class test_gb_reset_access extends test_gb_base;

  localparam int RESET_CYCLES = 3;
  localparam int RAISED = 0;
  localparam int COUNTED = 1;

  // Raise one cluster at boundary 2 and leave a count on another
  task raise_and_count();
    write_settings(4, 2, 0, 4, 0, 0, 3);
    write("IRQ_ENABLE", 32'h1 << GB_MAX_RAISE);
    write("GB_CTRL", 1);
    crossings_at(boundary(1) + 100, RAISED, 2);
    crossings_at(boundary(1) + 100, COUNTED, 1);
    expected_level[RAISED] = 1;
    expect_at("before the reset", boundary(2) + 10, '{"GB_LEVELS", "GB_COUNT", "GB_RAISES", "GB_PERIOD_LEFT"},
              '{0, COUNTED, RAISED, 0}, '{levels_word(), 1, 1, 3});
  endtask

  // Reads set up in cycle 0 after a reset in mid-period see every reset value
  task reset_mid_period();
    longint unsigned r;
    longint unsigned c0;
    logic [13:0] addrs[$];
    logic [31:0] values[$];
    logic [31:0] expected[$];
    bit errors[$];
    longint unsigned setups[$];
    note("reset in mid-period, reads set up from cycle 0");
    raise_and_count();
    r = boundary(2) + 500;
    env.reset_at(r, RESET_CYCLES);
    c0 = r + RESET_CYCLES;
    addrs = '{14'(reg_addr("GB_LEVELS")), 14'(reg_addr("GB_COUNT", COUNTED)), 14'(reg_addr("GB_PERIOD_LEFT")),
              14'(reg_addr("GB_RAISES", RAISED)), 14'(reg_addr("GB_CTRL")), 14'(reg_addr("GB_PERIOD")),
              14'(reg_addr("GB_HIGH")), 14'(reg_addr("GB_MAX"))};
    expected = '{0, 0, 0, 0, 0, reset_value("GB_PERIOD"), reset_value("GB_HIGH"), 0};
    env.apb.read_list(addrs, c0, values, errors, setups);
    foreach (values[i]) begin
      if (errors[i]) error($sformatf("read of 0x%04x set up in tick %0d answered PSLVERR", addrs[i], setups[i]));
      check_eq($sformatf("read of 0x%04x set up %0d cycles after reset", addrs[i], setups[i] - c0), values[i],
               expected[i]);
    end
    set_all(0);

    // Crossings after the reset count only from the first enabled boundary
    write("GB_CTRL", 1);
    crossings_at(c0 + 200, COUNTED, 3);
    expect_read_at("crossings before the first enabled boundary", "GB_COUNT", COUNTED, c0 + 500, 0);
    crossings_at(boundary(1) + 100, COUNTED, 1);
    expect_read_at("crossing after it", "GB_COUNT", COUNTED, boundary(1) + 300, 1);
    write("GB_CTRL", 0);
  endtask

  // An access phase in cycle 0 answers PSLVERR and changes nothing
  task access_in_cycle_zero(bit write_access);
    longint unsigned r;
    logic [31:0] value;
    bit slverr;
    note($sformatf("%s with its access phase in cycle 0", write_access ? "write" : "read"));
    r = env.tick + 10;
    env.reset_at(r, RESET_CYCLES);
    if (write_access)
      env.apb.write(14'(reg_addr("GB_CTRL")), 1, slverr, 4'hf, -1, r + RESET_CYCLES - 1);
    else env.apb.read(14'(reg_addr("GB_PERIOD")), value, slverr, -1, r + RESET_CYCLES - 1);
    if (env.apb.last_tick != r + RESET_CYCLES)
      error($sformatf("access phase in tick %0d, not in cycle 0", env.apb.last_tick));
    if (!slverr) error("access phase in cycle 0 did not answer PSLVERR");
    if (!write_access) check_eq("read data of the refused read", value, 0);
    expect_reg("after the refused access", "GB_CTRL", 0, 0);

    // A setting written after the reset is used from boundary 1
    if (write_access) begin
      write("GB_MAX", 2);
      expect_read_at("GB_MAX 2 not yet used", "GB_LEVELS", 0, env.tick + 2, 0);
      set_all(2);
      expect_read_at("GB_MAX 2 used at boundary 1", "GB_LEVELS", 0, boundary(1) + 1, levels_word());
      write("GB_MAX", 0);
      set_all(0);
    end
  endtask

  // A reset in the boundary cycle or the pulse cycle after it loses the decision and its pulses
  task reset_at_boundary(int offset);
    longint unsigned b;
    note($sformatf("one-cycle reset in boundary cycle plus %0d of a raise at GB_MAX", offset));
    write_settings(4, 1, 0, 4, 0, 0, 1);
    write("IRQ_ENABLE", 32'h1 << GB_MAX_RAISE);
    write("GB_CTRL", 1);
    crossings_at(boundary(1) + 100, RAISED, 1);
    crossings_at(boundary(2) + 100, RAISED, 1);
    expect_read_at("raised once", "GB_RAISES", RAISED, boundary(2) + 10, 1);
    b = boundary(3);
    env.reset_at(b + longint'(offset), 1);
    env.wait_tick(b + longint'(offset) + 2);
    expect_at("after the reset", env.tick + 2, '{"GB_LEVELS", "GB_RAISES", "GB_COUNT", "GB_CTRL"},
              '{0, RAISED, RAISED, 0}, '{0, 0, 0, 0});
    expect_max_bit("max pulse lost in the reset", env.tick + 2, 0);
    expect_irq("o_irq after the reset", env.tick - 1, 0);
  endtask

  virtual task run();
    env.wait_cycles(10);
    reset_mid_period();
    access_in_cycle_zero(1);
    access_in_cycle_zero(0);
    reset_at_boundary(0);
    reset_at_boundary(1);
  endtask

endclass
