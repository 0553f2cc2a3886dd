// Shift and blanking writes while a warning flag is high
class test_warn_shift_blank_hold extends test_warn_base;

  localparam int DWELL = 20;
  localparam int HIGH = 12;
  localparam int RISE = 8;
  localparam int REARM = 4;
  localparam int DROOP_CLUSTER = 8;

  int fast_at[longint unsigned];
  int slow_at[longint unsigned];
  longint unsigned trip_cycle;

  function logic [31:0] avg_word(longint unsigned tick);
    return 32'(slow_at[tick]) << 16 | 32'(fast_at[tick]);
  endfunction

  // Decision cycle that re-arms a cluster stepped from the base rate to HIGH at sample t and left
  // there, the new shifts in force from cycle new_from, with the averages of W2 kept per tick
  function longint unsigned rearm_decision(longint unsigned t, longint unsigned new_from,
                                           int old_fast, int old_slow, int new_fast,
                                           int new_slow, int hold);
    int fast;
    int slow;
    int diff;
    bit flag;
    int count;
    longint unsigned rearm;
    rearm = 0;
    fast = 256 * 4 * BASE_RATE;
    slow = fast;
    flag = 0;
    count = 0;
    fast_at.delete();
    slow_at.delete();
    for (longint unsigned y = t + 2; y < t + 1000; y++) begin
      // Update in cycle y - 1 from the rate of sample y - 2
      if (y - 1 >= new_from) begin
        fast = avg_next(fast, 4 * HIGH, new_fast);
        slow = avg_next(slow, 4 * HIGH, slow_shift_of(new_fast, new_slow));
      end else begin
        fast = avg_next(fast, 4 * HIGH, old_fast);
        slow = avg_next(slow, 4 * HIGH, slow_shift_of(old_fast, old_slow));
      end
      fast_at[y] = fast;
      slow_at[y] = slow;

      // Decide in cycle y on the averages W2 shows in y
      diff = fast - slow;
      if (!flag) begin
        if (diff >= 256 * RISE) begin
          flag = 1;
          count = hold;
          if (rearm == 0) trip_cycle = y;
        end
      end else if (count == 0 && diff < 256 * REARM) begin
        // Keep the averages after the re-arm for the reads
        if (rearm == 0) rearm = y;
        flag = 0;
        count = 0;
      end else if (count != 0) count--;
    end
    if (rearm == 0) error("the averages never re-arm the cluster");
    return rearm;
  endfunction

  // Shift written in access phase a while the flag of a held step is high
  task shift_case(string what, int cluster, int hold, longint unsigned delay, int new_fast,
                  int new_slow);
    longint unsigned t;
    longint unsigned a;
    longint unsigned rearm;
    longint unsigned early;
    longint unsigned late;
    logic [13:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    longint unsigned setups[$];
    logic [31:0] expected[$];
    note($sformatf("WARN_SHIFT to fast %0d and slow %0d %s", new_fast, new_slow, what));
    write("WARN_HOLD", hold);
    t = env.tick + 10;
    a = t + delay;

    // Expected re-arm, and the two cycles off by one that the check must tell apart
    early = rearm_decision(t, a, 0, 4, new_fast, new_slow, hold);
    late = rearm_decision(t, a + 2, 0, 4, new_fast, new_slow, hold);
    rearm = rearm_decision(t, a + 1, 0, 4, new_fast, new_slow, hold);
    if (trip_cycle != t + 2) error($sformatf("premise: trip decided in %0d, not %0d", trip_cycle, t + 2));
    if (rearm <= a + 1) error("premise: the flag re-arms before the new shift is in force");
    note($sformatf("trip decided in %0d, write in %0d, re-arm decided in %0d", t + 2, a, rearm));
    if (rearm == rearm_decision(t, longint'(1) << 40, 0, 4, 0, 4, hold))
      error("premise: the shift write does not move the re-arm, the check is void");
    void'(rearm_decision(t, a + 1, 0, 4, new_fast, new_slow, hold));
    addrs = '{14'(reg_addr("WARN_AVG", cluster)), 14'(reg_addr("WARN_AVG", cluster)),
              14'(reg_addr("WARN_TRIPPED"))};
    expected = '{avg_word(a + 2), avg_word(a + 4), a + 6 <= rearm ? 32'h1 << cluster : 32'h0};

    // The flag drops in the cycle after the re-arm decision, and the ramp starts there
    rate_at(t, cluster, HIGH);
    expect_all(t + PORT_DELAY - 1, 0, 0);
    expect_all(t + PORT_DELAY, 2);
    expect_all(rearm + 1 + DWELL + 2, 2, 0);
    expect_ramp('1, rearm + 1, DWELL, 2, 0);
    write("WARN_SHIFT", 32'((new_slow & 7) << 4 | (new_fast & 3)), 0, 0, a - 1);
    env.apb.read_list(addrs, a + 2, values, errors, setups);
    foreach (values[i]) begin
      if (errors[i]) error($sformatf("read set up in tick %0d answered PSLVERR", setups[i]));
      check_eq($sformatf("%s: read %0d set up %0d cycles after the write", what, i, setups[i] - a),
               values[i], expected[i]);
    end

    // Averages read after the write are those of the new shift from the cycle after it
    void'(rearm_decision(t, a, 0, 4, new_fast, new_slow, hold));
    if (avg_word(a + 2) == expected[0])
      error("premise: a shift in force one cycle early gives the same averages");
    void'(rearm_decision(t, a + 2, 0, 4, new_fast, new_slow, hold));
    if (avg_word(a + 2) == expected[0])
      error("premise: a shift in force one cycle late gives the same averages");
    note($sformatf("re-arm one cycle early %0d, one cycle late %0d", early, late));
    env.wait_tick(rearm + 2 * DWELL + 20);
    drain_expectations();
    rate_at(env.tick + 2, cluster, BASE_RATE);
    env.wait_cycles(10);
    warn_shift(0, 4);
    settle();
  endtask

  // Blanking written while a flag of another group holds, a droop ramp then loads it twice
  task blank_case(string what, int holder, int cluster, int hold, int slow, bit steady);
    localparam int OLD_BLANK = 10;
    localparam int NEW_BLANK = 40;
    longint unsigned t;
    longint unsigned c;
    longint unsigned r;
    longint unsigned u1;
    longint unsigned u3;
    longint unsigned s;
    logic [NGROUP-1:0] holder_group;
    logic [NGROUP-1:0] droop_group;
    note($sformatf("WARN_BLANK %0d to %0d %s", OLD_BLANK, NEW_BLANK, what));
    holder_group = NGROUP'(1) << (holder / 4);
    droop_group = NGROUP'(1) << (DROOP_CLUSTER / 4);
    if (cluster / 4 != DROOP_CLUSTER / 4) error("premise: the rising cluster is not in the droop group");
    write("WARN_HOLD", hold);
    write("WARN_BLANK", OLD_BLANK);
    warn_shift(0, slow);
    t = env.tick + 10;
    if (steady) rate_at(t, holder, HIGH);
    else pulse(t, holder, HIGH, 4);
    expect_groups(t + PORT_DELAY, holder_group, 2);

    // Crossing of severity 3 in group 2, whose ramp decreases in u1, u1 + DWELL and u3
    c = t + 20;
    crossing(c, DROOP_CLUSTER, code_for_level(DROOP_CLUSTER, 3), c + 1);
    r = c + 3;
    u1 = r + DWELL;
    u3 = r + 3 * DWELL;
    expect_groups(c + DROOP_PORT_DELAY, droop_group, 3);
    expect_ramp(droop_group, r, DWELL, 3, 0);

    // The write completes while the old count runs, the flag of the holder is still high
    expect_groups(u1 + 5, holder_group, 2, 0);
    write("WARN_BLANK", NEW_BLANK, 0, 0, u1 + 4);
    expect_read_at(what, "WARN_TRIPPED", 0, u1 + 8, 32'h1 << holder);

    // The decrease in u3 reloads the count that u1 + DWELL loaded, so u3 + 40 is the last blanked
    s = u3 + NEW_BLANK - 3;
    pulse(s, cluster, HIGH, 6);
    expect_groups(s + PORT_DELAY, droop_group, 0, 0);
    expect_groups(s + PORT_DELAY + 1, droop_group, 0, 0);
    expect_groups(s + PORT_DELAY + 2, droop_group, 2);
    expect_ramp(droop_group, s + 4 + longint'(hold) + 2, DWELL, 2, 0);
    if (!steady) expect_ramp(holder_group, t + longint'(hold) + 4, DWELL, 2, 0);
    env.wait_tick(t + 420);
    drain_expectations();
    if (steady) rate_at(env.tick + 2, holder, BASE_RATE);
    env.wait_cycles(10);
    warn_shift(0, 4);
    settle();
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_BLANK", 0);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    shift_case("while the hold runs", 1, 25, 15, 2, 5);
    shift_case("after the hold ran out", 2, 10, 20, 0, 1);
    write("DRP_SCOPE", 1);
    write("WARN_SCOPE", 1);
    blank_case("while the hold runs", 4, 9, 200, 4, 0);
    blank_case("after the hold ran out", 5, 10, 10, 7, 1);
    check_count(40);
  endtask

endclass
