// Unit bench common code
`ifndef LAT_UNIT_TB_SVH
`define LAT_UNIT_TB_SVH

package lat_unit_pkg;

  // Print the verdict line and end the run
  // A test that met no error but did not reach what it was written for fails as well.
  function automatic void finish_test(int errors, string summary = "", bit exercised = 1'b1);
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else if (!exercised) $display("TEST FAILED: no errors, but the test did not reach its goal");
    else if (summary != "") $display("TEST PASSED: %s", summary);
    else $display("TEST PASSED");
    $finish;
  endfunction

endpackage

// Free-running bench clock
module lat_unit_clock #(
    parameter int HALF_PERIOD_PS = 5
) (
    output logic o_clk
);
  timeunit 1ps; timeprecision 1ps;

  initial begin
    o_clk = 1'b0;
    forever #(HALF_PERIOD_PS) o_clk = ~o_clk;
  end
endmodule

// Cycle count and watchdog
// A +MAX_CYCLES argument replaces the bench's own limit.
module lat_unit_watchdog (
    input  logic   i_clk,
    input  longint i_limit,
    output longint o_cycle
);
  longint cycle = 0;
  longint limit_arg;
  bit     limit_given;

  initial limit_given = $value$plusargs("MAX_CYCLES=%d", limit_arg);

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > (limit_given ? limit_arg : i_limit)) begin
      $display("TEST FAILED: watchdog, no finish after %0d cycles", cycle);
      $finish;
    end
  end

  assign o_cycle = cycle;
endmodule

// Zero the coverage counts at the first edge out of reset
// Code run on the random power-up values would otherwise be counted as covered. The call
// compiles to nothing without coverage, and the coverage report looks for the message.
module lat_unit_coverage (
    input logic i_clk,
    input logic i_rst_n
);
  bit zeroed = 1'b0;

  always @(posedge i_clk) begin
    if (!zeroed && i_rst_n === 1'b1) begin
      zeroed <= 1'b1;
      $c("\n#if VM_COVERAGE\n", "Verilated::threadContextp()->coveragep()->zero();", "\n#endif\n");
      if ($c32("VM_COVERAGE") != 0) $display("coverage counts zeroed at %0t", $time);
    end
  end
endmodule

// Build-specific sequencer
`ifdef LAT_VARIANT_IVR
`define LAT_DVFS_TOP lat_dvfs_ivr
`else
`define LAT_DVFS_TOP lat_dvfs_rail
`endif

`endif
