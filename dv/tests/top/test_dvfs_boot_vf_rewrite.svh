// VF write between the PLL boot locks and the regulator's boot start
class test_dvfs_boot_vf_rewrite extends lat_test_base;

  localparam int VREG = 0;
  localparam int PLL = 0;
  localparam int TARGET = 3;
  localparam int WATCH = 8 * 1024;

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
    env.max_ticks = 24 * 1024;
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

  virtual task run();
    vf_entry_t entry;
    logic [31:0] vidx;
    logic [31:0] fidx;
    bit vreg_raised;

    // Let the start-up gap pass with the sequencer disabled
    wait_idle(2000, "after reset");

    // Enable for one write only, so the PLLs start their boot and the regulators cannot follow
    write("DVFS_CTRL", 1);
    write("DVFS_CTRL", 0);
    note($sformatf("enable pulsed, cycle %0d", env.cycle));
    wait_idle(6000, "after the boot locks");
    read("DVFS_FIDX", fidx, PLL);
    read("DVFS_VIDX", vidx, VREG);
    note($sformatf("after the boot locks: DVFS_FIDX(%0d) %0d, DVFS_VIDX(%0d) %0d", PLL, fidx, VREG,
                   vidx));

    // Lower vf[0].fcode below the locked PLLs, the table still non-decreasing
    entry = env.safety.vf[0];
    entry.fcode = entry.fcode - 8'd8;
    write("DVFS_VF", {16'h0, entry.vcode, entry.fcode}, 0);
    note($sformatf("DVFS_VF[0] written to fcode 0x%0h and taken", entry.fcode));

    // Ask for P-state TARGET everywhere and enable again
    write("ALLOC_MANUAL", 1);
    for (int k = 0; k < NA; k++) write("ALLOC_MANUAL_TARGET", TARGET, k);
    write("LIM_COMMIT", 1);
    write("DVFS_CTRL", 1);

    // Watch the regulator request for eight epochs
    vreg_raised = 0;
    repeat (WATCH) begin
      env.wait_cycles(1);
      if (env.vif.vreg_req[VREG] === 1'b1) vreg_raised = 1;
    end
    read("DVFS_VIDX", vidx, VREG);
    read("DVFS_FIDX", fidx, PLL);
    if (!vreg_raised)
      error($sformatf("regulator %0d raised no request in %0d cycles after the enable", VREG, WATCH));
    check_eq($sformatf("DVFS_VIDX(%0d) after %0d cycles", VREG, WATCH), vidx, TARGET);
    check_eq($sformatf("DVFS_FIDX(%0d) after %0d cycles", PLL, WATCH), fidx, TARGET);
  endtask

endclass
