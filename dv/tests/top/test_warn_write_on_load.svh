// Hold, blanking and window writes in the cycle their count loads
class test_warn_write_on_load extends test_warn_base;

  localparam int DWELL = 20;
  localparam int HIGH = 12;

  int hits;
  int unwarned;

  // A hold written in the trip's decision cycle is not loaded, one cycle earlier it is
  task hold_case(bit on_load);
    localparam int CLUSTER = 12;
    localparam int OLD_HOLD = 10;
    localparam int NEW_HOLD = 100;
    longint unsigned t;
    longint unsigned a;
    int loaded;
    note($sformatf("WARN_HOLD %0d to %0d, access phase in the trip's decision cycle%s", OLD_HOLD,
                   NEW_HOLD, on_load ? "" : " minus 1"));
    write("WARN_HOLD", OLD_HOLD);
    t = env.tick + 10;
    a = on_load ? t + 2 : t + 1;
    loaded = on_load ? OLD_HOLD : NEW_HOLD;
    pulse(t, CLUSTER, HIGH, 4);
    expect_all(t + PORT_DELAY, 2);
    expect_all(t + longint'(loaded) + 4 + DWELL + 2, 2, 0);
    expect_ramp('1, t + longint'(loaded) + 4, DWELL, 2, 0);
    write("WARN_HOLD", NEW_HOLD, 0, 0, a - 1);
    env.wait_tick(t + longint'(loaded) + 2 * DWELL + 20);
    drain_expectations();
    settle();
  endtask

  // A blank written in the cycle of a decrease is not loaded, one cycle earlier it is
  task blank_case(bit on_load);
    localparam int TRIP_CLUSTER = 13;
    localparam int CLUSTER = 14;
    localparam int OLD_BLANK = 5;
    localparam int NEW_BLANK = 50;
    localparam int HOLD = 10;
    longint unsigned t;
    longint unsigned u;
    longint unsigned s;
    note($sformatf("WARN_BLANK %0d to %0d, access phase in the decrease cycle%s", OLD_BLANK,
                   NEW_BLANK, on_load ? "" : " minus 1"));
    write("WARN_LEVEL", 1);
    write("WARN_HOLD", HOLD);
    write("WARN_BLANK", OLD_BLANK);
    t = env.tick + 10;
    pulse(t, TRIP_CLUSTER, HIGH, 4);
    expect_all(t + PORT_DELAY, 1);

    // The floor drops from t + 14, and o_level falls from 1 to 0 in u
    u = t + HOLD + 4 + DWELL;
    expect_all(u + 2, 1, 0);
    expect_all(u + 3, 0);
    write("WARN_BLANK", NEW_BLANK, 0, 0, on_load ? u - 1 : u - 2);

    // The rise is decided first in u + 6, after the old count and inside the new one
    s = u + 4;
    pulse(s, CLUSTER, HIGH, 3);
    expect_all(s + PORT_DELAY - 1, 0, 0);
    if (on_load) begin
      expect_all(s + PORT_DELAY, 1);
      expect_ramp('1, s + 2 + HOLD + 2, DWELL, 1, 0);
    end else begin
      expect_all(s + PORT_DELAY, 0, 0);
      expect_all(s + PORT_DELAY + 3, 0, 0);
    end
    env.wait_tick(s + HOLD + 2 * DWELL + 20);
    drain_expectations();
    write("WARN_BLANK", 0);
    write("WARN_LEVEL", 2);
    settle();
  endtask

  // A window written in the statistics cycle of a trip is not loaded, one cycle earlier it is
  task window_case(bit on_load);
    localparam int CLUSTER = 15;
    localparam int OLD_WINDOW = 100;
    localparam int NEW_WINDOW = 10;
    longint unsigned t;
    int shallow;
    note($sformatf("WARN_WINDOW %0d to %0d, access phase in the trip's statistics cycle%s",
                   OLD_WINDOW, NEW_WINDOW, on_load ? "" : " minus 1"));
    shallow = code_for_level(CLUSTER, 1);
    write("WARN_LEVEL", 0);
    write("WARN_HOLD", 10);
    write("WARN_WINDOW", OLD_WINDOW);
    t = env.tick + 10;
    pulse(t, CLUSTER, HIGH, 3);
    crossing(t + 50, CLUSTER, shallow, t + 51);
    write("WARN_WINDOW", NEW_WINDOW, 0, 0, on_load ? t + 2 : t + 1);
    if (on_load) begin
      expect_pair_at("crossing 50 samples after the trip", "WARN_HIT", CLUSTER, t + 50 + 3, hits,
                     hits + 1);
      hits++;
    end else begin
      expect_pair_at("crossing 50 samples after the trip", "DRP_UNWARNED", CLUSTER, t + 50 + 3,
                     unwarned, unwarned + 1);
      unwarned++;
    end
    settle();
    expect_reg("after the window case", "WARN_HIT", CLUSTER, hits);
    expect_reg("after the window case", "DRP_UNWARNED", CLUSTER, unwarned);
    write("WARN_LEVEL", 2);
  endtask

  virtual task run();
    write("DRP_RELEASE_DWELL", DWELL);
    write("WARN_BLANK", 0);
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    env.wait_cycles(20);
    hold_case(1);
    hold_case(0);
    blank_case(1);
    blank_case(0);
    window_case(1);
    window_case(0);
    check_count(60);
  endtask

endclass
