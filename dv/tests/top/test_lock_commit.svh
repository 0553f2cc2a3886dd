// Commits and the LIM and CAP lock bits
class test_lock_commit extends test_lock_base;

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  // Next epoch boundary after the current cycle
  function longint unsigned next_epoch();
    return (env.cycle / 1024 + 1) * 1024;
  endfunction

  // Read a register with the setup phase in the boundary cycle and two cycles later
  task check_switch(string name, longint unsigned boundary, logic [31:0] old_value,
                    logic [31:0] new_value);
    logic [31:0] values[$];
    longint unsigned setups[$];
    env.apb.burst_read(14'(reg_addr(name)), 2, tick_of(boundary), values, setups);
    check_eq($sformatf("%s in boundary cycle %0d", name, boundary), values[0], old_value);
    check_eq($sformatf("%s in cycle %0d", name, boundary + 2), values[1], new_value);
  endtask

  virtual task run();
    logic [31:0] value;
    longint unsigned boundary;
    logic [31:0] fast_reset;
    logic [31:0] long_reset;
    logic [31:0] kp_reset;
    logic [31:0] ki_reset;
    fast_reset = reset_value("LIM_FAST_MW");
    long_reset = reset_value("LIM_LONG_MW");
    kp_reset   = reset_value("CAP_KP");
    ki_reset   = reset_value("CAP_KI");

    // Commit, then lock LIM and CAP while all three groups are pending
    note("pending commit lands after its lock is set");
    env.wait_epoch_cycle(100);
    write("LIM_FAST_MW", 190000);
    write("LIM_LONG_MW", 250000);
    write("CAP_KP", 32'h0900);
    write("LIM_COMMIT", 1);
    write("LOCK", 32'h1 << 2 | 32'h1 << 3);
    expect_reg("LIM_PENDING", 7);

    // Later commits and shadow writes are refused
    write("LIM_COMMIT", 1, 0, 1);
    write("LIM_LONG_MW", 170000, 0, 1);
    write("CAP_KP", 32'h0A00, 0, 1);
    expect_reg("LIM_PENDING", 7);

    // The epoch group applies at the next epoch boundary
    boundary = next_epoch();
    check_switch("LIM_FAST_MW", boundary, fast_reset, 190000);
    expect_reg("CAP_KP", 32'h0900);
    expect_reg("LIM_PENDING", 6);

    // The long group applies at the first long boundary
    boundary = 1024 * longint'(reset_value("WIN_LONG_LEN"));
    if (env.cycle + 8 >= boundary) error("long boundary passed before the check");
    check_switch("LIM_LONG_MW", boundary, long_reset, 250000);
    expect_reg("LIM_PENDING", 0);

    // A commit under LOCK.LIM stays refused after the boundaries
    write("LIM_COMMIT", 1, 0, 1);
    expect_reg("LIM_PENDING", 0);

    // A CAP shadow written before its lock applies through an unlocked commit
    note("locked CAP shadow applies through a commit");
    env.reset(4);
    env.wait_epoch_cycle(100);
    write("CAP_KI", 32'h0500);
    write("LOCK", 32'h1 << 3);
    write("CAP_KI", 32'h0600, 0, 1);
    write("LIM_COMMIT", 1);
    boundary = next_epoch();
    check_switch("CAP_KI", boundary, ki_reset, 32'h0500);
    expect_reg("CAP_KP", kp_reset);

    // A lock set in the boundary cycle of a pending group does not stop it
    note("lock written in the boundary cycle");
    env.reset(4);
    env.wait_epoch_cycle(100);
    write("LIM_FAST_MW", 180000);
    write("LIM_COMMIT", 1);
    boundary = next_epoch();
    begin
      bit slverr;
      env.apb.write(14'(reg_addr("LOCK")), 32'h1 << 2, slverr, 4'hf, -1, tick_of(boundary - 1));
      if (slverr) error("LOCK write answered PSLVERR");
    end
    env.wait_cycles(4);
    expect_reg("LIM_FAST_MW", 180000);
    expect_reg("LOCK", 32'h1 << 2);
    write("LIM_FAST_MW", 170000, 0, 1);
  endtask

endclass
