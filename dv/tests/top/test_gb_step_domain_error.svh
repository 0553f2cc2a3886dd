// GB_STEP refused while a domain error flag is set
class test_gb_step_domain_error extends test_gb_base;

  localparam int VREG_TIMEOUT = 600;
  localparam int PLL_TIMEOUT = 64;
  localparam int GAP = 300;
  localparam int QUIET = 300;
  localparam int PSTATE = 2;

  int failing_vreg;
  int failing_pll;
  string error_words[4] = '{"DVFS_VREG_ERR_LO", "DVFS_VREG_ERR_HI", "DVFS_PLL_ERR_LO", "DVFS_PLL_ERR_HI"};

  virtual function void configure();
    super.configure();
    failing_vreg = NV - 1;
    failing_pll = 0;
    env.vreg.fault[failing_vreg] = FAULT_MISSING;
  endfunction

  function bit ports_high();
    return (|env.vif.vreg_req) || (|env.vif.vreg_ack) || (|env.vif.pll_req) || (|env.vif.pll_ack);
  endfunction

  // Wait until a request has fallen a number of times, with a bound
  task wait_falls(bit pll, int index, int falls, int limit);
    bit last;
    bit now;
    int seen;
    int waited;
    last = pll ? env.vif.pll_req[index] === 1'b1 : env.vif.vreg_req[index] === 1'b1;
    while (seen < falls && waited < limit) begin
      env.wait_cycles(1);
      waited++;
      now = pll ? env.vif.pll_req[index] === 1'b1 : env.vif.vreg_req[index] === 1'b1;
      if (last && !now) seen++;
      last = now;
    end
    if (seen < falls)
      error($sformatf("%s %0d: %0d of %0d request falls in %0d cycles", pll ? "PLL" : "regulator", index, seen,
                      falls, limit));
  endtask

  // Wait until every port has been low for QUIET cycles
  task wait_quiet();
    int low;
    int waited;
    while (low < QUIET && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
      low = ports_high() ? 0 : low + 1;
    end
    if (low < QUIET) error("the regulator and PLL ports did not settle");
  endtask

  task step_write(string what, int value, bit refused);
    bit slverr;
    env.apb.write(14'(reg_addr("GB_STEP")), 32'(value), slverr);
    if (slverr != refused)
      error($sformatf("%s: GB_STEP write of %0d in tick %0d answered PSLVERR %0d, expected %0d", what, value,
                      env.apb.last_tick, slverr, refused));
  endtask

  // Error words with at most one flag set, an index of -1 for none
  task expect_errors(int vreg, int pll);
    foreach (error_words[i]) begin
      int index;
      logic [31:0] word;
      index = i < 2 ? vreg : pll;
      word = 0;
      if (index >= 0 && (index >= 32) == (i % 2 == 1)) word = 32'h1 << (index % 32);
      expect_reg("error flags", error_words[i], 0, word);
    end
  endtask

  task clear_error(string prefix, int index);
    write($sformatf("DVFS_%s_ERR_%s", prefix, index < 32 ? "LO" : "HI"), 32'h1 << (index % 32));
  endtask

  // Refused in error, refused in the gap after the clear, taken once idle
  task error_case(string prefix, int index, int value);
    logic [31:0] status;
    logic [31:0] old_step;
    read("GB_STEP", old_step);
    write("DVFS_CTRL", 0);
    wait_quiet();
    note($sformatf("%s %0d in error with the sequencer disabled and idle", prefix, index));
    expect_errors(prefix == "VREG" ? index : -1, prefix == "PLL" ? index : -1);
    read("DVFS_STATUS", status);
    check_eq("DVFS_STATUS busy bit in error", status[0], 0);
    step_write("domain in error", value, 1);
    expect_reg("refused in error", "GB_STEP", 0, old_step);

    // The clear starts the engine's gap, which is busy
    note("GB_STEP in the gap after the clear");
    clear_error(prefix, index);
    step_write("gap after the clear", value, 1);
    expect_reg("refused in the gap", "GB_STEP", 0, old_step);
    env.wait_cycles(GAP + 100);
    expect_errors(-1, -1);
    note("GB_STEP after the gap");
    step_write("idle after the clear", value, 0);
    expect_reg("taken after the clear", "GB_STEP", 0, value);
  endtask

  virtual task run();
    env.wait_tick(tick_of(400));
    write("DVFS_VREG_TIMEOUT", VREG_TIMEOUT);
    write("DVFS_PLL_TIMEOUT", PLL_TIMEOUT);

    // The last regulator never acknowledges its boot request, so it fails at its second timeout
    note($sformatf("regulator %0d fails its boot request", failing_vreg));
    write("DVFS_CTRL", 1);
    wait_falls(0, failing_vreg, 2, 20000);
    error_case("VREG", failing_vreg, 5);

    // PLL 0 never locks its raise, so it fails at its second timeout
    note($sformatf("PLL %0d fails its raise to P%0d", failing_pll, PSTATE));
    env.vreg.fault[failing_vreg] = FAULT_NONE;
    env.pll.fault[failing_pll] = FAULT_MISSING;
    dvfs_uniform(PSTATE);
    write("DVFS_CTRL", 1);
    wait_falls(1, failing_pll, 2, 40000);
    error_case("PLL", failing_pll, 7);
    env.wait_cycles(20);
  endtask

endclass
