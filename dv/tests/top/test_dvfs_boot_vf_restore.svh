// VF entry 0 lowered after the PLL boot locks and written back before the enable
class test_dvfs_boot_vf_restore extends lat_test_base;

  localparam int TARGET = 3;

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
    env.max_ticks = 96 * 1024;
  endfunction

  // Poll DVFS_STATUS until the sequencer is idle
  task wait_idle(longint unsigned limit, string what);
    logic [31:0] value;
    do begin
      env.wait_cycles(16);
      read("DVFS_STATUS", value);
    end while (value[0] && env.cycle < limit);
    if (value[0]) error($sformatf("DVFS_STATUS still busy at cycle %0d (%s)", env.cycle, what));
  endtask

  // True when every regulator and PLL reads the target index
  task at_target(output bit reached, output string text);
    logic [31:0] value;
    reached = 1;
    text = "";
    for (int d = 0; d < NV; d++) begin
      read("DVFS_VIDX", value, d);
      text = {text, $sformatf(" V%0d=%0d", d, value)};
      if (value != TARGET) reached = 0;
    end
    for (int f = 0; f < NF; f++) begin
      read("DVFS_FIDX", value, f);
      text = {text, $sformatf(" F%0d=%0d", f, value)};
      if (value != TARGET) reached = 0;
    end
  endtask

  virtual task run();
    vf_entry_t original;
    vf_entry_t lowered;
    logic [31:0] value;
    longint unsigned enabled;
    longint unsigned bound;
    int timeout;
    int gap;
    bit reached;
    string text;

    // Bound from the enable: the manual targets in force within two epochs, the regulator's
    // boot handshake, the epoch it blocks, then the regulator raise and the PLL raises, each
    // handshake back in Idle within 6T + G cycles
    timeout = int'(reset_value("DVFS_VREG_TIMEOUT"));
    if (int'(reset_value("DVFS_PLL_TIMEOUT")) > timeout) timeout = int'(reset_value("DVFS_PLL_TIMEOUT"));
    gap = int'(reset_value("DVFS_REQ_GAP"));
    bound = 3 * EPOCH_CYCLES + 3 * (6 * timeout + gap) + 8;
    note($sformatf("bound %0d cycles from the enable (T %0d, G %0d)", bound, timeout, gap));

    // Boot the PLLs with one enabled write, as dvfs_boot_vf_rewrite does
    wait_idle(2000, "after reset");
    write("DVFS_CTRL", 1);
    write("DVFS_CTRL", 0);
    wait_idle(6000, "after the boot locks");

    // Lower vf[0].fcode below the locked PLLs, then write the entry back
    original = env.safety.vf[0];
    lowered = original;
    lowered.fcode = original.fcode - 8'd8;
    write("DVFS_VF", {16'h0, lowered.vcode, lowered.fcode}, 0);
    note($sformatf("DVFS_VF[0] lowered to fcode 0x%0h", lowered.fcode));
    env.wait_cycles(50);
    write("DVFS_VF", {16'h0, original.vcode, original.fcode}, 0);
    read("DVFS_VF", value, 0);
    check_eq("DVFS_VF[0] written back", value & 32'hFFFF, {16'h0, original.vcode, original.fcode});
    note($sformatf("DVFS_VF[0] written back to 0x%04x", value & 32'hFFFF));

    // Ask for P-state TARGET everywhere and enable
    write("ALLOC_MANUAL", 1);
    for (int k = 0; k < NA; k++) write("ALLOC_MANUAL_TARGET", TARGET, k);
    write("LIM_COMMIT", 1);
    write("DVFS_CTRL", 1);
    enabled = env.apb.last_tick;

    // Poll the indices until every domain is at the target or the bound has passed
    do begin
      env.wait_cycles(64);
      at_target(reached, text);
    end while (!reached && env.tick < enabled + bound);
    note($sformatf("%0d cycles after the enable:%s", env.tick - enabled, text));
    if (!reached)
      error($sformatf("not every domain at P-state %0d within %0d cycles of the enable:%s", TARGET,
                      bound, text));
    read("DVFS_VREG_ERR_LO", value);
    check_eq("DVFS_VREG_ERR_LO", value, 0);
    read("DVFS_PLL_ERR_LO", value);
    check_eq("DVFS_PLL_ERR_LO", value, 0);
  endtask

endclass
