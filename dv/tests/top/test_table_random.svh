// Random traffic on the register tables and settings
class test_table_random extends lat_test_base;

  lat_rng pick;
  int segments = 10;
  int epochs = 12;
  int gap;

  // Addresses the traffic draws from
  int unsigned entries[$];
  int unsigned table_first[$];
  int unsigned table_count[$];
  int unsigned settings[$];
  int unsigned edges[$];
  int unsigned holes[$];
  int unsigned recent[$];
  int unsigned window_words[$];
  int unsigned dvfs_words[$];
  int unsigned vf_addr;
  int unsigned short_len_addr;
  int unsigned long_len_addr;

  virtual function void configure();
    void'($value$plusargs("SEGMENTS=%d", segments));
    void'($value$plusargs("EPOCHS=%d", epochs));
    pick = new(env.seed ^ 64'h7AB1E);
    env.log_codes = 0;
    env.log_current = 0;

    // A random VF table is not meant to be safe for the plant, so the safety monitor is off.
    // table_check.py checks instead that a request rises only while the sequencer is enabled.
    env.safety.enable = 0;
    gap = int'(reset_value("DVFS_REQ_GAP"));
    build_pools();
  endfunction

  // Collect every setting and table element, the edges and the unmapped words between them
  function void build_pools();
    string names[$];
    string window_names[$];
    string dvfs_names[$];
    reg_info_t info;
    bit mapped[int unsigned];
    int unsigned low;
    names = '{
        "LIM_FAST_MW",
        "LIM_SHORT_MW",
        "LIM_LONG_MW",
        "LIM_ENABLE",
        "WIN_SHORT_LEN",
        "WIN_LONG_LEN",
        "AVG_SHORT_SHIFT",
        "AVG_LONG_SHIFT",
        "CAP_KP",
        "CAP_KI",
        "CAP_MIN_MW",
        "CAP_MAX_MW",
        "EST_DYN_SCALE",
        "EST_LEAK_SCALE",
        "ALLOC_MANUAL",
        "CAP_GAIN",
        "EST_WEIGHT",
        "EST_LEAK",
        "ALLOC_WEIGHT",
        "ALLOC_FLOOR_MW",
        "ALLOC_CEIL_MW",
        "ALLOC_MANUAL_TARGET",
        "ALLOC_TARGET",
        "ALLOC_PCOEF",
        "ALLOC_VSQ",
        "DVFS_VF"
    };
    vf_addr = reg_addr("DVFS_VF");
    foreach (names[i]) begin
      info = reg_info(reg_index(names[i]));
      table_first.push_back(entries.size());
      table_count.push_back(info.count);
      for (int e = 0; e < int'(info.count); e++) entries.push_back(info.addr + info.stride * e);
      if (info.count == 1) settings.push_back(info.addr);
      edges.push_back(info.addr);
      edges.push_back(info.addr + info.stride * (info.count - 1));

      // The word after the VF table is DVFS_CTRL, which only the enabled stretch writes
      if (info.addr != vf_addr) edges.push_back(info.addr + info.stride * info.count);
    end
    short_len_addr = reg_addr("WIN_SHORT_LEN");
    long_len_addr = reg_addr("WIN_LONG_LEN");
    for (int index = 0; index < NREGS; index++) begin
      info = reg_info(index);
      for (int e = 0; e < int'(info.count); e++) mapped[info.addr+info.stride*e] = 1;
    end
    low = reg_addr("LIM_FAST_MW");
    for (int unsigned addr = low; addr < vf_addr; addr += 4) if (!mapped.exists(addr)) holes.push_back(addr);

    window_names = '{"WIN_SHORT_LAST_LO", "WIN_SHORT_NEXT_LO", "WIN_LONG_LAST_LO", "WIN_LONG_NEXT_LO"};
    foreach (window_names[i]) window_words.push_back(reg_addr(window_names[i]));
    dvfs_names = '{
        "DVFS_CTRL",
        "DVFS_REQ_GAP",
        "DVFS_STATUS",
        "DVFS_VREG_ERR_LO",
        "DVFS_VREG_ERR_HI",
        "DVFS_PLL_ERR_LO",
        "DVFS_PLL_ERR_HI"
    };
    foreach (dvfs_names[i]) dvfs_words.push_back(reg_addr(dvfs_names[i]));
  endfunction

  // Draw a setting, an element uniformly, or a table first and then its element
  function int unsigned draw_entry();
    int roll;
    int table_index;
    roll = pick.range(0, 999);
    if (roll < 200) return settings[pick.range(0, settings.size() - 1)];
    if (roll < 700) return entries[pick.range(0, entries.size() - 1)];
    table_index = pick.range(0, table_first.size() - 1);
    return entries[table_first[table_index]+pick.range(0, table_count[table_index]-1)];
  endfunction

  function int unsigned draw_edge();
    if (pick.chance(600)) return edges[pick.range(0, edges.size() - 1)];
    if (holes.size() == 0) return edges[0];
    return holes[pick.range(0, holes.size() - 1)];
  endfunction

  // Window lengths are mostly short, so that both windows reach boundaries inside a segment
  function logic [31:0] draw_data(int unsigned addr);
    logic [31:0] data;
    int roll;
    roll = pick.range(0, 99);
    if (roll < 10) data = 32'h0;
    else if (roll < 20) data = 32'hFFFF_FFFF;
    else data = 32'(pick.next());
    if ((addr == short_len_addr || addr == long_len_addr) && roll >= 10 && pick.chance(950))
      data[7:0] = 8'(pick.range(1, 5));
    return data;
  endfunction

  // Privileged most of the time, with the other protection bits at random
  function int draw_prot();
    logic [2:0] prot;
    prot = 3'(pick.range(0, 7));
    prot[0] = !pick.chance(30);
    return int'(prot);
  endfunction

  // Ignored address bits [1:0], set now and then
  function logic [13:0] on_bus(int unsigned addr);
    return 14'(addr | (pick.chance(100) ? pick.range(1, 3) : 0));
  endfunction

  // Write one word, with partial strobes when asked
  task write_entry(int unsigned addr, longint unsigned setup_tick = 0, bit partial = 0,
                   bit privileged = 0);
    logic [3:0] strb;
    logic [31:0] data;
    int prot;
    bit slverr;
    strb = pick.chance(500) ? 4'hF : 4'(pick.range(0, 15));
    if (partial) strb = 4'(pick.range(1, 14));
    prot = draw_prot();
    if (privileged) prot = prot | 1;
    data = draw_data(addr);

    env.apb.write(on_bus(addr), data, slverr, strb, prot, setup_tick);
    recent.push_back(addr);
    if (recent.size() > 8) void'(recent.pop_front());
  endtask

  task read_entry(int unsigned addr, longint unsigned setup_tick = 0);
    logic [31:0] value;
    bit slverr;
    env.apb.read(on_bus(addr), value, slverr, draw_prot(), setup_tick);
  endtask

  function int unsigned recent_entry();
    if (recent.size() == 0 || pick.chance(300)) return draw_entry();
    return recent[pick.range(0, recent.size() - 1)];
  endfunction

  // Commit, or a LIM_COMMIT write that must not commit
  task commit(bit odd, longint unsigned setup_tick = 0);
    logic [31:0] data;
    logic [ 3:0] strb;
    int prot;
    bit slverr;
    data = 32'(pick.next()) | 1;
    strb = pick.chance(800) ? 4'hF : 4'(pick.range(0, 7) * 2 + 1);
    prot = draw_prot() | 1;
    if (odd)
      case (pick.range(0, 2))
        0: prot = prot & 6;
        1: strb[0] = 0;
        default: data[0] = 0;
      endcase
    env.apb.write(on_bus(reg_addr("LIM_COMMIT")), data, slverr, strb, prot, setup_tick);
  endtask

  // Read the low word of a window value, usually followed by its high word unless the read is placed
  task read_window(longint unsigned setup_tick = 0);
    int unsigned addr;
    logic [31:0] value;
    bit slverr;
    addr = window_words[pick.range(0, window_words.size() - 1)];
    if (pick.chance(150)) addr += 4;
    env.apb.read(on_bus(addr), value, slverr, draw_prot(), setup_tick);
    if (setup_tick == 0 && addr % 8 == 0 && pick.chance(700))
      env.apb.read(on_bus(addr + 4), value, slverr, draw_prot());
  endtask

  task read_status();
    logic [31:0] value;
    bit slverr;
    case (pick.range(0, 5))
      0: env.apb.read(on_bus(reg_addr("LIM_PENDING")), value, slverr);
      1: env.apb.read(on_bus(reg_addr("LOCK")), value, slverr);
      2: env.apb.read(on_bus(reg_addr("ALLOC_FLOOR_SUM_MW")), value, slverr);
      3: read_window();
      4: env.apb.read(on_bus(dvfs_words[pick.range(0, dvfs_words.size() - 1)]), value, slverr);
      default: env.apb.read(on_bus(reg_addr("LIM_COMMIT")), value, slverr);
    endcase
  endtask

  // Set some lock bits, the LIM, CAP and table groups more often than the others
  task write_lock();
    logic [31:0] data;
    logic [ 3:0] strb;
    bit slverr;
    data = 32'(pick.next()) & 32'hFFFF_FFC3;
    for (int group = 2; group <= 5; group++) data[group] = pick.chance(500);
    strb = pick.chance(900) ? 4'hF : 4'(pick.range(0, 15));
    if (pick.chance(200)) env.apb.write(on_bus(reg_addr("LOCK")), 32'h0, slverr);
    env.apb.write(on_bus(reg_addr("LOCK")), data, slverr, strb, draw_prot());
    note($sformatf("LOCK write 0x%08x strobes %04b", data, strb));
  endtask

  // Two writes to one setting, the second with partial strobes, then a read of the active copy
  task rewrite();
    int unsigned addr;
    addr = settings[pick.range(0, settings.size() - 1)];
    write_entry(addr);
    write_entry(addr, 0, 1);
    read_entry(addr);
  endtask

  // One random step of traffic
  task step();
    int roll;
    int unsigned addr;
    roll = pick.range(0, 999);
    if (roll < 380) write_entry(draw_entry());
    else if (roll < 450) write_entry(draw_edge());
    else if (roll < 720) read_entry(recent_entry());
    else if (roll < 790) read_entry(draw_edge());
    else if (roll < 830) read_status();
    else if (roll < 860) begin
      addr = draw_entry();
      write_entry(addr);
      read_entry(addr);
    end else if (roll < 880) rewrite();
    else if (roll < 884) commit(0);
    else if (roll < 888) commit(1);
    else env.wait_cycles(pick.range(1, 40));
  endtask

  // Three transfers three cycles apart around the next epoch boundary
  task aimed();
    longint unsigned boundary_tick;
    longint unsigned setup;
    boundary_tick = env.reset_release_tick +
        (env.cycle / EPOCH_CYCLES + 1) * EPOCH_CYCLES;
    setup = longint'(boundary_tick) + longint'(pick.range(-4, 0)) - 1;
    if (setup <= env.tick + 1) return;
    for (int i = 0; i < 3; i++) begin
      // Window words read T in the two cycles after a boundary T, so aim reads there
      if (setup > boundary_tick && setup <= boundary_tick + 2 && pick.chance(500)) begin
        read_window(setup);
        setup += 3;
        continue;
      end
      case (pick.range(0, 4))
        0: commit(0, setup);
        1, 2: write_entry(recent_entry(), setup);
        3: read_window(setup);
        default: read_entry(recent_entry(), setup);
      endcase
      setup += 3;
    end
  endtask

  // Privileged VF writes and busy reads around the end of the DVFS start-up gap
  // Busy is high in cycles 0 to gap, so a VF write whose access phase is in cycle gap is
  // refused and one in cycle gap + 1 is taken. Each segment places one of four patterns.
  task gap_edge(int segment);
    longint unsigned gap_end;
    logic [31:0] value;
    bit slverr;
    int unsigned busy_addr;
    int unsigned vf_entry;
    while (env.cycle + 60 < gap) step();
    gap_end = env.reset_release_tick + gap;
    busy_addr = reg_addr("DVFS_STATUS");
    vf_entry = vf_addr + 4 * pick.range(0, 15);
    note($sformatf("start-up gap pattern %0d", segment % 4));
    case (segment % 4)
      0: begin
        write_entry(vf_entry, gap_end - 1, 0, 1);
        env.apb.read(14'(busy_addr), value, slverr, -1, gap_end + 2);
      end
      1: begin
        write_entry(vf_entry, gap_end, 0, 1);
        env.apb.read(14'(busy_addr), value, slverr, -1, gap_end + 3);
      end
      2: begin
        env.apb.read(14'(busy_addr), value, slverr, -1, gap_end);
        write_entry(vf_entry, gap_end + 3, 0, 1);
      end
      default: begin
        write_entry(vf_entry, gap_end - 2, 0, 1);
        env.apb.read(14'(busy_addr), value, slverr, -1, gap_end + 1);
      end
    endcase
  endtask

  // Write every element of some tables, all of them in the first segment, with bit 0 set
  task fill(bit every_table);
    bit slverr;
    int unsigned addr;
    for (int table_index = 0; table_index < table_first.size(); table_index++) begin
      if (!every_table && !pick.chance(300)) continue;
      for (int e = 0; e < int'(table_count[table_index]); e++) begin
        addr = entries[table_first[table_index]+e];
        env.apb.write(14'(addr), draw_data(addr) | 1, slverr);
      end
    end
  endtask

  // Set DVFS_CTRL.ENABLE, privileged with every strobe, so that only LOCK.DVFS can refuse it
  task write_enable(bit enable);
    bit slverr;
    env.apb.write(14'(reg_addr("DVFS_CTRL")), 32'(enable), slverr, 4'hF, 1);
    note($sformatf("DVFS_CTRL write %0d, PSLVERR %0d", enable, slverr));
  endtask

  // With a stretch, the sequencer is enabled for 500 to 2,500 cycles in the first half of the segment
  task traffic(int length, bit stretch);
    int lock_epoch;
    int lock_phase;
    int aimed_epoch;
    longint unsigned epoch;
    longint unsigned phase;
    longint unsigned enable_at;
    longint unsigned disable_at;
    lock_epoch = pick.chance(600) ? pick.range(length / 2, length - 1) : -1;
    lock_phase = pick.range(0, EPOCH_CYCLES - 100);
    aimed_epoch = -1;
    enable_at = stretch ? longint'(pick.range(EPOCH_CYCLES, length * EPOCH_CYCLES / 2)) : 0;
    disable_at = enable_at + longint'(pick.range(500, 2500));
    while (env.cycle < longint'(length) * EPOCH_CYCLES) begin
      epoch = env.cycle / EPOCH_CYCLES;
      phase = env.cycle % EPOCH_CYCLES;
      if (stretch && enable_at != 0 && env.cycle >= enable_at) begin
        write_enable(1);
        enable_at = 0;
      end
      if (stretch && enable_at == 0 && disable_at != 0 && env.cycle >= disable_at) begin
        write_enable(0);
        disable_at = 0;
      end
      if (int'(epoch) == lock_epoch && phase >= longint'(lock_phase)) begin
        write_lock();
        lock_epoch = -1;
      end
      if (int'(epoch) != aimed_epoch && phase >= EPOCH_CYCLES - 60) begin
        aimed_epoch = int'(epoch);
        aimed();
      end
      step();
    end
  endtask

  // Commit unless LIM is locked, wait for the epoch group, then read every element and edge
  // The writes at the end leave shadow copies uncommitted for the reset that follows.
  task sweep();
    logic [31:0] value;
    bit slverr;
    longint unsigned limit;
    commit(0);
    limit = env.cycle + 2 * EPOCH_CYCLES;
    do begin
      env.wait_cycles(50);
      env.apb.read(14'(reg_addr("LIM_PENDING")), value, slverr);
    end while (value[0] && env.cycle < limit);
    foreach (entries[i]) env.apb.read(14'(entries[i]), value, slverr);
    foreach (edges[i]) env.apb.read(14'(edges[i]), value, slverr);
    foreach (window_words[i]) begin
      env.apb.read(14'(window_words[i]), value, slverr);
      env.apb.read(14'(window_words[i] + 4), value, slverr);
    end
    foreach (dvfs_words[i]) env.apb.read(14'(dvfs_words[i]), value, slverr);
    env.apb.read(14'(reg_addr("ALLOC_FLOOR_SUM_MW")), value, slverr);
    env.apb.read(14'(reg_addr("LOCK")), value, slverr);
    env.apb.read(14'(reg_addr("LIM_PENDING")), value, slverr);
    repeat (8) write_entry(settings[pick.range(0, settings.size() - 1)]);
  endtask

  // Reset with a transfer set up in the last reset cycle, or in cycle 0 after every other reset
  task reset_segment(int segment);
    int cycles;
    longint unsigned from;
    longint unsigned setup;
    cycles = pick.range(1, 6);
    from = env.tick + 4;
    env.reset_at(from, cycles);
    setup = from + longint'(cycles) - 1 + longint'(segment % 2);
    if (pick.chance(500)) write_entry(draw_entry(), setup);
    else read_entry(draw_entry(), setup);
    env.wait_tick(from + longint'(cycles));
  endtask

  // Every fourth segment runs long enough for long-window boundaries at the reset length, and every
  // third enables the sequencer for a stretch
  virtual task run();
    note($sformatf("%0d segments of about %0d epochs, %0d elements, %0d edges, %0d holes", segments,
                   epochs, entries.size(), edges.size(), holes.size()));
    for (int segment = 0; segment < segments; segment++) begin
      int length;
      length = pick.range(epochs / 2, epochs * 3 / 2);
      if (segment % 4 == 1) length = pick.range(epochs * 2, epochs * 3);
      if (segment > 0) reset_segment(segment);
      note($sformatf("segment %0d, %0d epochs", segment, length));
      gap_edge(segment);
      fill(segment == 0);
      traffic(length, segment % 3 == 2);
      sweep();
    end
  endtask

endclass
