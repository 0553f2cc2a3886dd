// Warning register page
class test_warn_page_map extends test_warn_base;

  localparam int PAGE = 'h1000;
  localparam int PAGE_END = 'h1400;
  localparam int SPACE_END = 'h4000;
  // First address above the guardband page, which follows this one
  localparam int UNMAPPED = 'h1800;
  localparam int CLUSTER = 10;

  typedef struct {
    string name;
    int unsigned addr;
    int count;
    string access;
    logic [31:0] reset;
    logic [31:0] bits;
  } page_entry_t;

  page_entry_t map[$];
  lat_irq_trace trace;

  virtual function void configure();
    super.configure();
    trace = new();
    env.hooks.push_back(trace);
  endfunction

  function void add(string name, int unsigned addr, int count, string access, logic [31:0] reset,
                    logic [31:0] bits);
    page_entry_t entry;
    entry.name = name;
    entry.addr = addr;
    entry.count = count;
    entry.access = access;
    entry.reset = reset;
    entry.bits = bits;
    map.push_back(entry);
  endfunction

  // Warning page
  function void build_map();
    add("WARN_CTRL", 'h1000, 1, "RW", 0, 'h1);
    add("WARN_SCOPE", 'h1004, 1, "RW", 0, 'h1);
    add("WARN_LEVEL", 'h1008, 1, "RW", 2, 'h7);
    add("WARN_SHIFT", 'h100C, 1, "RW", 'h52, 'h73);
    add("WARN_HOLD", 'h1010, 1, "RW", 64, 'hFFF);
    add("WARN_BLANK", 'h1014, 1, "RW", 256, 'hFFF);
    add("WARN_WINDOW", 'h1018, 1, "RW", 128, 'hFFF);
    add("WARN_THRESH", 'h1040, 16, "RW", 'h0408, 'h3F3F);
    add("WARN_TRIPPED", 'h1080, 1, "RO", 0, 'hFFFF);
    add("WARN_AVG", 'h10C0, 16, "RO", 0, 'h3FFF_3FFF);
    add("WARN_COUNT", 'h1100, 16, "WC", 0, 'hFFFF);
    add("WARN_HIT", 'h1140, 16, "WC", 0, 'hFFFF);
    add("DRP_UNWARNED", 'h1180, 16, "WC", 0, 'hFFFF);
  endfunction

  // Entry of the map that holds an address, -1 when the word is unmapped
  function int find(int unsigned addr, output int element);
    element = 0;
    foreach (map[i])
      if (addr >= map[i].addr && addr < map[i].addr + 4 * map[i].count) begin
        element = int'(addr - map[i].addr) / 4;
        return i;
      end
    return -1;
  endfunction

  // The header must agree with the map on every word of the page
  function void check_header(int unsigned addr, int index);
    reg_info_t info;
    reg_info_t listed;
    bit found;
    found = 0;
    for (int i = 0; i < NREGS; i++) begin
      info = reg_info(i);
      if (addr >= info.addr && addr < info.addr + info.count * info.stride &&
          (addr - info.addr) % info.stride == 0) begin
        found = 1;
        listed = info;
      end
    end
    if (index < 0 && found)
      error($sformatf("header lists 0x%04x as %s, the specification leaves it unmapped", addr,
                      listed.name));
    else if (index >= 0 && !found)
      error($sformatf("header leaves 0x%04x unmapped, the specification lists %s", addr,
                      map[index].name));
    else if (index >= 0 && (listed.name != map[index].name || listed.access != map[index].access))
      error($sformatf("header lists 0x%04x as %s %s, the specification as %s %s", addr,
                      listed.name, listed.access, map[index].name, map[index].access));
  endfunction

  // Value a read of an element returns with the rates held at the base rate since reset
  function logic [31:0] idle_value(int index);
    if (map[index].name == "WARN_AVG")
      return 32'(256 * 4 * BASE_RATE) << 16 | 32'(256 * 4 * BASE_RATE);
    return map[index].reset;
  endfunction

  task read_page();
    int index;
    int element;
    logic [31:0] value;
    bit slverr;
    note("every word of the page read at its reset value");
    for (int unsigned addr = PAGE; addr < PAGE_END; addr += 4) begin
      index = find(addr, element);
      check_header(addr, index);
      env.apb.read(14'(addr), value, slverr);
      if (index < 0) begin
        if (!slverr) error($sformatf("read of unmapped 0x%04x did not answer PSLVERR", addr));
        check_eq($sformatf("read data of unmapped 0x%04x", addr), value, 0);
      end else begin
        if (slverr) error($sformatf("read of %s[%0d] answered PSLVERR", map[index].name, element));
        check_eq($sformatf("%s[%0d] after reset", map[index].name, element), value,
                 idle_value(index));
      end
    end
  endtask

  task write_page();
    int index;
    int element;
    logic [31:0] value;
    bit slverr;
    note("every word of the page written with all ones");
    for (int unsigned addr = PAGE; addr < PAGE_END; addr += 4) begin
      index = find(addr, element);
      env.apb.write(14'(addr), 32'hFFFF_FFFF, slverr);
      if (index < 0) begin
        if (!slverr) error($sformatf("write of unmapped 0x%04x did not answer PSLVERR", addr));
        continue;
      end
      if (slverr != (map[index].access == "RO"))
        error($sformatf("write of %s[%0d] (%s): PSLVERR %0d", map[index].name, element,
                        map[index].access, slverr));
      env.apb.read(14'(addr), value, slverr);
      if (map[index].access == "RW") begin
        check_eq($sformatf("%s[%0d] after all ones", map[index].name, element), value,
                 map[index].bits);
        env.apb.write(14'(addr), map[index].reset, slverr);
      end else
        check_eq($sformatf("%s[%0d] after a write", map[index].name, element), value,
                 idle_value(index));
    end
    read_page();
  endtask

  // Every 16th word from 0x1800 up and 64 random words, read and written
  task unmapped_space();
    logic [31:0] value;
    bit slverr;
    int unsigned addrs[$];
    note("a sample of 0x1800 to 0x3FFC answers PSLVERR");
    for (int unsigned addr = UNMAPPED; addr < SPACE_END; addr += 'h40) addrs.push_back(addr);
    addrs.push_back(SPACE_END - 4);
    repeat (64) addrs.push_back(4 * env.rng.range(UNMAPPED / 4, SPACE_END / 4 - 1));
    foreach (addrs[i]) begin
      env.apb.read(14'(addrs[i]), value, slverr);
      if (!slverr) error($sformatf("read of 0x%04x did not answer PSLVERR", addrs[i]));
      check_eq($sformatf("read data of 0x%04x", addrs[i]), value, 0);
      env.apb.write(14'(addrs[i]), 32'hFFFF_FFFF, slverr);
      if (!slverr) error($sformatf("write of 0x%04x did not answer PSLVERR", addrs[i]));
    end
    read_page();
  endtask

  function void expect_irq(string what, longint unsigned at_tick, bit level);
    if (!trace.irq_at.exists(at_tick)) error($sformatf("%s: o_irq not sampled in tick %0d", what, at_tick));
    else if (trace.irq_at[at_tick] != level)
      error($sformatf("%s: o_irq %0d in tick %0d, expected %0d", what, trace.irq_at[at_tick],
                      at_tick, level));
  endfunction

  // IRQ_STATUS.WARN_TRIP read with the setup phase in a tick, the other bits left out
  task expect_trip_bit(string what, longint unsigned setup_tick, bit expected);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr("IRQ_STATUS")), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("%s: IRQ_STATUS read answered PSLVERR", what));
    if (value[WARN_TRIP] != expected)
      error($sformatf("%s: IRQ_STATUS.WARN_TRIP set up in tick %0d reads %0d, expected %0d", what,
                      setup_tick, value[WARN_TRIP], expected));
  endtask

  // WARN_TRIP reads 1 and o_irq is high from the trip's sample plus 5
  task irq_bit();
    longint unsigned t;
    logic [31:0] value;
    bit slverr;
    note("IRQ_STATUS.WARN_TRIP and o_irq");
    warn_shift(0, 4);
    write("WARN_CTRL", 1);
    write("IRQ_ENABLE", 32'h1 << WARN_TRIP);
    env.wait_cycles(20);
    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 4);
    expect_trip_bit("cycle before the bit", t + COUNT_DELAY - 1, 0);
    env.wait_cycles(10);
    expect_irq("trip", t + COUNT_DELAY - 1, 0);
    expect_irq("trip", t + COUNT_DELAY, 1);
    expect_trip_bit("after the trip", 0, 1);

    // The clear wins from the cycle after it, o_irq falls with it
    env.apb.write(14'(reg_addr("IRQ_STATUS")), 32'h1 << WARN_TRIP, slverr);
    env.wait_cycles(2);
    expect_irq("clear", env.apb.last_tick, 1);
    expect_irq("clear", env.apb.last_tick + 1, 0);
    settle();

    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 4);
    expect_trip_bit("cycle of the bit", t + COUNT_DELAY, 1);
    write("IRQ_STATUS", 32'h1 << WARN_TRIP);
    settle();

    // Another enable leaves o_irq low through a trip
    write("IRQ_ENABLE", 32'h1 << 10);
    t = env.tick + 10;
    pulse(t, CLUSTER, 12, 4);
    env.wait_tick(t + 25);
    for (longint unsigned i = t; i < t + 20; i++) expect_irq("trip not enabled", i, 0);
    expect_trip_bit("trip not enabled", 0, 1);
    write("IRQ_ENABLE", 0);
    write("IRQ_STATUS", 32'hFFF);
    settle();
  endtask

  // LOCK.CT leaves the page writable, LOCK.DRP refuses its settings and not its counters
  task lock_groups();
    int index;
    int element;
    logic [31:0] value;
    bit slverr;
    note("LOCK.CT, then LOCK.DRP");
    write("LOCK", 32'h2);
    foreach (map[i]) begin
      if (map[i].access != "RW") continue;
      env.apb.write(14'(map[i].addr), map[i].reset ^ 32'h1, slverr);
      if (slverr) error($sformatf("%s refused under LOCK.CT", map[i].name));
      expect_reg("written under LOCK.CT", map[i].name, 0, map[i].reset ^ 32'h1);
      env.apb.write(14'(map[i].addr), map[i].reset, slverr);
    end
    write("LOCK", 32'h1);
    for (int unsigned addr = PAGE; addr < PAGE_END; addr += 4) begin
      index = find(addr, element);
      if (index < 0 || map[index].access == "RO") continue;
      env.apb.write(14'(addr), map[index].access == "RW" ? map[index].bits : 32'h0, slverr);
      if (slverr != (map[index].access == "RW"))
        error($sformatf("write of %s[%0d] under LOCK.DRP: PSLVERR %0d", map[index].name, element,
                        slverr));
    end
    for (int unsigned addr = PAGE; addr < PAGE_END; addr += 4) begin
      index = find(addr, element);
      if (index < 0 || map[index].access != "RW") continue;
      env.apb.read(14'(addr), value, slverr);
      check_eq($sformatf("%s[%0d] under LOCK.DRP", map[index].name, element), value,
               map[index].reset);
    end
    write("DRP_THRESH", 0, 0, 1);
    expect_reg("counter cleared under LOCK.DRP", "WARN_COUNT", CLUSTER, 0);
  endtask

  virtual task run();
    build_map();
    env.wait_cycles(20);
    read_page();
    write_page();
    unmapped_space();
    irq_bit();
    expect_reg("trips before the lock", "WARN_COUNT", CLUSTER, 3);
    lock_groups();
  endtask

endclass
