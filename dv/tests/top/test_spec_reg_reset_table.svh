// Register reset values from the register tables of the specification
class test_spec_reg_reset_table extends lat_test_base;

  // Keep sensor traffic off so that the live words hold their reset values
  virtual function void configure();
    env.adc.enable   = 0;
    env.therm_enable = 0;
  endfunction

  virtual task run();
    string path;
    string name;
    string value_text;
    string kind;
    int fd;
    int fields;
    int unsigned addr;
    logic [31:0] expected;
    logic [31:0] value;
    longint unsigned setup_cycle;
    bit slverr;
    int checked;
    int mismatches;

    // Take the elements in the order the pre script gives, live words first
    if (!$value$plusargs("CASE_DIR=%s", path)) path = ".";
    path = {path, "/spec_resets.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(fd)) begin
      fields = $fscanf(fd, "%h %s %s %s\n", addr, value_text, name, kind);
      if (fields <= 0) break;
      if (fields != 4) begin
        error($sformatf("%s: line %0d cannot be parsed", path, checked + 1));
        break;
      end
      env.apb.read(14'(addr), value, slverr);
      setup_cycle = env.apb.last_setup_tick - env.reset_release_tick;

      // The timebase low word reads the cycle of the setup phase
      if (value_text == "T") expected = 32'(setup_cycle);
      else expected = 32'(value_text.atohex());
      checked++;
      if (slverr) error($sformatf("read %s at 0x%03x answered PSLVERR", name, addr));
      else if (value !== expected) begin
        mismatches++;
        error($sformatf("%s at 0x%03x read in cycle %0d: expected 0x%08x from the register table, seen 0x%08x",
                        name, addr, setup_cycle, expected, value));
      end
      // Live words change on their own from the first estimate (epoch 1, cycle 292) on
      if (kind == "live" && setup_cycle >= 1024 + 292)
        error($sformatf("%s read in cycle %0d, after the first result", name, setup_cycle));
      if (name == "DVFS_STATUS" && setup_cycle >= 300)
        error($sformatf("DVFS_STATUS read in cycle %0d, after the start-up gap", setup_cycle));
    end
    $fclose(fd);
    if (checked < 500) error($sformatf("only %0d register elements in %s", checked, path));
    note($sformatf("%0d register elements read against the register tables, %0d differ", checked,
                   mismatches));
  endtask

endclass
