// APB response outputs in every cycle of mixed transfers, idle cycles and resets
class test_apb_bus_cycles extends lat_test_base;

  localparam int TRANSFERS = 1500;

  // Kinds of transfer
  typedef enum int {
    READ_ENABLE,
    WRITE_ENABLE,
    READ_ID,
    READ_SHADOWED,
    WRITE_SHADOWED,
    READ_WO,
    READ_PENDING,
    WRITE_RO,
    WRITE_UNPRIVILEGED,
    READ_UNPRIVILEGED,
    READ_UNMAPPED,
    WRITE_UNMAPPED
  } kind_e;

  lat_rng pick;
  int unsigned unmapped[$];
  logic [31:0] enable_model;
  longint unsigned model_reset_seen;

  // Monitor counts by cycle kind
  longint unsigned seen_idle;
  longint unsigned seen_setup;
  longint unsigned seen_read_access;
  longint unsigned seen_write_access;
  longint unsigned seen_error_access;
  longint unsigned seen_reset;
  longint unsigned seen_reset_access;
  longint unsigned seen_ready;

  // Driver counts
  int served_reads;
  int served_writes;
  int refused;
  int refused_in_reset;
  int dropped;
  int back_to_back;
  bit done;

  virtual function void configure();
    env.log_codes = 0;
    env.log_ports = 0;
    pick = new(env.seed ^ 64'h5A17);
  endfunction

  // Word addresses that no register of the header maps
  function void find_unmapped();
    reg_info_t info;
    bit mapped[int unsigned];
    for (int index = 0; index < NREGS; index++) begin
      info = reg_info(index);
      for (int element = 0; element < int'(info.count); element++)
        mapped[info.addr + info.stride * element] = 1;
    end
    for (int unsigned addr = 0; addr < 4096; addr += 4)
      if (!mapped.exists(addr)) unmapped.push_back(addr);
  endfunction

  // Check the response outputs in every cycle, just before the rising edge
  task monitor();
    logic psel;
    logic penable;
    logic pwrite;
    logic rst_n;
    logic want_ready;
    forever begin
      @(negedge env.vif.clk);
      #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS);
      if (done) return;
      psel = env.vif.psel;
      penable = env.vif.penable;
      pwrite = env.vif.pwrite;
      rst_n = env.vif.rst_n;
      want_ready = psel & penable & rst_n;
      if (env.vif.pready !== want_ready)
        error($sformatf("o_pready %b with PSEL %b PENABLE %b reset %b", env.vif.pready, psel,
                        penable, !rst_n));
      if (env.vif.pready === 1'b1) seen_ready++;

      // A reset cycle with an access phase is left to the pready check
      if (rst_n !== 1'b1) begin
        seen_reset++;
        if (psel && penable) begin
          seen_reset_access++;
          continue;
        end
      end
      if (!(psel && penable)) begin
        if (psel) seen_setup++;
        else if (rst_n === 1'b1) seen_idle++;
        if (env.vif.prdata !== 32'h0)
          error($sformatf("o_prdata 0x%08x outside an access phase (PSEL %b)", env.vif.prdata,
                          psel));
        if (env.vif.pslverr !== 1'b0)
          error($sformatf("o_pslverr %b outside an access phase (PSEL %b)", env.vif.pslverr, psel));
        continue;
      end
      if (env.vif.pslverr === 1'b1) begin
        seen_error_access++;
        if (env.vif.prdata !== 32'h0)
          error($sformatf("o_prdata 0x%08x in an access phase that answers PSLVERR",
                          env.vif.prdata));
      end else if (pwrite) begin
        seen_write_access++;
        if (env.vif.prdata !== 32'h0)
          error($sformatf("o_prdata 0x%08x in the access phase of a served write", env.vif.prdata));
      end else seen_read_access++;
    end
  endtask

  // Reset the model once for every reset cycle that the driver has passed
  function void follow_reset();
    if (env.vif.rst_n !== 1'b1) begin
      enable_model = reset_value("IRQ_ENABLE");
      model_reset_seen++;
    end
  endfunction

  // Drive inputs just after the falling edge of the next tick
  task next_tick();
    @(negedge env.vif.clk);
    #1;
    follow_reset();
  endtask

  function logic [31:0] lane_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // One transfer, setup phase in the next tick
  task transfer(kind_e kind);
    bit write;
    logic [13:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [2:0] prot;
    logic [31:0] want_data;
    bit want_error;
    bit setup_in_reset;
    int element;
    string what;

    write = 0;
    strb = 4'h0;
    prot = 3'b001;
    wdata = 32'(pick.next());
    want_data = 32'h0;
    want_error = 0;
    case (kind)
      READ_ENABLE, WRITE_ENABLE: addr = 14'(reg_addr("IRQ_ENABLE"));
      READ_ID: addr = 14'(reg_addr("ID"));
      READ_SHADOWED, WRITE_SHADOWED: begin
        element = pick.range(0, NA - 1);
        addr = 14'(reg_addr("ALLOC_WEIGHT", element));
      end
      READ_WO: addr = 14'(reg_addr("LIM_COMMIT"));
      READ_PENDING: addr = 14'(reg_addr("LIM_PENDING"));
      WRITE_RO: addr = 14'(reg_addr(pick.chance(500) ? "ID" : "LIM_PENDING"));
      WRITE_UNPRIVILEGED, READ_UNPRIVILEGED: addr = 14'(reg_addr("IRQ_ENABLE"));
      default: addr = 14'(unmapped[pick.range(0, unmapped.size() - 1)]);
    endcase

    // The two low address bits are ignored
    addr[1:0] = 2'(pick.range(0, 3));
    write = kind inside {WRITE_ENABLE, WRITE_SHADOWED, WRITE_RO, WRITE_UNPRIVILEGED,
                         WRITE_UNMAPPED};
    if (write) strb = pick.chance(700) ? 4'hf : 4'(pick.range(0, 15));
    if (kind inside {WRITE_UNPRIVILEGED, READ_UNPRIVILEGED}) prot = 3'(pick.range(0, 3)) << 1;
    else if (pick.chance(300)) prot = 3'(pick.range(0, 3)) << 1 | 3'b001;

    // Setup phase
    next_tick();
    setup_in_reset = env.vif.rst_n !== 1'b1;
    case (kind)
      READ_ENABLE, READ_UNPRIVILEGED: want_data = enable_model;
      READ_ID: want_data = reset_value("ID");
      READ_SHADOWED: want_data = reset_value("ALLOC_WEIGHT", element);
      READ_WO, READ_PENDING: want_data = 32'h0;
      default: ;
    endcase
    want_error = setup_in_reset || kind inside {WRITE_RO, WRITE_UNPRIVILEGED, READ_UNMAPPED,
                                                WRITE_UNMAPPED};
    if (want_error) want_data = 32'h0;
    env.vif.psel = 1'b1;
    env.vif.penable = 1'b0;
    env.vif.pwrite = write;
    env.vif.paddr = addr;
    env.vif.pwdata = wdata;
    env.vif.pstrb = strb;
    env.vif.pprot = prot;

    // Access phase, sampled where the monitor samples
    next_tick();
    env.vif.penable = 1'b1;
    #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS - 1);
    what = $sformatf("%s 0x%03x (%s, setup %0s reset)", write ? "write" : "read", addr, kind.name(),
                     setup_in_reset ? "in" : "out of");
    if (env.vif.rst_n !== 1'b1) begin
      dropped++;
      return;
    end
    if (env.vif.pslverr !== want_error)
      error($sformatf("%s: PSLVERR %b, expected %0d", what, env.vif.pslverr, want_error));
    if (!write && env.vif.prdata !== want_data)
      error($sformatf("%s: read 0x%08x, expected 0x%08x", what, env.vif.prdata, want_data));
    if (want_error) begin
      refused++;
      if (setup_in_reset) refused_in_reset++;
    end else if (write) served_writes++;
    else served_reads++;

    // A served write completes at the edge that ends its access phase
    if (kind == WRITE_ENABLE && !want_error)
      enable_model = (enable_model & ~lane_mask(strb))
          | (wdata & lane_mask(strb) & reg_info(reg_index("IRQ_ENABLE")).bits);
  endtask

  task idle_tick();
    next_tick();
    env.apb.idle();
  endtask

  virtual task run();
    kind_e kind;
    int gap;
    longint unsigned reset_from;

    find_unmapped();
    note($sformatf("%0d unmapped word addresses", unmapped.size()));
    enable_model = reset_value("IRQ_ENABLE");

    // Take the bus from the agent
    while (env.apb.busy) env.wait_cycles(1);
    env.apb.busy = 1;
    fork
      monitor();
    join_none

    for (int i = 0; i < TRANSFERS; i++) begin
      // Resets of one to three cycles, some over a setup or access phase
      if (i > 0 && i % 150 == 0) begin
        reset_from = env.tick + 1 + longint'(pick.range(0, 3));
        env.reset_at(reset_from, pick.range(1, 3));
      end
      gap = pick.chance(400) ? 0 : pick.range(1, 4);
      if (gap == 0 && i > 0) back_to_back++;
      repeat (gap) idle_tick();
      kind = kind_e'(pick.range(0, int'(WRITE_UNMAPPED)));
      transfer(kind);
    end
    repeat (5) idle_tick();
    done = 1;
    env.wait_cycles(2);
    env.apb.busy = 0;

    note($sformatf("%0d served reads, %0d served writes, %0d refused (%0d set up in reset)",
                   served_reads, served_writes, refused, refused_in_reset));
    note($sformatf("%0d dropped in reset, %0d set up right after an access phase", dropped,
                   back_to_back));
    note($sformatf("cycles: %0d idle, %0d setup, %0d read access, %0d write access", seen_idle,
                   seen_setup, seen_read_access, seen_write_access));
    note($sformatf("cycles: %0d refused access, %0d reset (%0d with an access phase), %0d ready",
                   seen_error_access, seen_reset, seen_reset_access, seen_ready));
    if (served_reads < 100 || served_writes < 100 || refused < 100 || back_to_back < 100)
      error("too few transfers of some kind");
    if (refused_in_reset == 0) error("no transfer was set up in a reset cycle");
    if (seen_reset_access == 0) error("no access phase fell in a reset cycle");
    if (seen_idle < 100 || seen_setup < 100) error("too few idle or setup cycles");
  endtask

endclass
