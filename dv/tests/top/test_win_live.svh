// Window registers read around their boundaries
class test_win_live extends lat_test_base;

  localparam int EPOCH = 1024;
  localparam int SHORT_LEN_NEW = 2;

  int reads_checked;

  virtual function void configure();
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  // Low word expected in a setup cycle near the boundary T, after the previous boundary
  function longint unsigned expected(bit next, longint unsigned cycle, longint unsigned previous,
                                     longint unsigned boundary, longint unsigned following);
    if (next) return cycle <= boundary + 2 ? boundary : following;
    return cycle <= boundary ? previous : boundary;
  endfunction

  // Three reads two cycles apart from a setup cycle
  task check_reads(string name, longint unsigned first, longint unsigned previous,
                   longint unsigned boundary, longint unsigned following);
    logic [31:0] values[$];
    longint unsigned setups[$];
    longint unsigned cycle;
    longint unsigned want;
    bit next;
    next = name.substr(name.len() - 7, name.len() - 4) == "NEXT";
    env.apb.burst_read(14'(reg_addr(name)), 3, tick_of(first), values, setups);
    foreach (values[i]) begin
      cycle = setups[i] - env.reset_release_tick;
      want = expected(next, cycle, previous, boundary, following);
      reads_checked++;
      if (values[i] !== 32'(want))
        error($sformatf("%s read with setup in cycle %0d (boundary %0d): expected %0d, seen %0d",
                        name, cycle, boundary, want, values[i]));
    end
  endtask

  virtual task run();
    longint unsigned short_len;
    longint unsigned long_len;
    longint unsigned b1;
    longint unsigned b2;
    longint unsigned b3;
    longint unsigned b4;
    longint unsigned long1;
    longint unsigned long2;
    short_len = longint'(reset_value("WIN_SHORT_LEN")) * EPOCH;
    long_len  = longint'(reset_value("WIN_LONG_LEN")) * EPOCH;
    b1 = short_len;
    b2 = 2 * short_len;
    b3 = b2 + SHORT_LEN_NEW * EPOCH;
    b4 = b3 + SHORT_LEN_NEW * EPOCH;
    long1 = long_len;
    long2 = 2 * long_len;
    note($sformatf("short boundaries %0d, %0d, %0d and %0d, long boundaries %0d and %0d", b1, b2,
                   b3, b4, long1, long2));

    // The next boundary still reads T in T + 1 and T + 2, and moves in T + 3
    check_reads("WIN_SHORT_NEXT_LO", b1 - 1, 0, b1, b2);

    // A short length committed before the boundary sets the distance to the next one
    write("WIN_SHORT_LEN", SHORT_LEN_NEW);
    write("LIM_COMMIT", 1);
    check_reads("WIN_SHORT_NEXT_LO", b2, b1, b2, b3);

    // The last boundary reads T from T + 1
    check_reads("WIN_SHORT_LAST_LO", b3 - 1, b2, b3, b4);
    check_reads("WIN_SHORT_LAST_LO", b4, b3, b4, b4 + SHORT_LEN_NEW * EPOCH);

    // The long window follows the same steps
    check_reads("WIN_LONG_NEXT_LO", long1 - 1, 0, long1, long2);
    check_reads("WIN_LONG_LAST_LO", long2, long1, long2, long2 + long_len);
    check_reads("WIN_LONG_NEXT_LO", long2 + long_len, long2, long2 + long_len, long2 + 2 * long_len);
    note($sformatf("%0d window reads checked", reads_checked));
  endtask

endclass
