// Commits next to a window boundary
class test_commit_on_boundary extends lat_test_base;

  localparam int GROUPS = 3;
  localparam int FAST_VALUE = 190001;
  localparam int SHORT_VALUE = 170001;

  longint unsigned commits[$];
  int short_len;
  int long_len;

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  // Boundary period of a group in cycles
  function longint unsigned period(int group);
    case (group)
      0: return 1024;
      1: return longint'(short_len) * 1024;
      default: return longint'(long_len) * 1024;
    endcase
  endfunction

  function longint unsigned next_boundary(int group, longint unsigned cycle);
    return (cycle / period(group) + 1) * period(group);
  endfunction

  // Boundary at which the last commit before a cycle applies, 0 when none is pending
  function longint unsigned apply_cycle(int group, longint unsigned cycle);
    longint unsigned apply = 0;
    foreach (commits[i]) begin
      if (commits[i] >= cycle) break;
      if (apply == 0 || apply < commits[i]) apply = next_boundary(group, commits[i]);
    end
    return apply;
  endfunction

  // LIM_PENDING as the commit rules give it for a read whose setup phase is in a cycle
  function logic [31:0] pending_at(longint unsigned cycle);
    logic [31:0] value = '0;
    for (int g = 0; g < GROUPS; g++) begin
      longint unsigned apply = apply_cycle(g, cycle);
      value[g] = apply != 0 && apply >= cycle;
    end
    return value;
  endfunction

  // Commit with the access phase in a given cycle and record it
  task commit_at(longint unsigned access);
    write("LIM_COMMIT", 1, 0, 0, tick_of(access - 1));
    if (env.apb.last_tick != tick_of(access))
      error($sformatf("LIM_COMMIT meant for cycle %0d completed in cycle %0d", access,
                      env.apb.last_tick - env.reset_release_tick));
    commits.push_back(access);
    note($sformatf("LIM_COMMIT access phase in cycle %0d", access));
  endtask

  task check_pending(string when);
    logic [31:0] value;
    longint unsigned cycle;
    cycle = env.cycle + 1;
    read("LIM_PENDING", value);
    check_eq($sformatf("LIM_PENDING %s (read in cycle %0d)", when, cycle), value,
             pending_at(cycle));
  endtask

  // Read a register every other cycle around the cycle a group applies
  task check_switch(string name, longint unsigned apply, logic [31:0] old_value,
                    logic [31:0] new_value);
    logic [31:0] values[$];
    longint unsigned setups[$];
    longint unsigned first;
    longint unsigned cycle;
    first = apply - 5;
    if (longint'(first) <= longint'(env.cycle) + 1) first = env.cycle + 2;
    env.apb.burst_read(14'(reg_addr(name)), 6, tick_of(first), values, setups);
    foreach (values[i]) begin
      cycle = setups[i] - env.reset_release_tick;
      if (values[i] !== (cycle <= apply ? old_value : new_value))
        error($sformatf(
              "%s read in cycle %0d (applies at %0d): expected %0d, seen %0d",
              name,
              cycle,
              apply,
              cycle <= apply ? old_value : new_value,
              values[i]
              ));
    end
  endtask

  // Load both shadows, run one commit and check where each group applies
  task run_case(string label, longint unsigned boundary, int offset, int step);
    logic [31:0] fast_old;
    logic [31:0] short_old;
    longint unsigned access;
    longint unsigned fast_apply;
    longint unsigned short_apply;

    access = longint'(longint'(boundary) + offset);
    note($sformatf("commit %s the short boundary at cycle %0d", label, boundary));
    read("LIM_FAST_MW", fast_old);
    read("LIM_SHORT_MW", short_old);
    write("LIM_FAST_MW", FAST_VALUE + step);
    write("LIM_SHORT_MW", SHORT_VALUE + step);
    commit_at(access);

    // Take the boundaries from the rule, not from the registers
    fast_apply  = next_boundary(0, access);
    short_apply = next_boundary(1, access);
    note($sformatf("expect the epoch group at cycle %0d and the short group at %0d", fast_apply,
                   short_apply));
    check_pending($sformatf("after the commit %s cycle %0d", label, boundary));

    // Watch both groups switch
    check_switch("LIM_FAST_MW", fast_apply, fast_old, FAST_VALUE + step);
    if (short_apply != fast_apply)
      check_pending($sformatf("between the boundaries of the commit %s", label));
    check_switch("LIM_SHORT_MW", short_apply, short_old, SHORT_VALUE + step);
    env.wait_cycles(8);
    check_pending($sformatf("after the short group of the commit %s applied", label));
  endtask

  virtual task run();
    logic [31:0] value;
    short_len = int'(reset_value("WIN_SHORT_LEN"));
    long_len  = int'(reset_value("WIN_LONG_LEN"));
    check_pending("after reset");

    // Access phase one cycle before, on and one cycle after a short boundary
    run_case("one cycle before", 2 * period(1), -1, 1);
    run_case("on", 3 * period(1), 0, 2);
    run_case("one cycle after", 5 * period(1), 1, 3);

    // A commit on the boundary of a pending group clears it and does not set it again
    note("commit on the short boundary while the short group is pending");
    write("LIM_SHORT_MW", SHORT_VALUE + 4);
    commit_at(8 * period(1) - 100);
    commit_at(8 * period(1));
    env.wait_cycles(4);
    check_pending("after a commit on the boundary of a pending group");
    read("LIM_SHORT_MW", value);
    check_eq("LIM_SHORT_MW after the pending group applied", value, SHORT_VALUE + 4);
    note($sformatf("%0d commits checked", commits.size()));
  endtask

endclass
