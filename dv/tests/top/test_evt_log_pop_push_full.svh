// Pops and pushes in one cycle at a full log
class test_evt_log_pop_push_full extends test_evt_base;

  longint unsigned stamps[$];
  int clusters[$];

  // Fill the log with 32 single crossings and remember them
  task fill();
    longint unsigned t;
    for (int i = 0; i < 32; i++) begin
      t = env.tick + 4;
      trip_at(t, (7 * i) % NCLUSTER, 20);
      stamps.push_back(timebase(t));
      clusters.push_back((7 * i) % NCLUSTER);
      env.wait_tick(t + 2);
    end
    env.wait_cycles(4);
    expect_reg("DRP_EVENT_COUNT", 32);
  endtask

  // Pop one remembered entry
  task pop_next();
    pop_expect(clusters.pop_front(), 20, stamps.pop_front());
  endtask

  virtual task run();
    longint unsigned t;
    logic [31:0] value;
    int entries;
    evt_start();
    write("DRP_RELEASE_DWELL", 2);
    env.wait_cycles(20);

    // Push into a full log in the cycle of a pop: the pop frees its slot for the next cycle only
    note("one crossing and one pop in the same cycle at a full log");
    fill();
    t = env.tick + 10;
    trip_at(t, 11, 5);
    read_at("DRP_EVENT_LOG", t + 3, value);
    check_eq("pop at a full log", value, 32'h8000_0000 | clusters[0] << 16 | 20);
    void'(clusters.pop_front());
    void'(stamps.pop_front());
    expect_reg("DRP_EVENT_COUNT", 31);
    expect_reg("DRP_EVENT_DROPPED", 1);

    // The freed slot takes one crossing of the next cycle
    note("two crossings one cycle after a pop at a full log");
    t = env.tick + 10;
    trip_at(t, 4, 20);
    trip_at(t, 13, 20);
    read_at("DRP_EVENT_COUNT", t + 3, value);
    check_eq("entries in the write cycle", value, 31);
    env.wait_cycles(4);
    expect_reg("DRP_EVENT_COUNT", 32);
    expect_reg("DRP_EVENT_DROPPED", 2);
    clusters.push_back(4);
    stamps.push_back(timebase(t));

    // Pop in the cycle before the write: one crossing of two fits
    note("pop one cycle before the write of two crossings");
    t = env.tick + 10;
    trip_at(t, 14, 20);
    trip_at(t, 1, 20);
    read_at("DRP_EVENT_LOG", t + 2, value);
    check_eq("pop before the write", value, 32'h8000_0000 | clusters[0] << 16 | 20);
    void'(clusters.pop_front());
    void'(stamps.pop_front());
    env.wait_cycles(4);
    expect_reg("DRP_EVENT_COUNT", 32);
    expect_reg("DRP_EVENT_DROPPED", 3);
    clusters.push_back(1);
    stamps.push_back(timebase(t));

    // Pop in every write cycle: the first crossing is dropped, the rest replace the pops
    note("back-to-back pops racing crossings");
    t = env.tick + 10;
    for (int i = 0; i < 8; i++) trip_at(t + 2 * longint'(i), 8 + i % 8, 20);
    begin
      logic [31:0] values[$];
      longint unsigned setups[$];
      env.apb.burst_read(14'(reg_addr("DRP_EVENT_LOG")), 8, t + 3, values, setups);
      foreach (values[i]) check_eq("VALID of a pop at a full log", values[i][31], 1);
    end
    env.wait_cycles(4);
    expect_reg("DRP_EVENT_COUNT", 31);
    drain(entries);
    check_eq("entries drained", entries, 31);
    read("DRP_EVENT_DROPPED", value);
    note($sformatf("%0d crossings dropped", value));
  endtask

endclass
