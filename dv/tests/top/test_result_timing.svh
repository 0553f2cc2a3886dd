// Epoch result update cycles
class test_result_timing extends lat_test_base;

  localparam int EPOCH = 1024;
  localparam int EST_CYCLE = 292;
  localparam int AVG_CYCLE = EST_CYCLE + 1;
  localparam int CAP_CYCLE = AVG_CYCLE + 32;
  localparam int LATE_CYCLE = 900;
  localparam int FIRST_EPOCH = 3;

  string names[$];
  int update_cycle[$];
  bit must_change[$];
  logic [31:0] late[string];
  int pairs[string];
  int changed[string];

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
  endfunction

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  // Register, its update cycle, and whether the stimulus must move it
  function void add(string name, int cycle, bit moves);
    names.push_back(name);
    update_cycle.push_back(cycle);
    must_change.push_back(moves);
  endfunction

  // Load the estimator tables, the fast limit and the capping gains
  // The fast limit binds alone, with gains that keep the grant and the integrator off their
  // clamps for the whole run, so the grant, integrator and headroom move with the power.
  task program_settings();
    for (int i = 0; i < 128; i++) write("EST_WEIGHT", 32'(200 + 7 * i), i);
    write("EST_DYN_SCALE", 32'h0400);
    for (int i = 0; i < 128; i++) write("EST_LEAK", 32'(300 + i), i);
    write("EST_LEAK_SCALE", 32'h1000);
    write("LIM_ENABLE", 32'h1);
    write("LIM_FAST_MW", 60000);
    write("CAP_KP", 32'h0800);
    write("CAP_KI", 32'h0040);
    write("LIM_COMMIT", 1);
  endtask

  // Read every result late in an epoch, the value it must hold until the next update
  task read_late(longint unsigned epoch);
    logic [31:0] value;
    env.wait_tick(tick_of(epoch * EPOCH + LATE_CYCLE));
    foreach (names[i]) begin
      read(names[i], value);
      late[names[i]] = value;
    end
  endtask

  // Two reads two cycles apart that straddle the update cycle of one register
  task straddle(longint unsigned epoch, int index, logic [31:0] old_value);
    logic [31:0] values[$];
    longint unsigned setups[$];
    longint unsigned first;
    longint unsigned cycle;
    logic [31:0] new_value;
    first = epoch * EPOCH + longint'(update_cycle[index]) - 1 - (epoch % 2);
    env.apb.burst_read(14'(reg_addr(names[index])), 2, tick_of(first), values, setups);
    read_late(epoch);
    new_value = late[names[index]];
    pairs[names[index]]++;
    if (new_value != old_value) changed[names[index]]++;
    foreach (values[i]) begin
      cycle = setups[i] - env.reset_release_tick;
      if (cycle % EPOCH < longint'(update_cycle[index])) begin
        if (values[i] !== old_value)
          error($sformatf("%s read in epoch cycle %0d of epoch %0d: expected the value 0x%0x of the last epoch, seen 0x%0x",
                          names[index], cycle % EPOCH, epoch, old_value, values[i]));
      end else if (values[i] !== new_value)
        error($sformatf("%s read in epoch cycle %0d of epoch %0d: expected the new value 0x%0x, seen 0x%0x",
                        names[index], cycle % EPOCH, epoch, new_value, values[i]));
    end
  endtask

  virtual task run();
    logic [31:0] value;
    logic [31:0] old_value;
    bit slverr;
    int rounds;
    int index;
    longint unsigned epoch;

    add("EST_TOTAL_MW", EST_CYCLE, 1);
    add("EST_DYN_MW", EST_CYCLE, 1);
    add("EST_LEAK_MW", EST_CYCLE, 0);
    add("AVG_FAST_MW", AVG_CYCLE, 1);
    add("AVG_SHORT_MW", AVG_CYCLE, 1);
    add("AVG_LONG_MW", AVG_CYCLE, 1);
    add("CAP_GRANT_MW", CAP_CYCLE, 1);
    add("CAP_HEADROOM", CAP_CYCLE, 1);
    add("CAP_INTEG_LO", CAP_CYCLE, 1);
    add("CAP_STATUS", CAP_CYCLE, 0);

    note("estimator tables, fast limit and capping gains");
    program_settings();

    // Nothing arrives before epoch cycle 292 of epoch 1
    env.apb.read(14'(reg_addr("EST_TOTAL_MW")), value, slverr, -1, tick_of(EPOCH + EST_CYCLE - 4));
    check_eq("EST_TOTAL_MW in epoch cycle 288 of epoch 1", value, 0);
    env.apb.read(14'(reg_addr("RESULT_STATUS")), value, slverr, -1, tick_of(EPOCH + EST_CYCLE - 1));
    check_eq("RESULT_STATUS in epoch cycle 291 of epoch 1", value, 0);
    env.wait_tick(tick_of(EPOCH + CAP_CYCLE + 4));
    read("RESULT_STATUS", value);
    check_eq("RESULT_STATUS estimator, averager and capping bits after epoch cycle 325 of epoch 1",
             value & 32'h7, 32'h7);

    // Each register in both parities, the activity moved every epoch
    rounds = 2 * names.size();
    read_late(FIRST_EPOCH - 1);
    for (int round = 0; round < rounds; round++) begin
      epoch = FIRST_EPOCH + longint'(round);
      index = round / 2;
      old_value = late[names[index]];
      foreach (env.cores.activity[core]) env.cores.activity[core] = 300 + 170 * int'(epoch % 4);
      note($sformatf("epoch %0d: %s around epoch cycle %0d", epoch, names[index],
                     update_cycle[index]));
      straddle(epoch, index, old_value);
    end

    // A register that never moved did not show its update cycle
    foreach (names[i]) begin
      note($sformatf("%s: %0d of %0d straddles saw a new value", names[i], changed[names[i]],
                     pairs[names[i]]));
      if (must_change[i] && changed[names[i]] < pairs[names[i]])
        error($sformatf("%s did not change in every straddled epoch, so its update cycle is not pinned",
                        names[i]));
    end
  endtask

endclass
