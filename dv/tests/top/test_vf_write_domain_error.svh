// VF-table writes against a domain error
class test_vf_write_domain_error extends test_dvfs_ports;

  localparam int FREQ_CUT = 6;

  logic [31:0] old_table[NPSTATE];
  logic [31:0] new_table[NPSTATE];

  virtual function void configure();
    super.configure();
    env.vreg.fault[domain%NV] = FAULT_MISSING;
    env.max_ticks = longint'(epochs + 80) * 1024;
  endfunction

  // Same voltages, lower frequencies above P0, so P0 is safe under both tables
  function void make_tables();
    for (int q = 0; q < NPSTATE; q++) begin
      old_table[q] = reset_value("DVFS_VF", q);
      new_table[q] = old_table[q];
      if (q > 0) new_table[q][7:0] = old_table[q][7:0] - 8'(FREQ_CUT);
    end
  endfunction

  task check_table(string when, logic [31:0] expected[NPSTATE]);
    logic [31:0] value;
    for (int q = 0; q < NPSTATE; q++) begin
      read("DVFS_VF", value, q);
      check_eq($sformatf("DVFS_VF[%0d] %s", q, when), value, expected[q]);
    end
  endtask

  // Every PLL runs at the new table's frequency of its P-state
  task check_new_frequencies();
    logic [31:0] fidx;
    for (int f = 0; f < NF; f++) begin
      read("DVFS_FIDX", fidx, f);
      check_eq($sformatf("PLL %0d frequency code at P%0d", f, fidx[3:0]), env.pll.freq_code[f],
               new_table[fidx[3:0]][7:0]);
    end
  endtask

  virtual task run();
    bit flag;
    int regulator;
    logic [31:0] value;
    regulator = domain % NV;
    make_tables();
    write("IRQ_ENABLE", 32'h20);
    write("DVFS_VREG_TIMEOUT", 1200);
    write("DVFS_PLL_TIMEOUT", 400);
    write("DVFS_CTRL", 1);

    // Drive the faulty regulator into its error
    run_targets(epochs);
    read_error("DVFS_VREG_ERR", regulator, flag);
    if (!flag) error($sformatf("DVFS_VREG_ERR[%0d] not set after two timeouts", regulator));

    // Stop the sequencer so that only the error can refuse a write
    dvfs_uniform(0);
    env.wait_cycles(4 * 1024);
    write("DVFS_CTRL", 0);
    wait_settled(8);
    read("DVFS_STATUS", value);
    check_eq("DVFS_STATUS busy before the refused writes", value[0], 0);
    read_error("DVFS_VREG_ERR", regulator, flag);
    if (!flag) error("the regulator error cleared before the VF writes");
    note("VF-table writes with the sequencer idle and disabled and a domain in error");
    for (int q = 1; q < NPSTATE; q++) write("DVFS_VF", new_table[q], q, 1);
    check_table("after the refused writes", old_table);

    // Repair the regulator, clear the error and let it run a fresh handshake to P0
    env.vreg.fault[regulator] = FAULT_NONE;
    clear_error("DVFS_VREG_ERR", regulator);
    write("IRQ_STATUS", 32'h20);
    read_error("DVFS_VREG_ERR", regulator, flag);
    if (flag) error("DVFS_VREG_ERR still set after the clear");
    write("DVFS_CTRL", 1);
    dvfs_uniform(3);
    wait_settled(8);
    dvfs_uniform(0);
    env.wait_cycles(4 * 1024);
    wait_settled(8);
    read_error("DVFS_VREG_ERR", regulator, flag);
    if (flag) error("DVFS_VREG_ERR set again after the repair");

    // Rewrite the table with every domain at P0 and run the new table
    write("DVFS_CTRL", 0);
    wait_settled(8);
    note("VF-table writes with no domain in error");
    for (int q = 1; q < NPSTATE; q++) write("DVFS_VF", new_table[q], q);
    check_table("after the accepted writes", new_table);
    write("DVFS_CTRL", 1);
    run_targets(epochs / 2);
    wait_settled(8);
    check_targets_reached();
    check_new_frequencies();
    note($sformatf(
         "%0d handshakes checked, %0d voltage changes, %0d safety checks",
         env.handshake_checks,
         env.vchanges,
         env.safety.checks
         ));
  endtask

endclass
