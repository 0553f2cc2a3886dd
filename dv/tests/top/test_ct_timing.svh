// Limiter counts and register timing
class test_ct_timing extends test_strobe_base;

  localparam int RAIL = 1;
  localparam int LIMIT = 2000;
  localparam int LEVEL = 5;
  localparam int DWELL = 8;
  localparam int CLUSTER = 9;
  localparam int SPACING = 60;

  longint unsigned t;

  task sample(longint unsigned at_tick, int value);
    env.adc.sample_at(at_tick, RAIL, value);
  endtask

  // Read one register in two setup cycles two apart and compare both values
  task straddle(string name, int element, longint unsigned setup, logic [31:0] first,
                logic [31:0] second, logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] values[$];
    longint unsigned setups[$];
    env.apb.burst_read(14'(reg_addr(name, element)), 2, setup, values, setups);
    foreach (values[i]) begin
      logic [31:0] want;
      want = i == 0 ? first : second;
      if ((values[i] & mask) !== want)
        error($sformatf("%s[%0d] read with setup in tick %0d: expected 0x%0x, seen 0x%0x", name,
                        element, setups[i], want, values[i] & mask));
    end
  endtask

  task expect_hold(string when, logic [31:0] expected);
    logic [31:0] value;
    read("CT_CUR_HOLD", value);
    check_eq($sformatf("CT_CUR_HOLD %s", when), value & 32'hF, expected);
  endtask

  // Wait for the ramp of the rail's group to end
  task settle();
    env.wait_cycles(DWELL * 8 + 20);
    drain_expectations();
    if (group_level(RAIL) != 0) error("the rail's group did not ramp down to 0");
  endtask

  // Drive a thermal code on the cluster in one tick, without waiting for it
  task therm_at(longint unsigned at_tick, int code);
    fork
      begin
        env.wait_tick(at_tick);
        env.vif.therm_valid[CLUSTER] = 1'b1;
        env.vif.therm_code[CLUSTER]  = 10'(code);
      end
    join_none
  endtask

  task current_cases();
    write("CT_CUR_LIMIT", LIMIT, RAIL);
    write("CT_TRIP_COUNT", 3);
    write("CT_RELEASE_COUNT", 2);
    write("CT_CUR_LEVEL", LEVEL);
    write("DRP_RELEASE_DWELL", DWELL);

    // The latest sample reads from the cycle after its sample cycle
    note("CT_CUR_LATEST from the cycle after the sample");
    t = env.tick + 20;
    sample(t, 1500);
    straddle("CT_CUR_LATEST", RAIL, t - 1, 0, 1500);
    t = env.tick + 20;
    sample(t, 1600);
    straddle("CT_CUR_LATEST", RAIL, t, 1500, 1600);

    // A trip count of 0 trips on one over sample, and the hold reads from the next cycle
    note("trip count 0 is taken as 1");
    write("CT_TRIP_COUNT", 0);
    t = env.tick + 20;
    sample(t, 2500);
    env.expect_thr(t + 3, RAIL, 0, 0);
    env.expect_thr(t + 4, RAIL, LEVEL);
    straddle("CT_CUR_HOLD", 0, t - 1, 0, 1 << RAIL, 32'hF);

    // A release count of 0 releases on one sample at the limit, which is not over
    note("release count 0 is taken as 1, a sample equal to the limit is not over");
    write("CT_RELEASE_COUNT", 0);
    t = env.tick + 20;
    sample(t, LIMIT);
    straddle("CT_CUR_HOLD", 0, t, 1 << RAIL, 0, 32'hF);
    settle();

    // A sample equal to the limit never trips
    t = env.tick + 20;
    sample(t, LIMIT);
    env.expect_thr(t + 4, RAIL, 0, 0);
    env.expect_thr(t + 20, RAIL, 0, 0);
    env.wait_tick(t + 24);
    expect_hold("after a sample equal to the limit", 0);

    // The second trip pins the rise of the hold from the other side
    t = env.tick + 20;
    sample(t, LIMIT + 1);
    env.expect_thr(t + 4, RAIL, LEVEL);
    straddle("CT_CUR_HOLD", 0, t, 0, 1 << RAIL, 32'hF);
    t = env.tick + 20;
    sample(t, 100);
    straddle("CT_CUR_HOLD", 0, t - 1, 1 << RAIL, 0, 32'hF);
    settle();

    // A trip count lowered below the count already reached trips on the next over sample
    note("trip count lowered from 5 to 2 after three over samples");
    write("CT_TRIP_COUNT", 5);
    t = env.tick + 20;
    for (int i = 0; i < 3; i++) sample(t + longint'(SPACING * i), 3000);
    env.wait_tick(t + 2 * SPACING + 10);
    expect_hold("after three of five over samples", 0);
    write("CT_TRIP_COUNT", 2);
    t = env.tick + 20;
    sample(t, 3000);
    env.expect_thr(t + 3, RAIL, 0, 0);
    env.expect_thr(t + 4, RAIL, LEVEL);
    env.wait_tick(t + 10);
    expect_hold("after the fourth over sample", 1 << RAIL);

    // An over sample during the hold restarts the count of under samples
    note("release count 3 with an over sample after two under samples");
    write("CT_RELEASE_COUNT", 3);
    t = env.tick + 20;
    sample(t, 1000);
    sample(t + SPACING, 1000);
    sample(t + 2 * SPACING, 2600);
    sample(t + 3 * SPACING, 1000);
    sample(t + 4 * SPACING, 1000);
    env.expect_thr(t + 4 * SPACING + 10, RAIL, LEVEL, 0);
    env.wait_tick(t + 4 * SPACING + 10);
    expect_hold("after two under samples that follow an over sample", 1 << RAIL);
    t = t + 5 * SPACING;
    sample(t, 1000);
    straddle("CT_CUR_HOLD", 0, t, 1 << RAIL, 0, 32'hF);
    settle();

    // A current trip at level 0 sets the hold and raises nothing
    note("current trip with CT_CUR_LEVEL 0");
    write("CT_CUR_LEVEL", 0);
    write("CT_TRIP_COUNT", 1);
    t = env.tick + 20;
    sample(t, 3000);
    for (int i = 1; i <= 40; i += 3) env.expect_thr(t + longint'(i), RAIL, 0, 0);
    env.wait_tick(t + 10);
    expect_hold("after a trip at level 0", 1 << RAIL);
    drain_expectations();
    t = env.tick + 20;
    sample(t, 1000);
    sample(t + SPACING, 1000);
    sample(t + 2 * SPACING, 1000);
    env.wait_tick(t + 2 * SPACING + 10);
    expect_hold("at the end", 0);
  endtask

  task thermal_cases();
    logic [31:0] value;

    // The latest code reads from the cycle after its sample
    note("CT_THERM_LATEST from the cycle after the sample");
    t = env.tick + 20;
    therm_at(t, 500);
    straddle("CT_THERM_LATEST", CLUSTER, t - 1, 0, 500);
    t = env.tick + 20;
    therm_at(t, 600);
    straddle("CT_THERM_LATEST", CLUSTER, t, 500, 600);

    // A limit write moves the over flag from the cycle after it completes, and equal is not over
    note("CT_THERM_LIMIT writes read back through CT_THERM_OVER in the next cycle");
    write_read("CT_THERM_LIMIT", CLUSTER, 600, 4'hF, env.tick + 3, "CT_THERM_OVER", 0, value);
    check_eq("CT_THERM_OVER in the cycle after a limit equal to the code", value, 0);
    write_read("CT_THERM_LIMIT", CLUSTER, 599, 4'hF, env.tick + 3, "CT_THERM_OVER", 0, value);
    check_eq("CT_THERM_OVER in the cycle after a limit one below the code", value, 1 << CLUSTER);
    write_read("CT_THERM_LIMIT", CLUSTER, 32'h3FF, 4'hF, env.tick + 3, "CT_THERM_OVER", 0, value);
    check_eq("CT_THERM_OVER in the cycle after the limit went back up", value, 0);
    write("CT_THERM_LIMIT", 599, CLUSTER);

    // A new code moves the over flag from the cycle after its sample
    note("CT_THERM_OVER from the cycle after a new code");
    t = env.tick + 20;
    therm_at(t, 550);
    straddle("CT_THERM_OVER", 0, t - 1, 1 << CLUSTER, 0);
    t = env.tick + 20;
    therm_at(t, 650);
    straddle("CT_THERM_OVER", 0, t, 0, 1 << CLUSTER);
  endtask

  virtual task run();
    env.wait_cycles(20);
    current_cases();
    thermal_cases();
    note($sformatf("%0d throttle expectations checked", env.thr_checked));
  endtask

endclass
