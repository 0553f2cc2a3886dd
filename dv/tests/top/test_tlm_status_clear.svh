// Telemetry status clear
class test_tlm_status_clear extends lat_test_base;

  localparam int EPOCH = 1024;
  localparam int WORD = 32;

  // Missing beats of cores 3, 12, 40 and 47, and out-of-slot valids of cores 9, 20, 33 and 57
  localparam logic [63:0] MISSING = 64'h0000_8100_0000_1008;
  localparam logic [63:0] OOS = 64'h0200_0002_0010_0200;

  logic [63:0] missing_seen;
  logic [63:0] oos_seen;

  virtual function void configure();
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  task expect_reg(string name, logic [31:0] expected);
    logic [31:0] value;
    read(name, value);
    check_eq(name, value, expected);
  endtask

  // Compare all four status words with the expected bits per core
  task expect_status(string when);
    note($sformatf("expect missing %016x, out-of-slot %016x %s", missing_seen, oos_seen, when));
    expect_reg("TLM_MISSING_LO", missing_seen[WORD-1:0]);
    expect_reg("TLM_MISSING_HI", missing_seen[2*WORD-1:WORD]);
    expect_reg("TLM_OOS_LO", oos_seen[WORD-1:0]);
    expect_reg("TLM_OOS_HI", oos_seen[2*WORD-1:WORD]);
  endtask

  // Write one status word with strobes and fold the W1C rule into the expected bits
  task clear(string name, logic [31:0] data, logic [3:0] strb);
    bit slverr;
    logic [63:0] cleared;
    cleared = {32'(0), data & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}}};
    if (name == "TLM_MISSING_HI" || name == "TLM_OOS_HI") cleared = cleared << WORD;
    note($sformatf("write %s = %08x with strobes %04b", name, data, strb));
    env.apb.write(14'(reg_addr(name, 0)), data, slverr, strb);
    if (slverr) error($sformatf("write %s: PSLVERR", name));
    if (name == "TLM_MISSING_LO" || name == "TLM_MISSING_HI") missing_seen &= ~cleared;
    else oos_seen &= ~cleared;
  endtask

  virtual task run();
    longint unsigned base;
    logic [31:0] value;

    // Let the bench arm its beats, then clear what the unarmed first epochs left
    note("clear the status left by the first epochs");
    while (env.cycle < 2 * EPOCH + 300) env.wait_cycles(1);
    write("TLM_MISSING_LO", 32'hFFFF_FFFF);
    write("TLM_MISSING_HI", 32'hFFFF_FFFF);
    write("TLM_OOS_LO", 32'hFFFF_FFFF);
    write("TLM_OOS_HI", 32'hFFFF_FFFF);
    write("IRQ_STATUS", 32'h3);
    missing_seen = '0;
    oos_seen = '0;
    expect_status("after the full clear");

    // Plant the beats of the next epoch
    base = (env.cycle / EPOCH + 1) * EPOCH;
    note($sformatf("missing and out-of-slot beats in the epoch at cycle %0d", base));
    env.cores.skip_beat[3][1] = 1;
    env.cores.skip_beat[12][0] = 1;
    env.cores.skip_beat[40][2] = 1;
    env.cores.skip_beat[47][3] = 1;
    env.schedule_oos_beat(9, tick_of(base + 500));
    env.schedule_oos_beat(20, tick_of(base + 520));
    env.schedule_oos_beat(33, tick_of(base + 700));
    env.schedule_oos_beat(57, tick_of(base + 40));

    // Read the sticky bits once the epoch's beats are done
    env.wait_tick(tick_of(base + 760));
    missing_seen = MISSING;
    oos_seen = OOS;
    expect_status("after the planted beats");
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.TLM_MISSING", value[0], 1);
    check_eq("IRQ_STATUS.TLM_OOS", value[1], 1);

    // Clear one bit of each word, the others and the other words stay
    note("clear one bit per word");
    clear("TLM_MISSING_LO", 32'h0000_0008, 4'hF);
    expect_status("after clearing core 3 missing");
    clear("TLM_MISSING_HI", 32'h0000_8000, 4'hF);
    expect_status("after clearing core 47 missing");
    clear("TLM_OOS_LO", 32'h0010_0000, 4'hF);
    expect_status("after clearing core 20 out-of-slot");
    clear("TLM_OOS_HI", 32'h0000_0002, 4'hF);
    expect_status("after clearing core 33 out-of-slot");

    // Write zeros and ones in unstrobed lanes, which leave every bit
    note("writes that clear nothing");
    clear("TLM_MISSING_LO", 32'h0000_0000, 4'hF);
    clear("TLM_MISSING_LO", 32'hFFFF_FFFF, 4'b1101);
    clear("TLM_MISSING_HI", 32'hFFFF_FFFF, 4'b1101);
    clear("TLM_OOS_LO", 32'hFFFF_FFFF, 4'b1101);
    clear("TLM_OOS_HI", 32'hFFFF_FFFF, 4'b0111);
    if (missing_seen != 64'h0000_0100_0000_1000 || oos_seen != 64'h0200_0000_0000_0200)
      error("the unstrobed writes were expected to keep one bit per word");
    expect_status("after the writes that clear nothing");

    // Clear the remaining bits with all ones
    note("clear the remaining bits");
    clear("TLM_MISSING_LO", 32'hFFFF_FFFF, 4'hF);
    clear("TLM_MISSING_HI", 32'hFFFF_FFFF, 4'hF);
    clear("TLM_OOS_LO", 32'hFFFF_FFFF, 4'hF);
    clear("TLM_OOS_HI", 32'hFFFF_FFFF, 4'hF);
    expect_status("after the final clear");
  endtask

endclass
