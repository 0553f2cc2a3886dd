// Warning statistics counters at saturation
class test_warn_counter_saturation extends test_warn_base;

  localparam int CLUSTER = 5;
  localparam int CODE = 20;
  localparam int FULL = 65535;

  // Trips on even samples and hitting crossings on odd ones over 2 * pairs samples, 10 cycles ahead
  // With fast shift 0 and hold 0, a rate of 60 trips and the 0 after it re-arms.
  task trips_and_hits(int pairs, bit with_trips = 1);
    longint unsigned s;
    s = env.tick + 10;
    if (with_trips) toggle(CLUSTER, s, s + 2 * longint'(pairs), 15, 0);
    cross_every_other(CLUSTER, s, s + 2 * longint'(pairs), CODE);
    env.wait_tick(s + 2 * longint'(pairs) + 10);
  endtask

  task expect_three(string what, int count, int hit, int unwarned);
    expect_reg(what, "WARN_COUNT", CLUSTER, count);
    expect_reg(what, "WARN_HIT", CLUSTER, hit);
    expect_reg(what, "DRP_UNWARNED", CLUSTER, unwarned);
  endtask

  // A clear whose access phase is in the cycle of a pulse reads 1, one cycle later 0
  task clear_against_pulse(string reg_name, int pulse_offset, int clear_delay, int expected);
    longint unsigned s;
    bit slverr;
    note($sformatf("%s cleared %0d cycles after its last pulse", reg_name, clear_delay));
    s = env.tick + 10;
    if (reg_name != "DRP_UNWARNED") toggle(CLUSTER, s, s + 6, 15, 0);
    cross_every_other(CLUSTER, s, s + 6, CODE);

    // The last trip is sample s + 4 and the last crossing s + 5, each pulse 4 cycles later
    env.apb.write(14'(reg_addr(reg_name, CLUSTER)), 0, slverr, 4'hf, -1,
                  s + longint'(pulse_offset) + 4 + longint'(clear_delay) - 1);
    if (slverr) error($sformatf("clear of %s answered PSLVERR", reg_name));
    env.wait_cycles(10);
    expect_reg($sformatf("clear %0d cycles after the last pulse", clear_delay), reg_name, CLUSTER,
               expected);
    settle();
  endtask

  virtual task run();
    write("WARN_LEVEL", 0);
    write("WARN_HOLD", 0);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(200);

    note("1000 trips, each followed by a hitting crossing");
    trips_and_hits(1000, 1);
    expect_three("1000 pairs", 1000, 1000, 0);
    settle();

    note("counted up to one below saturation");
    trips_and_hits(FULL - 1 - 1000, 1);
    expect_three("one below saturation", FULL - 1, FULL - 1, 0);
    settle();
    trips_and_hits(1, 1);
    expect_three("saturated", FULL, FULL, 0);
    settle();
    trips_and_hits(5, 1);
    expect_three("held at saturation", FULL, FULL, 0);
    settle();

    note("clears against pulses");
    clear_against_pulse("WARN_COUNT", 4, 0, 1);
    clear_against_pulse("WARN_COUNT", 4, 1, 0);
    clear_against_pulse("WARN_HIT", 5, 0, 1);
    clear_against_pulse("WARN_HIT", 5, 1, 0);
    write("WARN_HIT", 0, CLUSTER);
    expect_reg("clear with no pulse", "WARN_HIT", CLUSTER, 0);
    settle();

    note("window 0: every crossing unwarned, up to saturation");
    write("WARN_WINDOW", 0);
    trips_and_hits(FULL - 1, 0);
    expect_reg("one below saturation", "DRP_UNWARNED", CLUSTER, FULL - 1);
    settle();
    trips_and_hits(1, 0);
    expect_reg("saturated", "DRP_UNWARNED", CLUSTER, FULL);
    settle();
    trips_and_hits(5, 0);
    expect_reg("held at saturation", "DRP_UNWARNED", CLUSTER, FULL);
    settle();
    clear_against_pulse("DRP_UNWARNED", 5, 0, 1);
    clear_against_pulse("DRP_UNWARNED", 5, 1, 0);
    expect_reg("other counters untouched by the window 0 run", "WARN_HIT", CLUSTER, 0);
  endtask

endclass
