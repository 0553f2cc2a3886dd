// Reset releases every lock
class test_lock_reset extends test_lock_base;

  virtual task run();
    longint unsigned cycle_zero;
    logic [31:0] value;
    bit slverr;
    string names[$];

    // Write a locked group in cycle 0
    note("write in cycle 0 after a reset with every bit set");
    write("LOCK", 32'h7F);
    cycle_zero = env.tick + 10 + 4;
    env.reset_at(env.tick + 10, 4);
    env.apb.write(14'(reg_addr("DRP_RELEASE_DWELL")), 40, slverr, 4'hF, -1, cycle_zero);
    check_eq("PSLVERR of a DRP write in cycle 0", slverr, 0);
    check_eq("reset release tick", env.reset_release_tick, cycle_zero);
    expect_reg("DRP_RELEASE_DWELL", 40);
    expect_reg("LOCK", 0);

    // Read LOCK in cycle 0
    note("LOCK read in cycle 0");
    write("LOCK", 32'h7F);
    cycle_zero = env.tick + 10 + 2;
    env.reset_at(env.tick + 10, 2);
    env.apb.read(14'(reg_addr("LOCK")), value, slverr, -1, cycle_zero);
    check_eq("PSLVERR of a LOCK read in cycle 0", slverr, 0);
    check_eq("LOCK in cycle 0", value, 0);

    // A LOCK write in the last reset cycle is refused, so the group stays open
    note("LOCK write with its setup phase in reset");
    cycle_zero = env.tick + 10 + 3;
    env.reset_at(env.tick + 10, 3);
    env.apb.write(14'(reg_addr("LOCK")), 32'h7F, slverr, 4'hF, -1, cycle_zero - 1);
    check_eq("PSLVERR of a LOCK write set up in reset", slverr, 1);
    expect_reg("LOCK", 0);

    // Every group open again
    wait_dvfs_idle(100);
    for (int group = 0; group < NGROUPS; group++) check_group_open(group);
    write("LIM_COMMIT", 1);
  endtask

endclass
