// Build identification register
class test_build_id extends test_drp_base;

  logic [13:0] addr;
  logic [31:0] expected;
  int rounds = 3;
  int reads;
  int refusals;
  lat_rng pick;

  virtual function void configure();
    droop_t droop;
    void'($value$plusargs("ROUNDS=%d", rounds));
    pick = new(env.seed ^ 64'hB1D);
    for (int i = 0; i < 10 * rounds; i++) begin
      droop = env.detector.random_droop(longint'(400 + 500 * i + pick.range(0, 300)),
                                        16'(1) << pick.range(0, 15), 24);
      env.detector.add_droop(droop);
    end
  endfunction

  // Take the address and the word from the pre script's file
  function bit load_expected();
    string path;
    int fd;
    int fields;
    int unsigned file_addr;
    int unsigned file_word;
    if (!$value$plusargs("CASE_DIR=%s", path)) path = ".";
    path = {path, "/build_id.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return 0;
    end
    fields = $fscanf(fd, "%h %h", file_addr, file_word);
    $fclose(fd);
    if (fields != 2) begin
      error($sformatf("%s does not hold an address and a word", path));
      return 0;
    end
    addr = 14'(file_addr);
    expected = file_word;
    note($sformatf("expecting BUILD_ID 0x%08x at 0x%03x", expected, addr));
    return 1;
  endfunction

  // Compare the header's entry with the specification
  function void check_header();
    int index;
    reg_info_t info;
    index = reg_index("BUILD_ID");
    if (index < 0) begin
      error("the register header has no BUILD_ID entry");
      return;
    end
    info = reg_info(index);
    check_eq("BUILD_ID address in the header", info.addr, addr);
    check_eq("BUILD_ID reset value in the header", reg_reset(index, 0), expected);
    if (info.access != "RO") error($sformatf("BUILD_ID access in the header is %s", info.access));
  endfunction

  // Read once and compare, with the protection given
  task read_checked(string when, int prot = -1);
    logic [31:0] value;
    bit slverr;
    env.apb.read(addr, value, slverr, prot);
    reads++;
    if (slverr) error($sformatf("%s: BUILD_ID read answered PSLVERR", when));
    else check_eq($sformatf("%s: BUILD_ID", when), value, expected);
  endtask

  // Write with some protection and strobes, expect PSLVERR with zero read data
  task write_refused(string when, logic [31:0] data, logic [3:0] strb, logic [2:0] prot);
    logic [31:0] rdata;
    bit slverr;
    env.apb.transfer(1'b1, addr, data, strb, prot, rdata, slverr);
    refusals++;
    if (!slverr)
      error($sformatf("%s: write 0x%08x strobes %04b protection %03b was not refused", when, data,
                      strb, prot));
    if (rdata !== 32'h0)
      error($sformatf("%s: refused write drove PRDATA 0x%08x", when, rdata));
    read_checked($sformatf("%s, after the write", when));
  endtask

  // Writes of both privilege levels, all strobes and several data words
  task write_all(string when);
    logic [31:0] words[4];
    words = '{~expected, 32'h0, 32'hFFFF_FFFF, 32'(pick.next())};
    foreach (words[i]) begin
      write_refused(when, words[i], 4'hF, 3'b001);
      write_refused(when, words[i], 4'hF, 3'b000);
    end
    write_refused(when, ~expected, 4'(pick.range(1, 14)), 3'b001);
    write_refused(when, ~expected, 4'(pick.range(1, 14)), 3'b010);
    write_refused(when, ~expected, 4'h0, 3'b011);
  endtask

  // Read with setup phases in cycles 0, 2, 4 and 6 after a reset released in a given tick
  task read_from_cycle_zero(string when, longint unsigned release_tick);
    logic [31:0] values[$];
    longint unsigned setups[$];
    env.apb.burst_read(addr, 4, release_tick, values, setups);
    if (env.reset_release_tick != release_tick)
      error($sformatf("%s: reset released in tick %0d, planned for %0d", when,
                      env.reset_release_tick, release_tick));
    if (setups.size() != 4 || setups[0] != release_tick)
      error($sformatf("%s: the first read did not have its setup phase in cycle 0", when));
    foreach (values[i]) begin
      reads++;
      check_eq($sformatf("%s: BUILD_ID read with setup in cycle %0d", when,
                         setups[i] - release_tick), values[i], expected);
    end
  endtask

  // Start DVFS and register traffic after a reset
  task start_traffic(int seed_value);
    write("IRQ_ENABLE", 32'h7FF);
    write("DRP_RELEASE_DWELL", 6);
    write("DVFS_CTRL", 1);
    dvfs_targets(seed_value);
  endtask

  // Reset in the access phase of a BUILD_ID read under traffic, then read from cycle 0
  task reset_in_traffic(int round);
    logic [31:0] value;
    bit slverr;
    longint unsigned reset_tick;
    int cycles;
    int waited;
    dvfs_targets(pick.range(1, 1000));
    while (env.vif.vreg_req == '0 && env.vif.pll_req == '0 && waited < 8000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.vif.vreg_req == '0 && env.vif.pll_req == '0)
      note("no handshake in flight, resetting anyway");
    env.wait_cycles(pick.range(0, 40));
    note($sformatf("round %0d: reset at epoch cycle %0d in a BUILD_ID access phase", round,
                   env.cycle % 1024));
    reset_tick = env.tick + 3;
    cycles = 3 + pick.range(0, 4);
    env.reset_at(reset_tick, cycles);
    env.apb.read(addr, value, slverr, -1, reset_tick - 1);
    if (!env.apb.last_aborted) error("the read whose access phase was in reset completed");
    read_from_cycle_zero($sformatf("round %0d, reset in traffic", round),
                         reset_tick + longint'(cycles));

    // Traffic again, then reads and refused writes
    start_traffic(pick.range(1, 1000));
    env.wait_cycles(pick.range(200, 2000));
    read_checked($sformatf("round %0d, under traffic", round));
    write_all($sformatf("round %0d, under traffic", round));
  endtask

  virtual task run();
    logic [31:0] value;
    bit slverr;
    if (!load_expected()) return;
    check_header();

    // Value and refused writes after the power-up reset
    note("BUILD_ID after the power-up reset");
    read_checked("after power-up");
    read_checked("unprivileged read", 0);
    read_checked("data access read", 3'b011);
    write_all("after power-up");

    // Reads in the first cycles after a reset
    note("BUILD_ID from cycle 0");
    env.reset_at(env.tick + 3, 2);
    read_from_cycle_zero("second reset", env.tick + 3 + 2);

    // A read whose setup phase is in reset is refused
    env.reset_at(env.tick + 3, 3);
    env.apb.read(addr, value, slverr, -1, env.tick + 3 + 2);
    if (!slverr) error("a BUILD_ID read with its setup phase in reset was not refused");
    if (value !== 32'h0) error($sformatf("refused BUILD_ID read returned 0x%08x", value));
    read_checked("after the refused read");

    // Resets in mid-traffic
    start_traffic(5);
    for (int round = 0; round < rounds; round++) reset_in_traffic(round);
    note($sformatf("%0d BUILD_ID reads compared, %0d refused writes, %0d handshakes checked",
                   reads, refusals, env.handshake_checks));
  endtask

endclass
