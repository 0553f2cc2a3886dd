// Top-level bench
`timescale 1ps / 1ps

module lat_tb_top;

  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_tb_pkg::*;

  lat_pmc_if bus ();

  lat_pmc u_dut (
      .i_clk               (bus.clk),
      .i_rst_n             (bus.rst_n),
      .i_psel              (bus.psel),
      .i_penable           (bus.penable),
      .i_pwrite            (bus.pwrite),
      .i_paddr             (bus.paddr),
      .i_pwdata            (bus.pwdata),
      .i_pstrb             (bus.pstrb),
      .i_pprot             (bus.pprot),
      .o_prdata            (bus.prdata),
      .o_pready            (bus.pready),
      .o_pslverr           (bus.pslverr),
      .o_irq               (bus.irq),
      .i_drp_code          (bus.drp_code),
      .o_core_thr_level    (bus.core_thr_level),
      .o_core_thr_update   (bus.core_thr_update),
      .o_core_pstate       (bus.core_pstate),
      .o_core_pstate_update(bus.core_pstate_update),
      .o_core_epoch        (bus.core_epoch),
      .i_tlm_valid         (bus.tlm_valid),
      .i_tlm_data          (bus.tlm_data),
      .i_core_pg           (bus.core_pg),
      .i_issue_rate        (bus.issue_rate),
      .o_vreg_req          (bus.vreg_req),
      .o_vreg_code         (bus.vreg_code),
      .i_vreg_ack          (bus.vreg_ack),
      .o_pll_req           (bus.pll_req),
      .o_pll_code          (bus.pll_code),
      .i_pll_ack           (bus.pll_ack),
      .i_cur_valid         (bus.cur_valid),
      .i_cur_sample        (bus.cur_sample),
      .i_therm_valid       (bus.therm_valid),
      .i_therm_code        (bus.therm_code)
  );

  // Create the environment and run the test named by +TEST
  initial begin
    lat_env env;
    lat_test_base test;
    string name;
    env = new(bus);
    if (!$value$plusargs("TEST=%s", name)) name = "";
    test = lat_create_test(name);
    if (test == null) begin
      $display("%%Error: no test class for +TEST=%s", name);
      $display("TEST FAILED");
      $finish;
    end
    test.env  = env;
    test.name = name;
    $display("running test %s on the %s build, seed %0d", name,
             BUILD_VARIANT == VARIANT_IVR ? "ivr" : "rail", env.seed);
`ifdef LAT_GLS
    $display("design under test: synthesized netlist of lat_pmc");
`endif
    test.configure();
    env.start();
    test.run();
    test.finish();
    $finish;
  end

  // Zero the coverage counts at the first edge out of reset
  // Code run on the random power-up values would otherwise be counted as covered. The call
  // compiles to nothing without coverage.
  bit coverage_zeroed = 1'b0;
  always @(posedge bus.clk) begin
    if (!coverage_zeroed && bus.rst_n === 1'b1) begin
      coverage_zeroed <= 1'b1;
      $c("\n#if VM_COVERAGE\n", "Verilated::threadContextp()->coveragep()->zero();", "\n#endif\n");
      if ($c32("VM_COVERAGE") != 0) $display("coverage counts zeroed at %0t", $time);
    end
  end

endmodule
