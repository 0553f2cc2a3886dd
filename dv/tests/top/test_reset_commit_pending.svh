// One-cycle reset right after a shadow write or a commit, with groups pending
class test_reset_commit_pending extends test_reset_write_base;

  localparam int SHORT_BOUNDARY = 4 * EPOCH;
  localparam int LONG_BOUNDARY = 16 * EPOCH;

  string place;

  // Shadowed settings of the three groups
  string names[$] = '{"LIM_FAST_MW", "CAP_KP", "EST_DYN_SCALE", "ALLOC_WEIGHT", "ALLOC_MANUAL", "LIM_SHORT_MW",
                      "AVG_SHORT_SHIFT", "LIM_LONG_MW", "AVG_LONG_SHIFT"};
  int elements[$] = '{0, 0, 0, 5, 0, 0, 0, 0, 0};
  logic [31:0] first[$] = '{150000, 32'h1000, 32'h0100, 64, 1, 170000, 2, 150000, 5};
  logic [31:0] second[$] = '{140000, 32'h0800, 32'h0200, 32, 0, 165000, 3, 145000, 6};

  function void reset_values(ref logic [31:0] expected[$]);
    expected = {};
    foreach (names[i]) expected.push_back(reset_value(names[i], elements[i]));
  endfunction

  task write_all(logic [31:0] values[$]);
    foreach (names[i]) write(names[i], values[i], elements[i]);
  endtask

  // Every shadowed setting and the pending flags, from cycle 0 and after a commit with no writes
  task after_reset(longint unsigned c0);
    logic [31:0] expected[$];
    string list[$];
    int list_elements[$];
    logic [31:0] list_expected[$];
    longint unsigned enable_tick;
    string what;
    what = $sformatf("after reset %0d", resets);
    reset_values(expected);
    list = '{"LIM_PENDING", "WIN_SHORT_NEXT_LO", "WIN_LONG_NEXT_LO"};
    list_elements = '{0, 0, 0};
    list_expected = '{0, 32'h1000, 32'h4000};
    foreach (names[i]) begin
      list.push_back(names[i]);
      list_elements.push_back(elements[i]);
      list_expected.push_back(expected[i]);
    end
    expect_at({what, ", from cycle 0"}, c0, list, list_elements, list_expected);
    if (env.reset_release_tick != c0)
      error($sformatf("reset released in tick %0d, planned for %0d", env.reset_release_tick, c0));
    expect_dvfs_reset(what);

    // A commit with no write applies the reset shadows at every boundary
    write("LIM_COMMIT", 1);
    expect_reg(what, "LIM_PENDING", 0, 7);
    env.wait_tick(tick_of(GAP + 10));
    write_now("DVFS_CTRL", 1, enable_tick);
    expect_boot(what, enable_tick + 2);
    env.wait_tick(tick_of(LONG_BOUNDARY + 8));
    expect_reg(what, "LIM_PENDING", 0, 0);
    expect_at({what, ", after the long boundary"}, env.tick + 2, names, elements, expected);
    write("DVFS_CTRL", 0);
    env.wait_cycles(50);
  endtask

  virtual task run();
    longint unsigned enable_tick;
    longint unsigned access_tick;
    longint unsigned c0;
    if (!$value$plusargs("PLACE=%s", place)) place = "commit";
    note($sformatf("reset placed %s", place));

    // First set applied at every boundary, with the sequencer on
    env.wait_tick(tick_of(310));
    write_now("DVFS_CTRL", 1, enable_tick);
    write_all(first);
    write("LIM_COMMIT", 1);
    expect_boot("before the reset", enable_tick + 2);
    env.wait_tick(tick_of(LONG_BOUNDARY + 8));
    expect_reg("first set", "LIM_PENDING", 0, 0);
    expect_at("first set", env.tick + 2, names, elements, first);

    // Second set written and committed
    write_all(second);
    access_tick = env.tick + 4;
    case (place)
      // The commit itself
      "commit": begin
        c0 = reset_in(access_tick + 1, "in the cycle after LIM_COMMIT");
        write_in("LIM_COMMIT", 1, access_tick);
      end

      // A shadow write refused while its group is pending
      "refused": begin
        write("LIM_COMMIT", 1);
        expect_reg("second set", "LIM_PENDING", 0, 7);
        access_tick = env.tick + 4;
        c0 = reset_in(access_tick + 1, "in the cycle after a refused LIM_SHORT_MW write");
        write_in("LIM_SHORT_MW", 1, access_tick, 0, 1);
      end

      // A shadow write of the epoch group taken while the short and long groups are pending
      "taken": begin
        write("LIM_COMMIT", 1);
        env.wait_tick(tick_of(LONG_BOUNDARY + EPOCH + 8));
        expect_reg("epoch group applied", "LIM_PENDING", 0, 6);
        expect_reg("epoch group applied", "LIM_FAST_MW", 0, second[0]);
        access_tick = env.tick + 4;
        c0 = reset_in(access_tick + 1, "in the cycle after a taken LIM_FAST_MW write");
        write_in("LIM_FAST_MW", 130000, access_tick);
      end
      default: begin
        error($sformatf("unknown placement %s", place));
        c0 = reset_in(access_tick + 1, "after an unknown placement");
      end
    endcase
    after_reset(c0);
  endtask

endclass
