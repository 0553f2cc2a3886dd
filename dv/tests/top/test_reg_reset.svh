// Register reset values
class test_reg_reset extends lat_test_base;

  // Keep sensor traffic off so that live registers hold their reset values
  virtual function void configure();
    env.adc.enable   = 0;
    env.therm_enable = 0;
  endfunction

  // Read every element of one register and compare it with the header
  task check_register(int index);
    reg_info_t info;
    logic [31:0] value;
    logic [31:0] expected;
    bit slverr;
    info = reg_info(index);
    for (int element = 0; element < int'(info.count); element++) begin
      env.apb.read(14'(info.addr + info.stride * element), value, slverr);
      expected = info.access == "WO" ? 32'h0 : reg_reset(index, element);
      if (slverr) error($sformatf("read %s[%0d] answered PSLVERR", info.name, element));
      else if (value !== expected)
        error(
            $sformatf(
            "%s[%0d] after reset: expected 0x%08x, seen 0x%08x", info.name, element, expected, value
            ));
    end
  endtask

  virtual task run();
    reg_info_t info;
    int checked;

    // Read live status words first, while no epoch result can have arrived
    note("reading status and result registers");
    for (int index = 0; index < NREGS; index++) begin
      info = reg_info(index);
      if (info.volatile_value || info.access != "RO") continue;
      check_register(index);
      checked++;
    end
    if (env.cycle >= 1024 + EST_READY_CYCLE)
      error($sformatf("status reads ran to cycle %0d, past the first result", env.cycle));

    // Then every writable register
    note("reading writable registers");
    for (int index = 0; index < NREGS; index++) begin
      info = reg_info(index);
      if (info.volatile_value || info.access == "RO") continue;
      check_register(index);
      checked++;
    end
    note($sformatf("%0d registers checked against their reset values", checked));
  endtask

endclass
