// Warning settings written while warnings hold
class test_warn_settings_writes extends test_warn_base;

  localparam int DWELL = 20;
  localparam int HIGH = 12;

  function logic [31:0] avg_word(int fast, int slow);
    return 32'(slow) << 16 | 32'(fast);
  endfunction

  // Averages read with the setup phase in y, after a step from base to high at s and a shift write at w
  function logic [31:0] expected_avg(longint unsigned y, longint unsigned s, longint unsigned w,
                                     int old_fast, int old_slow, int new_fast, int new_slow);
    int fast;
    int slow;
    fast = 256 * 4 * BASE_RATE;
    slow = fast;
    for (longint unsigned x = s; x + 2 <= y; x++) begin
      if (x + 1 <= w) begin
        fast = avg_next(fast, 4 * 15, old_fast);
        slow = avg_next(slow, 4 * 15, slow_shift_of(old_fast, old_slow));
      end else begin
        fast = avg_next(fast, 4 * 15, new_fast);
        slow = avg_next(slow, 4 * 15, slow_shift_of(new_fast, new_slow));
      end
    end
    return avg_word(fast, slow);
  endfunction

  // Shifts written during a step apply from the next update and keep both averages
  task shift_write();
    localparam int CLUSTER = 5;
    longint unsigned s;
    longint unsigned w;
    logic [13:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    longint unsigned setups[$];
    logic [31:0] expected;
    note("WARN_SHIFT written to fast 3 and slow 2 during a step from the reset shifts");
    s = env.tick + 10;
    w = s + 7;
    rate_at(s, CLUSTER, 15);
    repeat (2) addrs.push_back(14'(reg_addr("WARN_AVG", CLUSTER)));
    env.apb.read_list(addrs, s + 1, values, errors, setups);
    foreach (values[i])
      check_eq($sformatf("averages set up in tick %0d", setups[i]), values[i],
               expected_avg(setups[i], s, w, 2, 5, 2, 5));
    write("WARN_SHIFT", 32'h23, 0, 0, w - 1);
    addrs = {};
    repeat (2) addrs.push_back(14'(reg_addr("WARN_AVG", CLUSTER)));
    env.apb.read_list(addrs, w + 2, values, errors, setups);
    foreach (values[i]) begin
      expected = expected_avg(setups[i], s, w, 2, 5, 3, 2);
      check_eq($sformatf("averages set up in tick %0d", setups[i]), values[i], expected);
      if (expected == expected_avg(setups[i], s, w, 2, 5, 2, 5))
        error("shift write makes no difference to the averages read, the check is void");
    end
    rate_at(env.tick + 2, CLUSTER, BASE_RATE);
    warn_shift(0, 4);
    env.wait_cycles(600);
  endtask

  // Level raised while the flag holds lifts the floor at once, lowered lets the ramp go to it
  task level_writes();
    localparam int CLUSTER = 2;
    longint unsigned t;
    longint unsigned first_write;
    longint unsigned second_write;
    note("WARN_LEVEL 2 to 5 and 5 to 3 while a flag holds");
    write("WARN_HOLD", 400);
    t = env.tick + 10;
    first_write = t + 30;
    second_write = t + 60;
    pulse(t, CLUSTER, HIGH, 4);
    expect_all(t + PORT_DELAY, 2);
    expect_all(first_write + 4, 2, 0);
    expect_all(first_write + 5, 5);
    expect_ramp('1, second_write + 1, DWELL, 5, 3);
    expect_all(second_write + 1 + 3 * DWELL + 3, 3, 0);
    expect_ramp('1, t + 400 + 4, DWELL, 3, 0);
    write("WARN_LEVEL", 5, 0, 0, first_write - 1);
    write("WARN_LEVEL", 3, 0, 0, second_write - 1);
    env.wait_tick(t + 400 + 3 * DWELL + 20);
    drain_expectations();
    write("WARN_LEVEL", 2);
    settle();
  endtask

  // Scope to 1 releases the other groups from the next cycle, back to 0 raises them
  task scope_writes();
    localparam int CLUSTER = 6;
    longint unsigned t;
    longint unsigned first_write;
    longint unsigned second_write;
    logic [NGROUP-1:0] own;
    note("WARN_SCOPE 0 to 1 and back while a flag holds");
    write("WARN_HOLD", 300);
    own = NGROUP'(1) << (CLUSTER / 4);
    t = env.tick + 10;
    first_write = t + 30;
    second_write = t + 100;
    pulse(t, CLUSTER, HIGH, 4);
    expect_all(t + PORT_DELAY, 2);
    expect_ramp(~own, first_write + 1, DWELL, 2, 0);
    expect_groups(first_write + 1 + 2 * DWELL + 10, own, 2, 0);
    expect_groups(second_write + 4, ~own, 0, 0);
    expect_groups(second_write + 5, ~own, 2);
    expect_groups(second_write + 5, own, 2, 0);
    expect_ramp('1, t + 300 + 4, DWELL, 2, 0);
    write("WARN_SCOPE", 1, 0, 0, first_write - 1);
    write("WARN_SCOPE", 0, 0, 0, second_write - 1);
    env.wait_tick(t + 300 + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A hold written while the count runs leaves the count, and loads at the next trip
  task hold_write();
    localparam int CLUSTER = 9;
    longint unsigned t;
    note("WARN_HOLD 150 to 10 while the hold count runs");
    write("WARN_HOLD", 150);
    t = env.tick + 10;
    pulse(t, CLUSTER, HIGH, 3);
    expect_all(t + PORT_DELAY, 2);
    expect_all(t + 60, 2, 0);
    expect_all(t + 150 + 4 + DWELL + 2, 2, 0);
    expect_ramp('1, t + 150 + 4, DWELL, 2, 0);
    write("WARN_HOLD", 10, 0, 0, t + 19);
    env.wait_tick(t + 150 + 2 * DWELL + 20);
    drain_expectations();
    settle();
    t = env.tick + 10;
    pulse(t, CLUSTER, HIGH, 3);
    expect_all(t + PORT_DELAY, 2);
    expect_ramp('1, t + 10 + 4, DWELL, 2, 0);
    env.wait_tick(t + 10 + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A blank written while the count runs leaves the count, and loads at the next decrease
  task blank_write();
    localparam int CLUSTER = 9;
    localparam int OLD_BLANK = 40;
    localparam int NEW_BLANK = 5;
    localparam int HOLD = 10;
    longint unsigned t;
    longint unsigned u;
    longint unsigned s;
    note("WARN_BLANK 40 to 5 while the blanking count runs");
    write("WARN_LEVEL", 1);
    write("WARN_HOLD", HOLD);
    write("WARN_BLANK", OLD_BLANK);
    t = env.tick + 10;
    pulse(t, CLUSTER, HIGH, 3);
    expect_all(t + PORT_DELAY, 1);
    u = t + HOLD + 4 + DWELL;
    expect_all(u + 3, 0);

    // The decision in u + 40 is still blanked, so the rise trips one sample late
    s = u + OLD_BLANK - 2;
    pulse(s, CLUSTER, HIGH, 3);
    expect_all(s + PORT_DELAY, 0, 0);
    expect_all(s + PORT_DELAY + 1, 1);
    write("WARN_BLANK", NEW_BLANK, 0, 0, u + 4);

    // The next decrease loads the new count
    u = s + 1 + HOLD + 4 + DWELL;
    expect_all(u + 3, 0);
    s = u + NEW_BLANK - 2;
    pulse(s, CLUSTER, HIGH, 3);
    expect_all(s + PORT_DELAY, 0, 0);
    expect_all(s + PORT_DELAY + 1, 1);
    expect_ramp('1, s + 1 + HOLD + 4, DWELL, 1, 0);
    env.wait_tick(s + HOLD + DWELL + 30);
    drain_expectations();
    write("WARN_LEVEL", 2);
    write("WARN_BLANK", 0);
    settle();
  endtask

  // A window written while the count runs leaves the count, and loads at the next trip
  task window_write();
    localparam int CLUSTER = 12;
    longint unsigned t;
    int shallow;
    note("WARN_WINDOW 100 to 10 while the window count runs");
    shallow = code_for_level(CLUSTER, 1);
    write("WARN_LEVEL", 0);
    write("WARN_HOLD", 10);
    write("WARN_WINDOW", 100);
    t = env.tick + 10;
    pulse(t, CLUSTER, HIGH, 3);
    crossing(t + 50, CLUSTER, shallow, t + 51);
    write("WARN_WINDOW", 10, 0, 0, t + 4);
    expect_pair_at("crossing 50 samples after the trip", "WARN_HIT", CLUSTER, t + 50 + 3, 0, 1);
    settle();
    t = env.tick + 10;
    pulse(t, CLUSTER, HIGH, 3);
    crossing(t + 20, CLUSTER, shallow, t + 21);
    expect_pair_at("crossing 20 samples after the trip", "DRP_UNWARNED", CLUSTER, t + 20 + 3, 0, 1);
    settle();
    expect_reg("after both windows", "WARN_HIT", CLUSTER, 1);
    expect_reg("after both windows", "WARN_COUNT", CLUSTER, 2);
    write("WARN_LEVEL", 2);
  endtask

  // Enable off drops the flag like a rise code of 0, and enable on trips on a rise that lasts
  task enable_writes();
    localparam int CLUSTER = 14;
    longint unsigned t;
    longint unsigned w;
    longint unsigned s;
    note("WARN_CTRL.ENABLE off while a flag holds, then on during a rise");
    write("WARN_HOLD", 100);
    t = env.tick + 10;
    w = t + 40;
    pulse(t, CLUSTER, HIGH, 4);
    expect_all(t + PORT_DELAY, 2);
    expect_all(w + 2 + DWELL + 2, 2, 0);
    expect_ramp('1, w + 2, DWELL, 2, 0);
    expect_read_at("flag before the write", "WARN_TRIPPED", 0, w - 4, 32'h1 << CLUSTER);
    write("WARN_CTRL", 0, 0, 0, w - 1);
    expect_read_at("flag after the write", "WARN_TRIPPED", 0, w + 2, 0);
    s = w + 100;
    w = s + 6;
    rate_at(s, CLUSTER, HIGH);
    rate_at(s + 20, CLUSTER, BASE_RATE);
    expect_all(s + PORT_DELAY, 0, 0);
    expect_all(s + PORT_DELAY + 1, 0, 0);
    expect_all(w + 5, 0, 0);
    expect_all(w + 6, 2);
    expect_ramp('1, w + 1 + 100 + 2, DWELL, 2, 0);
    write("WARN_CTRL", 1, 0, 0, w - 1);
    env.wait_tick(w + 100 + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A re-arm code raised while the flag waits on it re-arms from the next cycle
  task rearm_write();
    localparam int CLUSTER = 15;
    localparam int HOLD = 10;
    longint unsigned t;
    longint unsigned w;
    int fast;
    int slow;
    int rise[$];
    note("WARN_THRESH re-arm code 1 to 8 while the flag waits");
    write("WARN_HOLD", HOLD);
    warn_thresh(CLUSTER, 8, 1);
    t = env.tick + 10;
    w = t + 22;

    // The cluster is untouched since reset, so its averages start exactly at the base rate
    fast = 256 * 4 * BASE_RATE;
    slow = fast;
    for (int i = 0; i < 22; i++) begin
      fast = avg_next(fast, 4 * HIGH, 0);
      slow = avg_next(slow, 4 * HIGH, 4);
      rise.push_back(fast - slow);
    end
    if (rise[20] < 256 || rise[21] >= 256 * 8 || rise[0] < 256 * 8)
      error($sformatf("re-arm premise does not hold: rises %0d, %0d, %0d", rise[0], rise[20],
                      rise[21]));
    rate_at(t, CLUSTER, HIGH);
    expect_all(t + PORT_DELAY, 2);
    expect_all(w + 2 + DWELL + 2, 2, 0);
    expect_ramp('1, w + 2, DWELL, 2, 0);
    warn_thresh(CLUSTER, 8, 8, 0, w - 1);
    env.wait_tick(w + 2 * DWELL + 20);
    drain_expectations();
    rate_at(env.tick + 2, CLUSTER, BASE_RATE);
    warn_thresh(CLUSTER, 8, 4);
    settle();
  endtask

  virtual task run();
    env.wait_cycles(20);
    shift_write();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_BLANK", 0);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    level_writes();
    scope_writes();
    hold_write();
    blank_write();
    window_write();
    enable_writes();
    rearm_write();
    check_count(150);
  endtask

endclass
