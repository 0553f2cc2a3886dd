// Netlist reset-from-X bench
`timescale 1ns / 1ps

module lat_gls_reset_tb;

`ifdef LAT_VARIANT_IVR
  localparam int NV = 64;
  localparam int NF = 64;
`else
  localparam int NV = 4;
  localparam int NF = 16;
`endif
  localparam int NCORE = 64;
  localparam int NCLUSTER = 16;
  localparam int NRAIL = 4;
  localparam int NGROUPS = 13;
  localparam real HALF_PERIOD = 1.25;

  logic                  clk;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          11:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  wire  [          31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire                   irq;
  logic [NCLUSTER*6-1:0] drp_code;
  wire  [   NCORE*3-1:0] core_thr_level;
  wire  [     NCORE-1:0] core_thr_update;
  wire  [   NCORE*4-1:0] core_pstate;
  wire  [     NCORE-1:0] core_pstate_update;
  wire  [     NCORE-1:0] core_epoch;
  logic [     NCORE-1:0] tlm_valid;
  logic [  NCORE*32-1:0] tlm_data;
  logic [     NCORE-1:0] core_pg;
  wire  [        NV-1:0] vreg_req;
  wire  [      NV*8-1:0] vreg_code;
  logic [        NV-1:0] vreg_ack;
  wire  [        NF-1:0] pll_req;
  wire  [      NF*8-1:0] pll_code;
  logic [        NF-1:0] pll_ack;
  logic [     NRAIL-1:0] cur_valid;
  logic [  NRAIL*12-1:0] cur_sample;
  logic [  NCLUSTER-1:0] therm_valid;
  logic [NCLUSTER*10-1:0] therm_code;

  lat_pmc u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_psel              (psel),
      .i_penable           (penable),
      .i_pwrite            (pwrite),
      .i_paddr             (paddr),
      .i_pwdata            (pwdata),
      .i_pstrb             (pstrb),
      .i_pprot             (pprot),
      .o_prdata            (prdata),
      .o_pready            (pready),
      .o_pslverr           (pslverr),
      .o_irq               (irq),
      .i_drp_code          (drp_code),
      .o_core_thr_level    (core_thr_level),
      .o_core_thr_update   (core_thr_update),
      .o_core_pstate       (core_pstate),
      .o_core_pstate_update(core_pstate_update),
      .o_core_epoch        (core_epoch),
      .i_tlm_valid         (tlm_valid),
      .i_tlm_data          (tlm_data),
      .i_core_pg           (core_pg),
      .o_vreg_req          (vreg_req),
      .o_vreg_code         (vreg_code),
      .i_vreg_ack          (vreg_ack),
      .o_pll_req           (pll_req),
      .o_pll_code          (pll_code),
      .i_pll_ack           (pll_ack),
      .i_cur_valid         (cur_valid),
      .i_cur_sample        (cur_sample),
      .i_therm_valid       (therm_valid),
      .i_therm_code        (therm_code)
  );

  // Flop census generated from the netlist
  `include "lat_gls_flops.svh"

  int errors;
  int cycles;
  int reset_cycles;
  int read_addr;
  bit do_read;
  bit show;
  int bad_cycles;
  int first_bad;
  int unknown_flops;
  int flop_list;
  string flop_file;

  // Check one output group, and print its state when asked
  task automatic check_group(input string name, input logic [511:0] value, input int width);
    int unknown;
    unknown = 0;
    if ((^value[511:0]) === 1'bx)
      for (int i = 0; i < width; i++) if (value[i] !== 1'b0 && value[i] !== 1'b1) unknown++;
    if (unknown > 0) begin
      errors++;
      if (!show && bad_cycles >= 8) return;
      if (width <= 64) $display("  %-22s %0d of %0d bits X or Z, %h", name, unknown, width, value[63:0]);
      else $display("  %-22s %0d of %0d bits X or Z", name, unknown, width);
    end else if (show) begin
      if (width <= 64) $display("  %-22s known, %h", name, value[63:0]);
      else $display("  %-22s known, %0d bits, %0d set", name, width, $countones(value));
    end
  endtask

  // Check every control output, return the number of groups with X or Z
  task automatic check_outputs(output int bad);
    int errors_at_start;
    errors_at_start = errors;
    check_group("o_pready", 512'(pready), 1);
    check_group("o_pslverr", 512'(pslverr), 1);
    check_group("o_irq", 512'(irq), 1);
    check_group("o_core_thr_update", 512'(core_thr_update), NCORE);
    check_group("o_core_thr_level", 512'(core_thr_level), NCORE * 3);
    check_group("o_core_pstate_update", 512'(core_pstate_update), NCORE);
    check_group("o_core_pstate", 512'(core_pstate), NCORE * 4);
    check_group("o_core_epoch", 512'(core_epoch), NCORE);
    check_group("o_vreg_req", 512'(vreg_req), NV);
    check_group("o_vreg_code", 512'(vreg_code), NV * 8);
    check_group("o_pll_req", 512'(pll_req), NF);
    check_group("o_pll_code", 512'(pll_code), NF * 8);
    check_group("o_prdata", 512'(prdata), 32);
    bad = errors - errors_at_start;
  endtask

  // Report the flops that hold X or Z
  task automatic census(input string when, input bit keep);
    flop_list = 0;
    if (keep) begin
      flop_list = $fopen(flop_file, "w");
      if (flop_list == 0) begin
        errors++;
        $display("ERROR: cannot write %s", flop_file);
      end
    end
    count_unknown_flops(unknown_flops, flop_list);
    if (flop_list != 0) $fclose(flop_list);
    $display("flops with X %s: %0d of %0d", when, unknown_flops, FLOP_COUNT);
  endtask

  // Free-running clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Idle inputs, reset low from the start
  initial begin
    rst_n       = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = 3'b001;
    drp_code    = {NCLUSTER{6'd48}};
    tlm_valid   = '0;
    tlm_data    = '0;
    core_pg     = '0;
    vreg_ack    = '0;
    pll_ack     = '0;
    cur_valid   = '0;
    cur_sample  = '0;
    therm_valid = '0;
    therm_code  = '0;
  end

  initial begin
    int bad;
    errors = 0;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 2048;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("FLOP_FILE=%s", flop_file)) flop_file = "x_flops.txt";
    do_read = $value$plusargs("READ_ADDR=%h", read_addr);
    if (do_read)
      $display("reset from X: %0d reset cycle(s), then %0d cycles with an APB read of 0x%03x set up in cycle 0",
               reset_cycles, cycles, read_addr);
    else
      $display("reset from X: %0d reset cycle(s), then %0d cycles with idle inputs", reset_cycles,
               cycles);

    // Confirm the flops start at X before the first edge
    #(HALF_PERIOD / 2);
    census("before the first clock edge", 0);
    if (unknown_flops != FLOP_COUNT) begin
      errors++;
      $display("ERROR: %0d flops are not X before the first edge", FLOP_COUNT - unknown_flops);
    end
    show = 0;
    bad = 0;
    if ((^core_thr_level) !== 1'bx || (^vreg_req) !== 1'bx) begin
      errors++;
      $display("ERROR: registered outputs are known before the first edge");
    end else $display("registered outputs are X before the first edge");

    // Hold reset, checking the outputs after the first edge
    for (int r = 0; r < reset_cycles; r++) begin
      @(posedge clk);
      @(negedge clk);
      show = 1;
      $display("reset cycle %0d after the first edge:", r + 1);
      check_outputs(bad);
      if (pready !== 1'b0) begin
        errors++;
        $display("ERROR: o_pready is %b in reset", pready);
      end
    end
    census("after the reset edges", 0);

    // Release reset and set up the read in cycle 0
    rst_n = 1'b1;
    if (do_read) begin
      psel  = 1'b1;
      paddr = 12'(read_addr);
    end

    // Check every cycle from cycle 0
    bad_cycles = 0;
    first_bad  = -1;
    for (int c = 0; c < cycles; c++) begin
      #(HALF_PERIOD - 0.1);
      show = c == 0 || c == cycles - 1 || (do_read && c == 1);
      if (show) $display("cycle %0d:", c);
      check_outputs(bad);
      if (bad > 0) begin
        bad_cycles++;
        if (first_bad < 0) first_bad = c;
        if (bad_cycles <= 8) $display("ERROR: %0d output group(s) with X or Z in cycle %0d", bad, c);
      end
      if (do_read && c == 1) begin
        if (pready !== 1'b1) begin
          errors++;
          $display("ERROR: o_pready is %b in the access phase", pready);
        end
        $display("APB read of 0x%03x: prdata %h, pslverr %b", read_addr, prdata, pslverr);
      end
      @(negedge clk);
      if (do_read && c == 0) penable = 1'b1;
      if (do_read && c == 1) begin
        psel    = 1'b0;
        penable = 1'b0;
        paddr   = '0;
      end
      if (c > 0 && c % 256 == 0)
        $display("cycle %0d: %0d cycle(s) with X or Z so far", c, bad_cycles);
    end
    census($sformatf("after %0d cycles", cycles), 1);

    // Print the verdict
    $display("%0d of %0d cycles had an output with X or Z", bad_cycles, cycles);
    if (first_bad >= 0) $display("the first was cycle %0d", first_bad);
    if (errors == 0) $display("RESET CHECK PASSED");
    else $display("RESET CHECK FAILED with %0d error(s)", errors);
    $finish;
  end

endmodule
