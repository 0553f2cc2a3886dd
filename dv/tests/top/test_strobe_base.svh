// Clear strobe test helpers
virtual class test_strobe_base extends test_evt_base;

  lat_rng pick;

  // Write one element with a strobe and a protection, setup phase in an exact tick
  task write_strobed(string name, int element, logic [31:0] data, logic [3:0] strb,
                     longint unsigned setup_tick, int prot = -1, bit expect_error = 0);
    bit slverr;
    env.apb.write(14'(reg_addr(name, element)), data, slverr, strb, prot, setup_tick);
    if (slverr != expect_error)
      error($sformatf("write %s[%0d] = 0x%08x strobe %b at tick %0d: PSLVERR %0d, expected %0d",
                      name, element, data, strb, setup_tick, slverr, expect_error));
  endtask

  // Drive the access phase of the transfer set up in the tick before and log it
  task access_phase(bit write, logic [13:0] addr, logic [31:0] data, logic [3:0] strb,
                    logic [2:0] prot, longint unsigned setup_tick, output logic [31:0] rdata,
                    output bit slverr);
    apb_xfer_t xfer;
    @(negedge env.vif.clk);
    #1;
    env.vif.penable = 1'b1;
    #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS - 1);
    if (env.vif.pready !== 1'b1)
      error($sformatf("%s of 0x%03x: no PREADY in its access phase", write ? "write" : "read", addr));
    rdata  = env.vif.prdata;
    slverr = env.vif.pslverr === 1'b1;
    xfer.tick = env.tick;
    xfer.write = write;
    xfer.addr = addr;
    xfer.data = write ? data : rdata;
    xfer.strb = strb;
    xfer.prot = prot;
    xfer.slverr = slverr;
    env.apb.last_setup_tick = setup_tick;
    env.apb.last_tick = env.tick;
    env.apb_done(xfer);
  endtask

  // Write, and read back to back with the read's setup phase in the write's access phase + 1
  task write_read(string write_name, int write_element, logic [31:0] data, logic [3:0] strb,
                  longint unsigned setup_tick, string read_name, int read_element,
                  output logic [31:0] value, input int prot = -1, input bit expect_error = 0);
    logic [13:0] write_addr;
    logic [13:0] read_addr;
    logic [ 2:0] write_prot;
    logic [31:0] unused;
    bit slverr;
    write_addr = 14'(reg_addr(write_name, write_element));
    read_addr = 14'(reg_addr(read_name, read_element));
    write_prot = prot < 0 ? env.apb.default_prot : 3'(prot);
    while (env.apb.busy) @(negedge env.vif.clk);
    env.apb.busy = 1;
    do begin
      @(negedge env.vif.clk);
      #1;
    end while (env.tick < setup_tick);
    if (env.tick != setup_tick)
      error($sformatf("write of %s meant for tick %0d started late", write_name, setup_tick));

    // Write
    env.vif.psel = 1'b1;
    env.vif.penable = 1'b0;
    env.vif.pwrite = 1'b1;
    env.vif.paddr = write_addr;
    env.vif.pwdata = data;
    env.vif.pstrb = strb;
    env.vif.pprot = write_prot;
    access_phase(1, write_addr, data, strb, write_prot, setup_tick, unused, slverr);
    if (slverr != expect_error)
      error($sformatf("write %s[%0d] = 0x%08x strobe %b: PSLVERR %0d, expected %0d", write_name,
                      write_element, data, strb, slverr, expect_error));

    // Read set up in the next tick
    @(negedge env.vif.clk);
    #1;
    env.vif.psel = 1'b1;
    env.vif.penable = 1'b0;
    env.vif.pwrite = 1'b0;
    env.vif.paddr = read_addr;
    env.vif.pwdata = '0;
    env.vif.pstrb = '0;
    env.vif.pprot = env.apb.default_prot;
    access_phase(0, read_addr, 0, 4'h0, env.apb.default_prot, setup_tick + 2, value, slverr);
    if (slverr) error($sformatf("read %s[%0d]: PSLVERR", read_name, read_element));
    @(negedge env.vif.clk);
    #1;
    env.apb.idle();
    env.apb.busy = 0;
  endtask

  // Read one element with the setup phase in an exact tick
  task read_element_at(string name, int element, longint unsigned setup_tick,
                       output logic [31:0] value);
    bit slverr;
    env.apb.read(14'(reg_addr(name, element)), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("read %s[%0d] at tick %0d: PSLVERR", name, element, setup_tick));
  endtask

  // Strobe with lane set or clear, the other lanes drawn at random
  function logic [3:0] strobe_with(int lane, bit on);
    logic [3:0] strb;
    strb = 4'(pick.range(0, 15));
    strb[lane] = on;
    return strb;
  endfunction

  virtual task run();
    error("test_strobe_base is a helper class and has no test of its own");
  endtask

endclass
