// Boundary commits of limits and window lengths
class test_commit_window extends lat_test_base;

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  // Read a register every other cycle around a boundary and check where it switches
  task check_switch(string name, longint unsigned boundary, logic [31:0] old_value,
                    logic [31:0] new_value, int offset);
    logic [31:0] values[$];
    longint unsigned setups[$];
    longint unsigned cycle;
    env.apb.burst_read(14'(reg_addr(name)), 7, tick_of(boundary - 6 + longint'(offset)), values,
                       setups);
    foreach (values[i]) begin
      cycle = setups[i] - env.reset_release_tick;
      if (values[i] !== (cycle <= boundary ? old_value : new_value))
        error($sformatf(
              "%s read in cycle %0d (boundary %0d): expected 0x%0x, seen 0x%0x",
              name,
              cycle,
              boundary,
              cycle <= boundary ? old_value : new_value,
              values[i]
              ));
    end
  endtask

  // Read a 64-bit boundary register pair with the low word first
  task read64(string name, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    string word;
    word = {name, "_LO"};
    read(word, low);
    word = {name, "_HI"};
    read(word, high);
    value = {high, low};
  endtask

  task check_window(string window, longint unsigned last, longint unsigned next);
    longint unsigned value;
    string word;
    word = {"WIN_", window, "_LAST"};
    read64(word, value);
    check_eq(word, value, last);
    word = {"WIN_", window, "_NEXT"};
    read64(word, value);
    check_eq(word, value, next);
  endtask

  virtual task run();
    logic [31:0] value;
    longint unsigned boundary;
    longint unsigned following;
    logic [31:0] long_reset;
    logic [31:0] short_reset;
    logic [31:0] fast_reset;

    long_reset  = reset_value("LIM_LONG_MW");
    short_reset = reset_value("LIM_SHORT_MW");
    fast_reset  = reset_value("LIM_FAST_MW");
    check_window("SHORT", 0, 4 * 1024);
    check_window("LONG", 0, 16 * 1024);

    // Zero lengths are refused
    write("WIN_LONG_LEN", 0, 0, 1);
    write("WIN_SHORT_LEN", 0, 0, 1);

    // Commit a long limit, and a shadow write after the commit is refused
    note("LIM_LONG_MW = 250000 and LIM_COMMIT");
    write("LIM_LONG_MW", 250000);
    write("LIM_SHORT_MW", 170000);
    write("LIM_FAST_MW", 190000);
    read("LIM_LONG_MW", value);
    check_eq("LIM_LONG_MW before the commit", value, long_reset);
    write("LIM_COMMIT", 1);
    write("LIM_LONG_MW", 111111, 0, 1);
    write("LIM_SHORT_MW", 111111, 0, 1);
    write("LIM_FAST_MW", 111111, 0, 1);
    read("LIM_PENDING", value);
    check_eq("LIM_PENDING", value, 7);

    // The epoch group applies at the next epoch boundary
    boundary = (env.cycle / 1024 + 1) * 1024;
    check_switch("LIM_FAST_MW", boundary, fast_reset, 190000, 1);

    // The short group applies at cycle 4096, the long group at 16384
    check_switch("LIM_SHORT_MW", 4096, short_reset, 170000, 1);
    check_window("SHORT", 4096, 2 * 4096);
    check_switch("LIM_LONG_MW", 16384, long_reset, 250000, 0);
    read("LIM_PENDING", value);
    check_eq("LIM_PENDING after the long boundary", value, 0);
    check_window("LONG", 16384, 32768);

    // A commit completing on the boundary cycle applies at the following boundary
    note("commit completing on the long boundary at cycle 32768");
    write("LIM_LONG_MW", 230000);
    write("WIN_LONG_LEN", 3);
    write("LIM_COMMIT", 1, 0, 0, tick_of(32768 - 1));
    if (env.apb.last_tick != tick_of(32768)) error("commit did not complete on cycle 32768");
    read("LIM_LONG_MW", value);
    check_eq("LIM_LONG_MW after a commit on the boundary", value, 250000);
    check_window("LONG", 32768, 49152);
    boundary = 49152;
    check_switch("LIM_LONG_MW", boundary, 250000, 230000, 1);

    // The committed length moves the next boundary
    following = boundary + 3 * 1024;
    check_window("LONG", boundary, following);
    env.wait_tick(tick_of(following + 4));
    check_window("LONG", following, following + 3 * 1024);
    read("LIM_PENDING", value);
    check_eq("LIM_PENDING at the end", value, 0);
  endtask

endclass
