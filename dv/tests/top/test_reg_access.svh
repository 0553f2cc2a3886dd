// Register writes, strobes and refused transfers
class test_reg_access extends lat_test_base;

  // Expected active and shadow copy of every writable element, by address
  logic [31:0] active[int unsigned];
  logic [31:0] shadow[int unsigned];
  string klass[int unsigned];
  logic [31:0] bits[int unsigned];
  string label[int unsigned];
  lat_rng pick;

  virtual function void configure();
    env.adc.enable = 0;
    env.therm_enable = 0;
    pick = new(env.seed ^ 64'h77);
  endfunction

  // Skip registers whose write is an action rather than a stored value
  function bit skipped(string name);
    return name == "DVFS_CTRL" || name == "LIM_COMMIT" || name == "LOCK"
        || name == "DRP_EVENT_DROPPED";
  endfunction

  // Fill the mirror from the header
  function void load_mirror();
    reg_info_t   info;
    int unsigned addr;
    for (int index = 0; index < NREGS; index++) begin
      info = reg_info(index);
      if (info.access != "RW") continue;
      for (int element = 0; element < int'(info.count); element++) begin
        addr = info.addr + info.stride * element;
        active[addr] = reg_reset(index, element);
        shadow[addr] = reg_reset(index, element);
        klass[addr] = info.klass;
        bits[addr] = info.bits;
        label[addr] = $sformatf("%s[%0d]", info.name, element);
      end
    end
  endfunction

  function logic [31:0] lane_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function bit shadowed(int unsigned addr);
    return klass[addr] == "EPOCH" || klass[addr] == "SHORT" || klass[addr] == "LONG";
  endfunction

  // Write one element with the given strobes and predict the answer
  task write_checked(int unsigned addr, logic [31:0] data, logic [3:0] strb, bit pending_group);
    logic [31:0] merged;
    bit expect_error;
    bit slverr;
    merged = (shadow[addr] & ~(lane_mask(strb) & bits[addr])) |
        (data & lane_mask(strb) & bits[addr]);
    expect_error = pending_group;
    if ((label[addr] == "WIN_SHORT_LEN[0]" || label[addr] == "WIN_LONG_LEN[0]") && merged == 0)
      expect_error = 1;
    env.apb.write(14'(addr), data, slverr, strb);
    if (slverr != expect_error)
      error($sformatf(
            "write %s = 0x%08x strobes %04b: PSLVERR %0d, expected %0d",
            label[addr],
            data,
            strb,
            slverr,
            expect_error
            ));
    if (!expect_error) begin
      shadow[addr] = merged;
      if (!shadowed(addr)) active[addr] = merged;
    end
  endtask

  // Read every mirrored element and compare it with its active copy
  task compare_all(string when);
    logic [31:0] value;
    bit slverr;
    int wrong;
    foreach (active[addr]) begin
      if (skipped(label[addr].substr(0, label[addr].len() - 4))) continue;
      env.apb.read(14'(addr), value, slverr);
      if (slverr || value !== active[addr]) begin
        wrong++;
        if (wrong <= 10)
          error($sformatf(
                "%s: %s reads 0x%08x (PSLVERR %0d), expected 0x%08x",
                when,
                label[addr],
                value,
                slverr,
                active[addr]
                ));
      end
    end
    note($sformatf("%s: %0d registers compared, %0d wrong", when, active.num(), wrong));
  endtask

  // Expect PSLVERR with zero read data for an address
  task refused(int unsigned addr, bit read_too, int prot = -1);
    logic [31:0] value;
    bit slverr;
    env.apb.write(14'(addr), 32'hFFFF_FFFF, slverr, 4'hf, prot);
    if (!slverr) error($sformatf("write to 0x%03x was not refused", addr));
    if (read_too) begin
      env.apb.read(14'(addr), value, slverr);
      if (!slverr) error($sformatf("read of 0x%03x was not refused", addr));
      if (value !== 32'h0) error($sformatf("refused read of 0x%03x returned 0x%08x", addr, value));
    end
  endtask

  virtual task run();
    logic [31:0] value;
    logic [31:0] saved;
    bit slverr;
    int unsigned addr;
    int unsigned unmapped[$];
    logic [3:0] strb;
    reg_info_t info;

    // A VF-table write while the sequencer is busy after reset is refused
    note("VF-table write while busy after reset");
    read("DVFS_VF", saved, 3);
    write("DVFS_VF", 32'h1234, 3, 1);
    read("DVFS_VF", value, 3);
    check_eq("DVFS_VF[3] after a refused write", value, saved);

    // Random writes with random strobes to every writable register
    load_mirror();
    note("random writes with byte strobes");
    foreach (active[addr]) begin
      if (skipped(label[addr].substr(0, label[addr].len() - 4))) continue;
      if (label[addr].substr(0, 7) == "DVFS_VF[") continue;
      strb = 4'(pick.range(0, 15));
      write_checked(addr, 32'(pick.next()), strb, 0);
    end
    compare_all("after random writes");

    // Refused transfers change nothing
    note("refused transfers");
    unmapped = '{12'h03C, 12'h064, 12'h0FC, 12'hED4, 12'hEFC};
    if (NA < 64) begin
      unmapped.push_back(reg_addr("ALLOC_WEIGHT", 0) + 4 * NA);
      unmapped.push_back(reg_addr("ALLOC_TARGET", 0) + 4 * NA);
      unmapped.push_back(reg_addr("DVFS_FIDX", 0) + 4 * NF);
      unmapped.push_back(reg_addr("DVFS_VIDX", 0) + 4 * NV);
    end
    foreach (unmapped[i]) refused(unmapped[i], 1);
    refused(reg_addr("ID"), 0);
    refused(reg_addr("BUILD_ID"), 0);
    refused(reg_addr("LIM_PENDING"), 0);
    refused(reg_addr("DRP_TRIPPED"), 0);
    refused(reg_addr("DRP_RELEASE_DWELL"), 0, 0);
    refused(reg_addr("DRP_THRESH", 4), 0, 2);
    env.apb.read(14'(reg_addr("DRP_RELEASE_DWELL")), value, slverr, 0);
    if (slverr) error("unprivileged read was refused");
    check_eq("unprivileged read of DRP_RELEASE_DWELL", value, active[reg_addr("DRP_RELEASE_DWELL"
             )]);
    env.apb.read(14'(reg_addr("LIM_COMMIT")), value, slverr);
    if (slverr || value !== 0) error("LIM_COMMIT read did not return zero without error");

    // Zero window lengths, also when only the strobed lane is zero
    addr = reg_addr("WIN_SHORT_LEN");
    write_checked(addr, 32'h0, 4'hf, 0);
    write_checked(addr, 32'h100, 4'h1, 0);
    write_checked(addr, 32'h3, 4'h1, 0);
    addr = reg_addr("WIN_LONG_LEN");
    write_checked(addr, 32'hFF00, 4'hf, 0);
    write_checked(addr, 32'h9, 4'hf, 0);

    // VF-table writes while enabled are refused, and accepted once disabled and idle
    note("VF-table writes against enable and busy");
    read("DVFS_VF", saved, 5);
    write("DVFS_CTRL", 1);
    write("DVFS_VF", 32'h5A5A, 5, 1);
    write("DVFS_CTRL", 0);
    do begin
      read("DVFS_STATUS", value);
    end while (value[0] && env.cycle < 20000);
    read("DVFS_VF", value, 5);
    check_eq("DVFS_VF[5] after a write while enabled", value, saved);
    write("DVFS_VF", saved, 5);

    compare_all("after refused transfers");

    // Shadow writes while their group is pending are refused, well before any boundary
    note("shadow writes while pending");
    env.wait_epoch_cycle(1);
    write("LIM_COMMIT", 1);
    read("LIM_PENDING", value);
    check_eq("LIM_PENDING after a commit", value & 7, 7);
    begin
      int unsigned picked[$];
      foreach (active[addr]) if (shadowed(addr)) picked.push_back(addr);
      picked.shuffle();
      for (int i = 0; i < 40 && i < picked.size(); i++) begin
        write_checked(picked[i], 32'(pick.next()), 4'hf, 1);
        env.apb.read(14'(picked[i]), value, slverr);
        if (value !== active[picked[i]])
          error($sformatf(
                "%s reads 0x%08x after a refused write, expected 0x%08x",
                label[picked[i]],
                value,
                active[picked[i]]
                ));
      end
    end
    read("LIM_PENDING", value);
    check_eq("LIM_PENDING after the refused writes", value & 7, 7);

    // Every shadow reaches its active copy after the boundaries
    note("waiting for every group to apply");
    do begin
      env.wait_cycles(512);
      read("LIM_PENDING", value);
    end while (value[2:0] != 0 && env.cycle < 40000);
    if (value[2:0] != 0) error("commit groups still pending at cycle 40000");
    foreach (active[addr]) active[addr] = shadow[addr];
    compare_all("after the commit applied");
  endtask

endclass
