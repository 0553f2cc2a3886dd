// Guardband register page
class test_gb_page_map extends test_gb_base;

  localparam int PAGE = 'h1400;
  localparam int PAGE_END = 'h1800;
  localparam int LOCK_EST = 4;
  localparam int LOCK_ALLOC = 5;

  typedef struct {
    string name;
    int unsigned addr;
    int count;
    string access;
    logic [31:0] reset;
    logic [31:0] bits;
    bit table_part;
  } page_entry_t;

  page_entry_t map[$];

  function void add(string name, int unsigned addr, int count, string access, logic [31:0] reset,
                    logic [31:0] bits, bit table_part = 0);
    page_entry_t entry;
    entry.name = name;
    entry.addr = addr;
    entry.count = count;
    entry.access = access;
    entry.reset = reset;
    entry.bits = bits;
    entry.table_part = table_part;
    map.push_back(entry);
  endfunction

  // Guardband page, with one word of acknowledged levels per 16 voltage domains
  function void build_map();
    add("GB_CTRL", 'h1400, 1, "RW", 0, 'h1);
    add("GB_PERIOD", 'h1404, 1, "RW", 16, 'hFF);
    add("GB_HIGH", 'h1408, 1, "RW", 4, 'hFF);
    add("GB_LOW", 'h140C, 1, "RW", 0, 'hFF);
    add("GB_CALM", 'h1410, 1, "RW", 4, 'hF);
    add("GB_SEVERE", 'h1414, 1, "RW", 0, 'h7);
    add("GB_MIN", 'h1418, 1, "RW", 0, 'h3);
    add("GB_MAX", 'h141C, 1, "RW", 0, 'h3);
    add("GB_STEP", 'h1420, 1, "RW", 0, 'h1F);
    add("GB_PERIOD_LEFT", 'h1424, 1, "RO", 0, 'h1FF);
    add("GB_SEVERE_FLAGS", 'h1428, 1, "RO", 0, 'hFFFF);
    add("GB_LEVELS", 'h142C, 1, "RO", 0, 'hFFFF_FFFF);
    add("GB_VLEVELS", 'h1430, NV > 16 ? NV / 16 : 1, "RO", 0, NV > 16 ? 32'hFFFF_FFFF : 32'((1 << (2 * NV)) - 1));
    add("GB_COUNT", 'h1440, NCLUSTER, "RO", 0, 'hFF);
    add("GB_CALM_COUNT", 'h1480, NCLUSTER, "RO", 0, 'hF);
    add("GB_RAISES", 'h14C0, NCLUSTER, "WC", 0, 'hFFFF);
    add("GB_LOWERS", 'h1500, NCLUSTER, "WC", 0, 'hFFFF);
    add("GB_EST_SCALE", 'h1600, 48, "RW", 1024, 'hFFF, 1);
    add("ALLOC_VSQ_GB", 'h1700, 48, "RW", 0, 'hFFFF, 1);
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
      error($sformatf("header lists 0x%04x as %s, the specification leaves it unmapped", addr, listed.name));
    else if (index >= 0 && !found)
      error($sformatf("header leaves 0x%04x unmapped, the specification lists %s", addr, map[index].name));
    else if (index >= 0 && (listed.name != map[index].name || listed.access != map[index].access ||
                            listed.bits != map[index].bits))
      error($sformatf("header lists 0x%04x as %s %s bits 0x%08x, the specification as %s %s bits 0x%08x", addr,
                      listed.name, listed.access, listed.bits, map[index].name, map[index].access,
                      map[index].bits));
  endfunction

  // Read every word: unmapped words answer PSLVERR, live words are compared when asked
  task read_page(string what, bit live);
    int index;
    int element;
    logic [31:0] value;
    bit slverr;
    note($sformatf("every word of the page read, %s", what));
    for (int unsigned addr = PAGE; addr < PAGE_END; addr += 4) begin
      index = find(addr, element);
      env.apb.read(14'(addr), value, slverr);
      if (index < 0) begin
        if (!slverr) error($sformatf("read of unmapped 0x%04x did not answer PSLVERR", addr));
        check_eq($sformatf("read data of unmapped 0x%04x", addr), value, 0);
      end else begin
        if (slverr) error($sformatf("read of %s[%0d] answered PSLVERR", map[index].name, element));
        if (live || map[index].access != "RO")
          check_eq($sformatf("%s[%0d] %s", map[index].name, element, what), value, map[index].reset);
      end
    end
  endtask

  // All ones into every word: settings read back their bits, table parts their active copy
  task write_page();
    int index;
    int element;
    logic [31:0] value;
    bit slverr;
    note("every word of the page written with all ones");
    for (int unsigned addr = PAGE; addr < PAGE_END; addr += 4) begin
      index = find(addr, element);
      check_header(addr, index);
      env.apb.write(14'(addr), 32'hFFFF_FFFF, slverr);
      if (index < 0) begin
        if (!slverr) error($sformatf("write of unmapped 0x%04x did not answer PSLVERR", addr));
        continue;
      end
      if (slverr != (map[index].access == "RO"))
        error($sformatf("write of %s[%0d] (%s): PSLVERR %0d", map[index].name, element, map[index].access,
                        slverr));
      if (map[index].access == "RO") continue;
      env.apb.read(14'(addr), value, slverr);
      if (map[index].access == "WC")
        check_eq($sformatf("%s[%0d] after a clear", map[index].name, element), value, 0);
      else if (map[index].table_part)
        check_eq($sformatf("%s[%0d] before the commit", map[index].name, element), value, map[index].reset);
      else begin
        check_eq($sformatf("%s[%0d] after all ones", map[index].name, element), value, map[index].bits);
        env.apb.write(14'(addr), map[index].reset, slverr);
        if (slverr) error($sformatf("%s[%0d] not restored", map[index].name, element));
      end
    end
  endtask

  // Commit the table parts and compare every element with the value written
  task commit_tables(string what, bit ones);
    int index;
    int element;
    logic [31:0] value;
    bit slverr;
    note($sformatf("table parts committed, %s", what));
    write("LIM_COMMIT", 1);
    env.wait_tick(boundary(next_epoch(4)) + 4);
    for (int unsigned addr = 'h1600; addr < PAGE_END; addr += 4) begin
      index = find(addr, element);
      if (index < 0) continue;
      env.apb.read(14'(addr), value, slverr);
      check_eq($sformatf("%s[%0d] %s", map[index].name, element, what), value,
               ones ? map[index].bits : map[index].reset);
    end
  endtask

  // Write the reset value back into every table element
  task restore_tables();
    bit slverr;
    foreach (map[i]) begin
      if (!map[i].table_part) continue;
      for (int e = 0; e < map[i].count; e++) begin
        env.apb.write(14'(map[i].addr + 4 * e), map[i].reset, slverr);
        if (slverr) error($sformatf("%s[%0d] refused its reset value", map[i].name, e));
      end
    end
  endtask

  // Unprivileged writes of every writable kind are refused
  task unprivileged();
    bit slverr;
    note("unprivileged writes");
    foreach (map[i]) begin
      if (map[i].access == "RO") continue;
      env.apb.write(14'(map[i].addr), map[i].bits, slverr, 4'hf, 0);
      if (!slverr) error($sformatf("unprivileged write of %s was served", map[i].name));
    end
  endtask

  // LOCK.EST refuses GB_EST_SCALE, LOCK.ALLOC refuses ALLOC_VSQ_GB
  task lock_tables();
    note("LOCK.EST, then LOCK.ALLOC");
    write("LOCK", 32'h1 << LOCK_EST);
    write("GB_EST_SCALE", 7, 3, 1);
    write("ALLOC_VSQ_GB", 7, 3, 0);
    write("GB_CTRL", 1);
    write("GB_CTRL", 0);
    write("LOCK", 32'h1 << LOCK_ALLOC);
    write("ALLOC_VSQ_GB", 8, 4, 1);
    write("GB_RAISES", 0, 2);
  endtask

  virtual task run();
    logic [31:0] value;
    build_map();

    // GB_STEP is written only after the sequencer's start-up gap
    env.wait_tick(tick_of(400));
    read_page("after reset", 1);
    write_page();
    read_page("after the writes", 0);
    commit_tables("all ones", 1);
    restore_tables();
    commit_tables("reset values", 0);
    unprivileged();
    read_page("after the unprivileged writes", 0);

    note("IRQ_ENABLE.GB_MAX_RAISE");
    write("IRQ_ENABLE", 32'h1 << GB_MAX_RAISE);
    read("IRQ_ENABLE", value);
    check_eq("IRQ_ENABLE bit 12", value, 32'h1 << GB_MAX_RAISE);
    write("IRQ_ENABLE", 0);
    lock_tables();
  endtask

endclass
