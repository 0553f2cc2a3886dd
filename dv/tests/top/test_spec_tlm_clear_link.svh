// Telemetry status words and their IRQ_STATUS bits cleared apart
class test_spec_tlm_clear_link extends lat_test_base;

  localparam int EPOCH = 1024;
  localparam int MISSING_LO_CORE = 3;
  localparam int MISSING_HI_CORE = 40;
  localparam int OOS_LO_CORE = 9;
  localparam int OOS_HI_CORE = 57;
  localparam logic [31:0] TLM_BITS = 32'h3;

  virtual function void configure();
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  task expect_reg(string label, string name, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] value;
    read(name, value);
    check_eq($sformatf("%s: %s", label, name), value & mask, expected);
  endtask

  // Every status word and both IRQ_STATUS bits against the expected values
  task expect_all(string label, bit words, logic [1:0] irq_bits);
    expect_reg(label, "TLM_MISSING_LO", words ? 32'h1 << MISSING_LO_CORE : 0);
    expect_reg(label, "TLM_MISSING_HI", words ? 32'h1 << (MISSING_HI_CORE - 32) : 0);
    expect_reg(label, "TLM_OOS_LO", words ? 32'h1 << OOS_LO_CORE : 0);
    expect_reg(label, "TLM_OOS_HI", words ? 32'h1 << (OOS_HI_CORE - 32) : 0);
    expect_reg(label, "IRQ_STATUS", 32'(irq_bits), TLM_BITS);
  endtask

  task clear_words();
    write("TLM_MISSING_LO", 32'hFFFF_FFFF);
    write("TLM_MISSING_HI", 32'hFFFF_FFFF);
    write("TLM_OOS_LO", 32'hFFFF_FFFF);
    write("TLM_OOS_HI", 32'hFFFF_FFFF);
  endtask

  // Plant one missing beat and one out-of-slot valid per word in the next epoch and wait past them
  task plant_epoch();
    longint unsigned base;
    base = (env.cycle / EPOCH + 1) * EPOCH;
    note($sformatf("missing and out-of-slot beats in the epoch at cycle %0d", base));
    env.cores.skip_beat[MISSING_LO_CORE][1] = 1;
    env.cores.skip_beat[MISSING_HI_CORE][2] = 1;
    env.schedule_oos_beat(OOS_LO_CORE, tick_of(base + 500));
    env.schedule_oos_beat(OOS_HI_CORE, tick_of(base + 40));
    env.wait_tick(tick_of(base + 760));
  endtask

  virtual task run();
    // Start from clear words and bits once the bench sends its beats
    while (env.cycle < 2 * EPOCH + 300) env.wait_cycles(1);
    clear_words();
    write("IRQ_STATUS", TLM_BITS);
    expect_all("start", 0, 2'b00);
    write("IRQ_ENABLE", TLM_BITS);

    // Clear the IRQ_STATUS bits one at a time, the words stay set
    plant_epoch();
    expect_all("both set", 1, 2'b11);
    write("IRQ_STATUS", 32'h1);
    expect_all("after clearing IRQ_STATUS bit 0", 1, 2'b10);
    if (env.vif.irq !== 1'b1) error("o_irq fell with IRQ_STATUS bit 1 still set");
    write("IRQ_STATUS", 32'h2);
    expect_all("after clearing IRQ_STATUS bit 1", 1, 2'b00);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) error("o_irq is high with both IRQ_STATUS bits clear");

    // Clear the words, the IRQ_STATUS bits stay clear and o_irq low
    clear_words();
    expect_all("after clearing the words", 0, 2'b00);

    // Set both again and clear the words first, the IRQ_STATUS bits and o_irq stay up
    plant_epoch();
    expect_all("both set again", 1, 2'b11);
    write("TLM_MISSING_LO", 32'h1 << MISSING_LO_CORE);
    write("TLM_MISSING_HI", 32'h1 << (MISSING_HI_CORE - 32));
    expect_reg("after clearing the missing words", "IRQ_STATUS", 32'h3, TLM_BITS);
    write("TLM_OOS_LO", 32'h1 << OOS_LO_CORE);
    write("TLM_OOS_HI", 32'h1 << (OOS_HI_CORE - 32));
    expect_all("after clearing every word", 0, 2'b11);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b1) error("o_irq fell after the words alone were cleared");

    // Then the IRQ_STATUS bits
    write("IRQ_STATUS", TLM_BITS);
    expect_all("after clearing both IRQ_STATUS bits", 0, 2'b00);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) error("o_irq is high after every clear");
  endtask

endclass
