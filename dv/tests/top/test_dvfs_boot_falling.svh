// Boot P-state written during the boot under a falling VF table
class test_dvfs_boot_falling extends lat_test_base;

  localparam int SLOW_PLL = 1;
  localparam int VREG = SLOW_PLL / F_PER_V;
  localparam int LATE = 1000;
  localparam int BOOT = 1;

  vf_entry_t table_vf[NPSTATE];

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
    env.max_ticks = 12 * 1024;
  endfunction

  task wait_idle();
    logic [31:0] value;
    do begin
      env.wait_cycles(16);
      read("DVFS_STATUS", value);
    end while (value[0] && env.cycle < 2000);
    if (value[0]) error("DVFS_STATUS still busy 2000 cycles after reset");
  endtask

  virtual task run();
    logic [31:0] vidx;
    longint unsigned enable_cycle;
    int rises;
    bit last_req;

    // Build a table whose frequency falls from P0 to P1 while the voltage rises
    table_vf = env.safety.vf;
    table_vf[BOOT].fcode = table_vf[0].fcode - 8;

    // Write it after the start-up gap, with one PLL of the regulator slow to lock
    wait_idle();
    for (int q = 0; q < NPSTATE; q++)
      write("DVFS_VF", {16'h0, table_vf[q].vcode, table_vf[q].fcode}, q);
    env.pll.fault[SLOW_PLL] = FAULT_LATE;
    env.pll.fault_extra[SLOW_PLL] = LATE;

    // Hold every target at the boot P-state, so the boot state is also the end state
    write("ALLOC_MANUAL", 1);
    for (int k = 0; k < NA; k++) write("ALLOC_MANUAL_TARGET", BOOT, k);
    write("LIM_COMMIT", 1);
    write("DVFS_CTRL", 1);
    enable_cycle = env.cycle;

    // Write the boot P-state once the other PLLs have locked at P0 and the slow one is still locking
    env.wait_cycles(200);
    if (env.vif.pll_req[SLOW_PLL] !== 1'b1)
      error("the slow PLL is not locking when the boot P-state is written");
    write("DVFS_BOOT_PSTATE", BOOT);
    note($sformatf("boot P-state %0d written at cycle %0d, %0d cycles after the enable", BOOT,
                   env.cycle, env.cycle - enable_cycle));

    // Count the regulator's requests over the next epochs
    rises = 0;
    last_req = 0;
    repeat (6 * 1024) begin
      env.wait_cycles(1);
      if (env.vif.vreg_req[VREG] === 1'b1 && !last_req) rises++;
      last_req = env.vif.vreg_req[VREG] === 1'b1;
    end

    // Check that the regulator and its PLLs reached the boot P-state, every PLL having locked
    read("DVFS_VIDX", vidx, VREG);
    check_eq($sformatf("regulator %0d requests after the boot P-state write", VREG), rises > 0, 1);
    check_eq($sformatf("DVFS_VIDX(%0d) after the boot", VREG), vidx, BOOT);
    for (int f = VREG * F_PER_V; f < (VREG + 1) * F_PER_V; f++) begin
      read("DVFS_FIDX", vidx, f);
      check_eq($sformatf("DVFS_FIDX(%0d) after the boot", f), vidx, BOOT);
    end
  endtask

endclass
