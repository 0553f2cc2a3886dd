// LOCK bits are set-only
class test_lock_write_zero extends test_lock_base;

  virtual task run();
    bit slverr;
    logic [31:0] value;
    logic [31:0] after;
    wait_dvfs_idle(100);

    // Writing 0 leaves a set bit
    note("write 0 to a set lock bit");
    write("LOCK", 32'h1 << 3);
    write("LOCK", 0);
    expect_reg("LOCK", 32'h8);
    write("CAP_KP", 32'h0123, 0, 1);

    // Bits accumulate
    write("LOCK", 32'h1);
    expect_reg("LOCK", 32'h9);
    write("LOCK", 32'h8);
    expect_reg("LOCK", 32'h9);

    // A byte strobe that leaves lane 0 out sets nothing
    env.apb.write(14'(reg_addr("LOCK")), 32'hFFFF_FFFF, slverr, 4'hE);
    check_eq("PSLVERR of a LOCK write without lane 0", slverr, 0);
    expect_reg("LOCK", 32'h9);

    // An unprivileged write is refused and sets nothing
    env.apb.write(14'(reg_addr("LOCK")), 32'h7F, slverr, 4'hF, 0);
    check_eq("PSLVERR of an unprivileged LOCK write", slverr, 1);
    expect_reg("LOCK", 32'h9);

    // Every bit, with unimplemented bits reading zero
    write("LOCK", 32'hFFFF_FFFF);
    expect_reg("LOCK", 32'h7F);
    write("LOCK", 0);
    expect_reg("LOCK", 32'h7F);
    read("DRP_THRESH", value, 3);
    write("DRP_THRESH", value ^ 32'h1, 3, 1);
    read("DRP_THRESH", after, 3);
    check_eq("DRP_THRESH[3] after a locked write", after, value);
  endtask

endclass
