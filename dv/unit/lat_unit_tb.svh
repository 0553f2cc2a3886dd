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

  // Keyed stimulus streams
  // Every run draws from its own stream, keyed by the seed, a name and the run index, so that a
  // change to the draws of one run or test leaves the others alone. The generator is written out
  // rather than taken from $urandom, so a seed gives the same stimulus in every simulator.
  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned x;
    x = value;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function automatic longint unsigned name_key(string name);
    longint unsigned key;
    key = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      key = (key ^ longint'(name.getc(i))) * 64'h0000_0100_0000_01B3;
    end
    return key;
  endfunction

  class keyed_stream;
    local longint unsigned state;

    // Start the stream of one run
    function void start(int seed, string name, int index);
      state = mix64(mix64(mix64(longint'(seed)) ^ name_key(name)) ^ longint'(index));
    endfunction

    function int unsigned draw();
      longint unsigned value;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      value = mix64(state);
      return value[63:32];
    endfunction

    // Draw from low to high, both included
    function int unsigned draw_range(int unsigned low, int unsigned high);
      return low + (draw() % (high - low + 1));
    endfunction
  endclass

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
