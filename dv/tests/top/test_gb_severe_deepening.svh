// A droop that deepens past GB_SEVERE after its crossing
class test_gb_severe_deepening extends test_gb_base;

  localparam int TRIP = 45;
  localparam int REARM = 47;
  localparam int HOLD = 4;
  localparam int DEEPENS = 9;
  localparam int STOPS = 10;

  // Severity depths 5 to 15, so 45, 43 and 41 are severity 1, 37 is 3, 33 is 5 and 30 is 7
  int depths[6] = '{5, 7, 9, 11, 13, 15};

  // Codes of the droop from its crossing, each held for HOLD samples
  function void droop(longint unsigned first_sample, int cluster, int codes[$]);
    foreach (codes[i])
      env.detector.force_at(first_sample + longint'(HOLD * i), cluster, codes[i]);
    env.detector.force_at(first_sample + longint'(HOLD * codes.size()), cluster, NOMINAL_CODE);
  endfunction

  virtual task run();
    longint unsigned b;
    longint unsigned s;
    env.wait_cycles(10);
    for (int j = 0; j < 6; j++) write("DRP_SEV_DEPTH", 32'(depths[j]), j);
    thresh(DEEPENS, TRIP, REARM);
    thresh(STOPS, TRIP, REARM);
    write_settings(16, 200, 0, 4, 7, 0, 3);
    write("GB_CTRL", 1);

    // The flag follows the code 30 samples, two cycles after each is driven
    b = boundary(1);
    note("codes 45, 43, 41, 37, 33, 30 on one cluster, the same stopping at 33 on another");
    s = b + 200;
    droop(s, DEEPENS, '{45, 43, 41, 37, 33, 30});
    droop(s, STOPS, '{45, 43, 41, 37, 33});
    expect_pair_at("flag at the first severity 7 sample", "GB_SEVERE_FLAGS", 0,
                   s + 5 * HOLD + FRONT_DELAY - 1, 0, 32'h1 << DEEPENS);
    expect_at("one crossing each", s + 100, '{"GB_COUNT", "GB_COUNT", "GB_SEVERE_FLAGS"},
              '{DEEPENS, STOPS, 0}, '{1, 1, 32'h1 << DEEPENS});

    // The next boundary raises the deepened cluster to GB_MAX and leaves the other
    b = boundary(2);
    expected_level[DEEPENS] = 3;
    expect_levels("level after the deepening droop", b, 0, 1);
    expect_at("after the boundary", b + 4, '{"GB_SEVERE_FLAGS", "GB_COUNT", "GB_COUNT", "GB_RAISES"},
              '{0, DEEPENS, STOPS, DEEPENS}, '{0, 0, 1, 1});
    write("GB_CTRL", 0);
    env.wait_cycles(20);
  endtask

endclass
