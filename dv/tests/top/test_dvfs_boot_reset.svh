// Boot P-state above 0 after a reset
class test_dvfs_boot_reset extends lat_test_base;

  int boot = 8;
  int held;

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
    void'($value$plusargs("BOOT=%d", boot));
    void'($value$plusargs("HELD=%d", held));
  endfunction

  virtual task run();
    logic [31:0] value;
    vf_entry_t entry;
    longint unsigned violations_before;

    // Hold every domain at P0 and let the regulators settle at the lowest table voltage
    write("ALLOC_MANUAL", 1);
    write("LIM_COMMIT", 1);
    write("DVFS_CTRL", 1);
    env.wait_tick(env.reset_release_tick + 2 * 1024);
    for (int d = 0; d < NV; d++)
      check_eq($sformatf("regulator %0d voltage code at P0", d), env.vreg.volt_low(d),
               env.safety.vf[0].vcode);

    // Let the regulators come out of reset at the boot voltage when the case holds it
    entry = env.safety.vf[boot];
    if (held != 0) env.vreg.boot_vcode = int'(entry.vcode);
    note($sformatf("reset with the regulators booting at voltage code %0d, boot P-state %0d written in the request gap",
                   env.vreg.boot_vcode, boot));
    violations_before = env.safety.violations;
    env.reset(4);
    for (int d = 0; d < NV; d++)
      check_eq($sformatf("regulator %0d voltage code at reset release", d), env.vreg.volt_low(d),
               held != 0 ? entry.vcode : env.safety.vf[0].vcode);

    // Set the boot P-state and enable the sequencer inside the request gap
    write("DVFS_BOOT_PSTATE", boot);
    write("DVFS_CTRL", 1);
    env.wait_tick(env.reset_release_tick + 1100);

    // Every domain is at the boot P-state before the first targets of epoch 1
    for (int f = 0; f < NF; f++)
      check_eq($sformatf("PLL %0d frequency code", f), env.pll.freq_code[f], entry.fcode);
    for (int d = 0; d < NV; d++)
      check_eq($sformatf("regulator %0d voltage code", d), env.vreg.volt_low(d), entry.vcode);
    for (int c = 0; c < NCORE; c++)
      check_eq($sformatf("core %0d P-state", c), env.vif.core_pstate[c], boot);
    for (int f = 0; f < NF; f++) begin
      read("DVFS_FIDX", value, f);
      check_eq($sformatf("DVFS_FIDX(%0d)", f), value, boot);
    end
    for (int d = 0; d < NV; d++) begin
      read("DVFS_VIDX", value, d);
      check_eq($sformatf("DVFS_VIDX(%0d)", d), value, boot);
    end
    if (env.cycle >= 1024 + 640)
      error("the boot state was read after the first targets could arrive");
    note($sformatf("%0d cycles with a PLL above the table frequency of its regulator voltage after the reset",
                   env.safety.violations - violations_before));
  endtask

endclass
