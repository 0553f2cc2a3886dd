// Commits one cycle either side of a long boundary
class test_commit_long_boundary extends lat_test_base;

  localparam int EPOCH = 1024;
  localparam int LONG_A = 210001;
  localparam int LONG_B = 220002;

  longint unsigned short_period;
  logic [31:0] long_reset;

  virtual function void configure();
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  task expect_reg(string name, logic [31:0] expected);
    logic [31:0] value;
    read(name, value);
    check_eq($sformatf("%s in cycle %0d", name, env.cycle), value, expected);
  endtask

  // Commit with the access phase in a given cycle
  task commit_at(longint unsigned access);
    write("LIM_COMMIT", 1, 0, 0, tick_of(access - 1));
    if (env.apb.last_tick != tick_of(access))
      error($sformatf("LIM_COMMIT meant for cycle %0d completed in cycle %0d", access,
                      env.apb.last_tick - env.reset_release_tick));
    note($sformatf("LIM_COMMIT access phase in cycle %0d", access));
  endtask

  function longint unsigned next_boundary(longint unsigned period, longint unsigned cycle);
    return (cycle / period + 1) * period;
  endfunction

  task wait_cycle(longint unsigned cycle);
    env.wait_tick(tick_of(cycle));
  endtask

  virtual task run();
    longint unsigned period;
    short_period = longint'(reset_value("WIN_SHORT_LEN")) * EPOCH;
    period = longint'(reset_value("WIN_LONG_LEN")) * EPOCH;
    long_reset = reset_value("LIM_LONG_MW");
    note($sformatf("short window of %0d cycles, long window of %0d", short_period, period));

    // Commit one cycle before the first long boundary, applied on it
    note("commit one cycle before the long boundary");
    write("LIM_LONG_MW", LONG_A);
    expect_reg("LIM_LONG_MW", long_reset);
    expect_reg("LIM_PENDING", 0);
    commit_at(period - 1);
    wait_cycle(period + 10);
    expect_reg("LIM_LONG_MW", LONG_A);
    expect_reg("LIM_PENDING", 0);

    // Commit one cycle after the second long boundary, applied on the third
    note("commit one cycle after the long boundary");
    write("LIM_LONG_MW", LONG_B);
    commit_at(2 * period + 1);
    expect_reg("LIM_PENDING", 7);
    wait_cycle(next_boundary(short_period, 2 * period + 1) + 10);
    expect_reg("LIM_PENDING", 4);
    expect_reg("LIM_LONG_MW", LONG_A);
    wait_cycle(3 * period - 20);
    expect_reg("LIM_LONG_MW", LONG_A);
    wait_cycle(3 * period + 10);
    expect_reg("LIM_LONG_MW", LONG_B);
    expect_reg("LIM_PENDING", 0);
  endtask

endclass
