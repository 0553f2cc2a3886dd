// Access phases in cycle 0 after a setup phase in reset or a transfer held through reset
class test_spec_apb_reset_hold extends lat_test_base;

  localparam logic [31:0] ENABLE_BEFORE = 32'h155;
  localparam logic [31:0] ENABLE_HELD = 32'h2AA;

  longint unsigned reset_cycles;
  longint unsigned access_cycles;
  int cases;

  virtual function void configure();
    env.adc.enable = 0;
    env.therm_enable = 0;
    fork
      watch_response();
    join_none
  endfunction

  // Check the response in every reset cycle just before the rising edge, where the agent samples
  task watch_response();
    forever begin
      @(negedge env.vif.clk);
      #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS);
      if (env.vif.rst_n === 1'b1) continue;
      reset_cycles++;
      if (env.vif.psel === 1'b1 && env.vif.penable === 1'b1) access_cycles++;
      if (env.vif.pready !== 1'b0 || env.vif.pslverr !== 1'b0 || env.vif.prdata !== '0)
        error($sformatf("reset cycle: PREADY %b PSLVERR %b PRDATA 0x%08x, expected all 0",
                        env.vif.pready, env.vif.pslverr, env.vif.prdata));
    end
  endtask

  // One transfer whose access phase is cycle 0, then the state read back
  task refused(string label, bit write_access, string reg_name, bit hold, int setup_offset,
               int reset_cycles);
    longint unsigned from;
    logic [31:0] data;
    logic [31:0] value;
    bit slverr;

    // Leave IRQ_ENABLE away from its reset value before the reset
    write("IRQ_ENABLE", ENABLE_BEFORE);
    from = env.tick + 4;
    env.reset_at(from, reset_cycles);
    env.apb.hold_through_reset = hold;
    if (write_access)
      env.apb.write(14'(reg_addr(reg_name)), ENABLE_HELD, slverr, 4'hf, -1,
                    from + longint'(setup_offset));
    else env.apb.read(14'(reg_addr(reg_name)), data, slverr, -1, from + longint'(setup_offset));
    env.apb.hold_through_reset = 0;
    cases++;

    // The access phase must have been cycle 0
    if (env.apb.last_aborted) error($sformatf("%s: transfer dropped", label));
    else if (env.apb.last_tick != env.reset_release_tick)
      error($sformatf("%s: access phase in tick %0d, cycle 0 is tick %0d", label, env.apb.last_tick,
                      env.reset_release_tick));
    note($sformatf("%s: access phase in cycle 0 after %0d held reset cycles, PSLVERR %0d", label,
                   env.apb.last_held_cycles, slverr));
    if (hold && env.apb.last_held_cycles == 0) error($sformatf("%s: no access phase held in reset",
                                                               label));
    check_eq($sformatf("%s: PSLVERR", label), slverr, 1);
    if (!write_access) check_eq($sformatf("%s: PRDATA", label), data, 0);

    // Nothing changed: IRQ_ENABLE and LOCK at their reset values and LOCK still writable
    read("IRQ_ENABLE", value);
    check_eq($sformatf("%s: IRQ_ENABLE after", label), value, reset_value("IRQ_ENABLE"));
    read("LOCK", value);
    check_eq($sformatf("%s: LOCK after", label), value, reset_value("LOCK"));
    write("IRQ_ENABLE", ENABLE_BEFORE);
    read("IRQ_ENABLE", value);
    check_eq($sformatf("%s: IRQ_ENABLE served after", label), value, ENABLE_BEFORE);
    write("IRQ_ENABLE", 0);
    env.wait_cycles(20);
  endtask

  virtual task run();
    // Setup phase in the last reset cycle
    refused("write set up in the last reset cycle", 1, "IRQ_ENABLE", 0, 3, 4);
    refused("read set up in the last reset cycle", 0, "IRQ_ENABLE", 0, 3, 4);
    refused("read of ID set up in the last reset cycle", 0, "ID", 0, 3, 4);

    // Setup phase in the first reset cycle, access phase held from the next into cycle 0
    refused("write held from reset", 1, "IRQ_ENABLE", 1, 0, 4);
    refused("read held from reset", 0, "IRQ_ENABLE", 1, 0, 4);
    refused("read of ID held from reset", 0, "ID", 1, 1, 5);
    refused("LOCK write held from reset", 1, "LOCK", 1, 2, 6);

    // Setup phase before reset, access phase held through every reset cycle
    refused("write held from before reset", 1, "IRQ_ENABLE", 1, -1, 3);
    refused("read of ID held from before reset", 0, "ID", 1, -1, 3);

    note($sformatf("%0d cases, %0d reset cycles with the response checked, %0d with an access phase",
                   cases, reset_cycles, access_cycles));
    if (access_cycles < 15) error("too few access phases driven in reset cycles");
  endtask

endclass
