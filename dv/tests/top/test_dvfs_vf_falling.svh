// PLL raise during a regulator move under a falling VF table
class test_dvfs_vf_falling extends lat_test_base;

  localparam int PLL_A = 0;
  localparam int PLL_B = 1;
  localparam int VREG = PLL_A / F_PER_V;
  localparam int LATE = 2500;

  vf_entry_t table_vf[NPSTATE];
  int pll_late = LATE;
  int middle = 0;

  virtual function void configure();
    env.log_codes = 0;
    env.log_current = 0;
    env.max_ticks = 40 * 1024;
    void'($value$plusargs("PLL_LATE=%d", pll_late));
    void'($value$plusargs("MIDDLE=%d", middle));
  endfunction

  task wait_idle();
    logic [31:0] value;
    do begin
      env.wait_cycles(16);
      read("DVFS_STATUS", value);
    end while (value[0] && env.cycle < 2000);
    if (value[0]) error("DVFS_STATUS still busy 2000 cycles after reset");
  endtask

  // Poll the locked and acknowledged indices until they reach the wanted values
  task wait_indices(int want_a, int want_v, longint unsigned limit, string what);
    logic [31:0] fidx;
    logic [31:0] vidx;
    do begin
      env.wait_cycles(64);
      read("DVFS_FIDX", fidx, PLL_A);
      read("DVFS_VIDX", vidx, VREG);
    end while ((fidx != want_a || vidx != want_v) && env.cycle < limit);
    check_eq($sformatf("%s: DVFS_FIDX(%0d)", what, PLL_A), fidx, want_a);
    check_eq($sformatf("%s: DVFS_VIDX(%0d)", what, VREG), vidx, want_v);
  endtask

  // Write the manual targets of A, B and every other domain, and commit them
  task set_targets(int a, int b, int others);
    for (int k = 0; k < NA; k++)
      write("ALLOC_MANUAL_TARGET", k == PLL_A ? a : (k == PLL_B ? b : others), k);
    write("LIM_COMMIT", 1);
  endtask

  virtual task run();
    logic [31:0] vidx;
    int ceiling;
    bit a_raised;

    // Build a table whose frequency falls from P2 to P3 while the voltage rises
    table_vf = env.safety.vf;
    table_vf[2].fcode = 8'h60;
    table_vf[3].fcode = 8'h50;
    if (!(table_vf[3].fcode < table_vf[2].fcode && table_vf[3].vcode > table_vf[2].vcode))
      error("the written table does not fall in frequency from P2 to P3");

    // Write it in the idle time after the start-up gap, with longer timeouts for the late devices
    wait_idle();
    for (int q = 0; q < NPSTATE; q++)
      write("DVFS_VF", {16'h0, table_vf[q].vcode, table_vf[q].fcode}, q);
    write("DVFS_VREG_TIMEOUT", 3 * LATE);
    write("DVFS_PLL_TIMEOUT", 3 * LATE);
    write("ALLOC_MANUAL", 1);
    set_targets(2, 2, 0);
    write("DVFS_CTRL", 1);

    // Bring the regulator to P2 and PLL A to P2
    wait_indices(2, 2, 8 * 1024, "at P2");
    note("regulator and PLL A at P2, ceiling vf[2].fcode");

    // Make the regulator slow, and PLL A too unless it is to lock before the regulator
    env.vreg.fault[VREG] = FAULT_LATE;
    env.vreg.fault_extra[VREG] = LATE;
    env.pll.fault[PLL_A] = FAULT_LATE;
    env.pll.fault_extra[PLL_A] = pll_late;

    // Send A to its middle P-state and B to P3, so the regulator moves to P3
    // In the ivr build B has a regulator of its own, so A's middle P-state must be 3 there.
    set_targets(middle, 3, 0);

    // Wait for the regulator to start its move to P3
    do env.wait_cycles(1);
    while (!(env.vif.vreg_req[VREG] === 1'b1 && env.vif.vreg_code[VREG] == table_vf[3].vcode)
           && env.cycle < 20 * 1024);
    if (env.vif.vreg_req[VREG] !== 1'b1) begin
      error("the regulator never requested the P3 voltage");
      return;
    end
    note($sformatf("regulator %0d requests P3 at cycle %0d, A sent to P%0d", VREG, env.cycle,
                   middle));

    // Send A back to P2 while the regulator is still moving
    set_targets(2, 3, 0);
    a_raised = 0;
    while (env.vif.vreg_req[VREG] === 1'b1 && env.cycle < 30 * 1024) begin
      env.wait_cycles(1);
      if (env.vif.pll_req[PLL_A] === 1'b1 && !a_raised) begin
        a_raised = 1;
        note($sformatf("PLL A requests code 0x%0h at cycle %0d, regulator still moving",
                       env.vif.pll_code[PLL_A], env.cycle));
      end
    end
    if (!a_raised) note("PLL A did not raise during the regulator move, the case was not reached");

    // Let everything settle and compare each PLL with the ceiling of its acknowledged voltage
    // A PLL that the ceiling keeps below its target is not an error, so only the regulator's
    // index is waited for.
    do begin
      env.wait_cycles(64);
      read("DVFS_VIDX", vidx, VREG);
    end while (vidx != 3 && env.cycle < 30 * 1024);
    check_eq($sformatf("after the moves: DVFS_VIDX(%0d)", VREG), vidx, 3);
    env.wait_cycles(2 * 1024 + 3 * LATE);
    for (int f = 0; f < NF; f++) begin
      read("DVFS_VIDX", vidx, f / F_PER_V);
      ceiling = int'(table_vf[vidx].fcode);
      if (int'(env.pll.freq_code[f]) > ceiling)
        error($sformatf("PLL %0d runs at code 0x%0h above its regulator's ceiling 0x%0h (vf[%0d])",
                        f, env.pll.freq_code[f], ceiling, vidx));
    end
    if (a_raised) note($sformatf("PLL ceilings checked on %0d PLLs, A raised during the move", NF));
    else note($sformatf("PLL ceilings checked on %0d PLLs, A not raised during the move", NF));
  endtask

endclass
