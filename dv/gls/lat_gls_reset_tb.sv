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
  logic [          13:0] paddr;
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
  logic [   NCORE*4-1:0] issue_rate;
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
      .i_issue_rate        (issue_rate),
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

  // Register addresses generated from the register header
  `include "lat_gls_regs.svh"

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
  bit do_loop;
  bit prdata_report_only;
  int census_from;
  int census_to;
  int census_step;
  string census_prefix;
  logic [NCORE-1:0] gated_cores;
  logic [63:0] vreg_risen;
  logic [63:0] pll_risen;
  int vreg_code_checks;
  int pll_code_checks;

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

  // Check the code of every port whose request is not 0 or has risen since reset
  // The codes are not reset and load only at a start, so a port's code may be X until its
  // request first rises. A device samples it in any cycle in which it sees the request high.
  task automatic check_code_group(input string name, input logic [511:0] code, input logic [63:0] request,
                                  input int ports, inout logic [63:0] risen, inout int checks);
    int checked;
    int unknown_ports;
    int unknown_bits;
    checked       = 0;
    unknown_ports = 0;
    unknown_bits  = 0;
    for (int p = 0; p < ports; p++) begin
      if (request[p] === 1'b1) risen[p] = 1'b1;
      if (risen[p] || request[p] !== 1'b0) begin
        checked++;
        if ((^code[8*p+:8]) === 1'bx) begin
          unknown_ports++;
          for (int i = 8 * p; i < 8 * p + 8; i++) if (code[i] !== 1'b0 && code[i] !== 1'b1) unknown_bits++;
        end
      end
    end
    checks += checked;
    if (unknown_ports > 0) begin
      errors++;
      if (!show && bad_cycles >= 8) return;
      $display("  %-22s %0d bits X or Z on %0d of the %0d port(s) whose request is high or has risen", name,
               unknown_bits, unknown_ports, checked);
    end else if (show) begin
      if (checked == 0) $display("  %-22s not checked, no request has risen", name);
      else if (ports * 8 <= 64)
        $display("  %-22s known on the %0d of %0d port(s) whose request has risen, %h", name, checked, ports,
                 code[63:0]);
      else $display("  %-22s known on the %0d of %0d port(s) whose request has risen", name, checked, ports);
    end
  endtask

  // Check every control output, return the number of groups with X or Z
  task automatic check_outputs(output int bad);
    check_outputs_except(bad, prdata_report_only);
  endtask

  // Check every control output, leaving o_prdata to a read that only reports it
  task automatic check_outputs_except(output int bad, input bit skip_prdata);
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
    check_code_group("o_vreg_code", 512'(vreg_code), 64'(vreg_req), NV, vreg_risen, vreg_code_checks);
    check_group("o_pll_req", 512'(pll_req), NF);
    check_code_group("o_pll_code", 512'(pll_code), 64'(pll_req), NF, pll_risen, pll_code_checks);
    if (!skip_prdata) check_group("o_prdata", 512'(prdata), 32);
    bad = errors - errors_at_start;
  endtask

  // Report the flops that hold X or Z
  task automatic census(input string when, input string path);
    flop_list = 0;
    if (path != "") begin
      flop_list = $fopen(path, "w");
      if (flop_list == 0) begin
        errors++;
        $display("ERROR: cannot write %s", path);
      end
    end
    count_unknown_flops(unknown_flops, flop_list);
    if (flop_list != 0) $fclose(flop_list);
    $display("flops with X %s: %0d of %0d", when, unknown_flops, FLOP_COUNT);
  endtask

  // Loop run settings, chosen so that the epoch power stays below the fast limit and the grant rises
  localparam int EPOCH = 1024;
  localparam int EST_RESULT_CYCLE = 292;
  localparam int LIMIT_FAST_MW = 170000;
  localparam int LIMIT_SHORT_MW = 160000;
  localparam int LIMIT_LONG_MW = 150000;
  localparam int DYN_SCALE = 'h4000;
  localparam int LEAK_SCALE = 'h8000;
  localparam int FLOOR_MW = 125 * (NCORE / LAT_NA);
  localparam int VREG_ACK_DELAY = 8;
  localparam int PLL_ACK_DELAY = 5;
  localparam int ACK_DROP_DELAY = 3;

  int cycle_count;
  bit loop_running;
  int first_result_cycle;
  int writes;
  int reads;
  int strict_reads;
  int unknown_reads;
  int early_reads;
  int early_unknown_reads;
  int sweeps;
  int pstate_landings;
  int pstate_max;
  int thr_updates;
  int vreg_rises;
  int pll_rises;
  int vreg_acks;
  int pll_acks;
  int alloc_changes;
  int dvfs_changes;
  int result_changes;
  string first_x_file;
  bit first_x_seen;
  logic [NV-1:0] vreg_req_last;
  logic [NF-1:0] pll_req_last;
  int vreg_wait[NV];
  int pll_wait[NF];
  logic [31:0] read_value[1024];
  bit read_seen[1024];
  bit read_unknown[1024];

  // Count the cycles from cycle 0 of the loop run
  always @(posedge clk) if (loop_running) cycle_count++;

  // Run one APB transfer from a falling edge, leaving the bus idle at the falling edge after it
  task automatic apb_transfer(input bit write, input int addr, input logic [31:0] data, input bit report_only,
                              output logic [31:0] rdata, output logic slverr, output int access_cycle);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 14'(addr);
    pwdata  = write ? data : 32'h0;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable            = 1'b1;
    prdata_report_only = report_only;
    access_cycle       = cycle_count;
    #(HALF_PERIOD - 0.1);
    rdata  = prdata;
    slverr = pslverr;
    if (pready !== 1'b1) begin
      errors++;
      $display("ERROR: o_pready is %b in the access phase of %s in cycle %0d", pready, reg_name(addr),
               access_cycle);
    end
    @(negedge clk);
    psel               = 1'b0;
    penable            = 1'b0;
    pwrite             = 1'b0;
    paddr              = '0;
    pwdata             = '0;
    pstrb              = '0;
    prdata_report_only = 1'b0;
  endtask

  // Write one register and fail on a refusal
  task automatic apb_write(input int addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    int access_cycle;
    apb_transfer(1'b1, addr, data, 1'b0, rdata, slverr, access_cycle);
    writes++;
    if (slverr !== 1'b0) begin
      errors++;
      $display("ERROR: write of %h to %s answered PSLVERR %b in cycle %0d", data, reg_name(addr), slverr,
               access_cycle);
    end
  endtask

  // Read one register, failing on X from the first result on and only reporting X before it
  task automatic apb_read(input int addr, output logic [31:0] value);
    logic slverr;
    int access_cycle;
    bit strict;
    int index;
    strict = cycle_count >= first_result_cycle;
    apb_transfer(1'b0, addr, 32'h0, !strict, value, slverr, access_cycle);
    reads++;
    index = addr >> 2;
    if (slverr !== 1'b0) begin
      errors++;
      $display("ERROR: read of %s answered PSLVERR %b in cycle %0d", reg_name(addr), slverr, access_cycle);
    end
    if ((^value) === 1'bx) begin
      if (strict) begin
        errors++;
        unknown_reads++;
        if (!read_unknown[index])
          $display("ERROR: %s reads %h in cycle %0d, after the first result", reg_name(addr), value,
                   access_cycle);
        read_unknown[index] = 1;
        if (!first_x_seen) begin
          first_x_seen = 1;
          census($sformatf("at the first unknown result read, cycle %0d", access_cycle), first_x_file);
        end
      end else begin
        early_unknown_reads++;
        $display("note: %s reads %h in cycle %0d, before the first result", reg_name(addr), value, access_cycle);
      end
    end
    if (strict) strict_reads++;
    if (read_seen[index] && value !== read_value[index]) begin
      result_changes++;
      if (addr == LAT_ALLOC_FLOOR_SUM_MW_ADDR || addr == LAT_ALLOC_STATUS_ADDR ||
          (addr >= LAT_ALLOC_TARGET_ADDR && addr < LAT_ALLOC_TARGET_ADDR + 4 * LAT_ALLOC_TARGET_COUNT))
        alloc_changes++;
      if (addr >= LAT_DVFS_FIDX_ADDR && addr < LAT_DVFS_FIDX_ADDR + 4 * LAT_DVFS_FIDX_COUNT) dvfs_changes++;
    end
    read_seen[index]  = 1;
    read_value[index] = value;
  endtask

  // Format the low hex digit of each entry of a register array
  task automatic read_array(input int base, input int count, input int limit, output string digits,
                            output bit complete);
    logic [31:0] value;
    string digit;
    digits   = "";
    complete = 1;
    for (int i = count - 1; i >= 0; i--) begin
      if (cycle_count + 3 >= limit) complete = 0;
      if (complete) begin
        apb_read(base + 4 * i, value);
        if ((^value[3:0]) === 1'bx) digit = "x";
        else digit = $sformatf("%h", value[3:0]);
        digits = {digits, digit};
      end
    end
  endtask

  // Read every result word once, highest array entry first in each printed list
  task automatic read_results(input int limit, output bit complete);
    logic [31:0] status, total, dyn_part, leak_part, fast, short_avg, long_avg, grant, integ_lo, integ_hi;
    logic [31:0] headroom, cap_status, floor_sum, alloc_status, busy, vreg_err_lo, vreg_err_hi;
    logic [31:0] pll_err_lo, pll_err_hi;
    string targets, vidx, fidx;
    int start;
    bit done;
    start    = cycle_count;
    complete = 0;
    if (cycle_count + 64 >= limit) return;
    apb_read(LAT_RESULT_STATUS_ADDR, status);
    apb_read(LAT_EST_TOTAL_MW_ADDR, total);
    apb_read(LAT_EST_DYN_MW_ADDR, dyn_part);
    apb_read(LAT_EST_LEAK_MW_ADDR, leak_part);
    apb_read(LAT_AVG_FAST_MW_ADDR, fast);
    apb_read(LAT_AVG_SHORT_MW_ADDR, short_avg);
    apb_read(LAT_AVG_LONG_MW_ADDR, long_avg);
    apb_read(LAT_CAP_GRANT_MW_ADDR, grant);
    apb_read(LAT_CAP_INTEG_LO_ADDR, integ_lo);
    apb_read(LAT_CAP_INTEG_HI_ADDR, integ_hi);
    apb_read(LAT_CAP_HEADROOM_ADDR, headroom);
    apb_read(LAT_CAP_STATUS_ADDR, cap_status);
    apb_read(LAT_ALLOC_FLOOR_SUM_MW_ADDR, floor_sum);
    apb_read(LAT_ALLOC_STATUS_ADDR, alloc_status);
    apb_read(LAT_DVFS_STATUS_ADDR, busy);
    apb_read(LAT_DVFS_VREG_ERR_LO_ADDR, vreg_err_lo);
    apb_read(LAT_DVFS_VREG_ERR_HI_ADDR, vreg_err_hi);
    apb_read(LAT_DVFS_PLL_ERR_LO_ADDR, pll_err_lo);
    apb_read(LAT_DVFS_PLL_ERR_HI_ADDR, pll_err_hi);
    read_array(LAT_ALLOC_TARGET_ADDR, LAT_ALLOC_TARGET_COUNT, limit, targets, done);
    if (!done) return;
    read_array(LAT_DVFS_VIDX_ADDR, LAT_DVFS_VIDX_COUNT, limit, vidx, done);
    if (!done) return;
    read_array(LAT_DVFS_FIDX_ADDR, LAT_DVFS_FIDX_COUNT, limit, fidx, done);
    if (!done) return;
    complete = 1;
    $display("results read in cycles %0d to %0d: status %h, estimator %0d %0d %0d mW, averages %0d %0d %0d mW",
             start, cycle_count - 1, status, total, dyn_part, leak_part, fast, short_avg, long_avg);
    $display("  grant %0d mW, integrator %h%h, headroom %h, capping status %h, floor sum %0d mW, allocator status %h",
             grant, integ_hi, integ_lo, headroom, cap_status, floor_sum, alloc_status);
    $display("  DVFS status %h, errors %h%h %h%h, targets %s, voltage indices %s, locked P-states %s", busy,
             vreg_err_hi, vreg_err_lo, pll_err_hi, pll_err_lo, targets, vidx, fidx);
  endtask

  // Program the loop, read every result once before the first result and then until the end
  task automatic run_firmware();
    logic [31:0] pending;
    bit complete;

    // Enable the sequencer and the three power limits in automatic mode
    apb_write(LAT_DVFS_CTRL_ADDR, 32'h1);
    apb_write(LAT_LIM_ENABLE_ADDR, 32'h7);
    apb_write(LAT_ALLOC_MANUAL_ADDR, 32'h0);

    // Program the three power limits
    apb_write(LAT_LIM_FAST_MW_ADDR, LIMIT_FAST_MW);
    apb_write(LAT_LIM_SHORT_MW_ADDR, LIMIT_SHORT_MW);
    apb_write(LAT_LIM_LONG_MW_ADDR, LIMIT_LONG_MW);

    // Program the estimator tables and scales
    for (int i = 0; i < LAT_EST_WEIGHT_COUNT; i++) apb_write(LAT_EST_WEIGHT_ADDR + 4 * i, 200 + 40 * (i / 8) + 10 * (i % 8));
    for (int i = 0; i < LAT_EST_LEAK_COUNT; i++) apb_write(LAT_EST_LEAK_ADDR + 4 * i, 300 + 20 * (i / 8) + 10 * (i % 8));
    apb_write(LAT_EST_DYN_SCALE_ADDR, DYN_SCALE);
    apb_write(LAT_EST_LEAK_SCALE_ADDR, LEAK_SCALE);

    // Program the allocator floors and price tables
    for (int k = 0; k < LAT_ALLOC_FLOOR_MW_COUNT; k++) apb_write(LAT_ALLOC_FLOOR_MW_ADDR + 4 * k, FLOOR_MW);
    for (int q = 0; q < LAT_ALLOC_PCOEF_COUNT; q++) apb_write(LAT_ALLOC_PCOEF_ADDR + 4 * q, 1000 + 400 * q);
    for (int q = 0; q < LAT_ALLOC_VSQ_COUNT; q++) apb_write(LAT_ALLOC_VSQ_ADDR + 4 * q, 20000 + 3000 * q);

    // Commit the three groups, which must all be pending afterwards
    apb_write(LAT_LIM_COMMIT_ADDR, 32'h1);
    apb_read(LAT_LIM_PENDING_ADDR, pending);
    $display("%0d writes and the commit done by cycle %0d, LIM_PENDING %h", writes, cycle_count, pending);
    if (pending !== 32'h7) begin
      errors++;
      $display("ERROR: LIM_PENDING reads %h after the commit, not 7", pending);
    end
    if (cycle_count >= EPOCH) begin
      errors++;
      $display("ERROR: the commit ended in cycle %0d, after the first epoch boundary", cycle_count);
    end

    // Read every result once before the first result is due
    early_reads = reads;
    read_results(cycles, complete);
    early_reads = reads - early_reads;
    if (!complete || cycle_count > first_result_cycle) begin
      errors++;
      $display("ERROR: the reads before the first result did not end by cycle %0d", first_result_cycle);
    end
    $display("%0d result read(s) before the first result, %0d of them unknown", early_reads, early_unknown_reads);

    // Read every result in a loop from the first result on
    while (cycle_count < first_result_cycle) @(negedge clk);
    complete = 1;
    while (complete) begin
      read_results(cycles, complete);
      if (complete) sweeps++;
    end
  endtask

  // Drive telemetry beats in every present core's slots, sensor samples once an epoch, and the acknowledges
  task automatic drive_inputs();
    int epoch;
    int slot;
    int core;
    int beat;
    logic [15:0] count_even;
    logic [15:0] count_odd;
    for (int c = 0; c < cycles; c++) begin
      epoch = c / EPOCH;
      slot  = c % EPOCH - 16;

      // Send the beat of this slot cycle
      tlm_valid = '0;
      tlm_data  = '0;
      if (slot >= 0 && slot < 256) begin
        core = slot / 4;
        beat = slot % 4;
        count_even = 16'(600 + 7 * core + 50 * beat + 40 * (epoch % 5));
        count_odd  = 16'(900 - 5 * core + 30 * beat + 25 * (epoch % 3));
        if (!core_pg[core]) begin
          tlm_valid[core]          = 1'b1;
          tlm_data[32*core+:32] = {count_odd, count_even};
        end
      end

      // Send current and thermal samples at epoch cycle 512
      cur_valid   = '0;
      therm_valid = '0;
      if (c % EPOCH == 512) begin
        cur_valid   = '1;
        therm_valid = '1;
        for (int r = 0; r < NRAIL; r++) cur_sample[12*r+:12] = 12'(12'h300 + 12'h40 * r + 8 * (epoch % 4));
        for (int k = 0; k < NCLUSTER; k++) therm_code[10*k+:10] = 10'(10'h0C0 + 8 * k + 16 * (epoch % 4));
      end

      // Acknowledge a few cycles after a request rises and drop it a few cycles after the request falls
      for (int v = 0; v < NV; v++) begin
        if (vreg_req[v] === 1'b1 && !vreg_ack[v]) begin
          vreg_wait[v]++;
          if (vreg_wait[v] >= VREG_ACK_DELAY + v % 4) begin
            vreg_ack[v]  = 1'b1;
            vreg_wait[v] = 0;
            vreg_acks++;
          end
        end else if (vreg_req[v] !== 1'b1 && vreg_ack[v]) begin
          vreg_wait[v]++;
          if (vreg_wait[v] >= ACK_DROP_DELAY) begin
            vreg_ack[v]  = 1'b0;
            vreg_wait[v] = 0;
          end
        end else vreg_wait[v] = 0;
      end
      for (int f = 0; f < NF; f++) begin
        if (pll_req[f] === 1'b1 && !pll_ack[f]) begin
          pll_wait[f]++;
          if (pll_wait[f] >= PLL_ACK_DELAY + f % 4) begin
            pll_ack[f]  = 1'b1;
            pll_wait[f] = 0;
            pll_acks++;
          end
        end else if (pll_req[f] !== 1'b1 && pll_ack[f]) begin
          pll_wait[f]++;
          if (pll_wait[f] >= ACK_DROP_DELAY) begin
            pll_ack[f]  = 1'b0;
            pll_wait[f] = 0;
          end
        end else pll_wait[f] = 0;
      end
      @(negedge clk);
    end
    tlm_valid   = '0;
    cur_valid   = '0;
    therm_valid = '0;
  endtask

  // Count what lands at the core ports and each request that rises
  task automatic count_port_events(input int c);
    if ((^core_pstate_update) !== 1'bx && (^core_pstate) !== 1'bx) begin
      pstate_landings += $countones(core_pstate_update);
      for (int i = 0; i < NCORE; i++)
        if (core_pstate_update[i] && core_pstate[4*i+:4] > pstate_max) pstate_max = core_pstate[4*i+:4];
    end
    if ((^core_thr_update) !== 1'bx) thr_updates += $countones(core_thr_update);
    if ((^vreg_req) !== 1'bx && (^vreg_req_last) !== 1'bx) vreg_rises += $countones(vreg_req & ~vreg_req_last);
    if ((^pll_req) !== 1'bx && (^pll_req_last) !== 1'bx) pll_rises += $countones(pll_req & ~pll_req_last);
    vreg_req_last = vreg_req;
    pll_req_last  = pll_req;
    if (c % EPOCH == EPOCH - 1) begin
      census($sformatf("at the end of epoch %0d", c / EPOCH), "");
      $display("epoch %0d: %0d P-state landing(s) at core ports so far, highest P-state %0d, %0d regulator and %0d PLL request(s)",
               c / EPOCH, pstate_landings, pstate_max, vreg_rises, pll_rises);
    end
  endtask

  // Check the outputs in every cycle from cycle 0
  task automatic watch_outputs();
    int bad;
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
      if (do_loop) count_port_events(c);
      if (census_step > 0 && c >= census_from && c <= census_to && (c - census_from) % census_step == 0)
        census($sformatf("in cycle %0d", c), $sformatf("%s_%0d.txt", census_prefix, c));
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
  endtask

  // Fail a loop run that did not show the loop working
  task automatic check_loop();
    logic [31:0] status;
    status = read_value[LAT_RESULT_STATUS_ADDR >> 2];
    $display("loop summary: %0d writes, %0d reads (%0d from the first result on, %0d unknown), %0d full result sweeps",
             writes, reads, strict_reads, unknown_reads, sweeps);
    $display("loop summary: %0d result change(s), %0d of allocator results, %0d of locked P-states",
             result_changes, alloc_changes, dvfs_changes);
    $display("loop summary: %0d P-state landing(s) at core ports, highest P-state %0d, %0d throttle update(s)",
             pstate_landings, pstate_max, thr_updates);
    $display("loop summary: %0d regulator and %0d PLL request(s), %0d and %0d acknowledged", vreg_rises,
             pll_rises, vreg_acks, pll_acks);
    if (sweeps < 1) begin
      errors++;
      $display("ERROR: no full sweep of the result registers after the first result");
    end
    if (pstate_landings == 0) begin
      errors++;
      $display("ERROR: no P-state command reached a core port");
    end
    if (alloc_changes == 0) begin
      errors++;
      $display("ERROR: no allocator result changed");
    end
    if (dvfs_changes == 0) begin
      errors++;
      $display("ERROR: no locked P-state changed");
    end
    if (vreg_rises == 0) begin
      errors++;
      $display("ERROR: no regulator request occurred");
    end
    if (pll_rises == 0) begin
      errors++;
      $display("ERROR: no PLL request occurred");
    end
    if (status !== 32'hF) begin
      errors++;
      $display("ERROR: RESULT_STATUS last read %h, not F", status);
    end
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
    issue_rate  = '0;
    vreg_ack    = '0;
    pll_ack     = '0;
    cur_valid   = '0;
    cur_sample  = '0;
    therm_valid = '0;
    therm_code  = '0;
  end

  initial begin
    int bad;
    errors           = 0;
    vreg_risen       = '0;
    pll_risen        = '0;
    vreg_code_checks = 0;
    pll_code_checks  = 0;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 2048;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("FLOP_FILE=%s", flop_file)) flop_file = "x_flops.txt";
    if (!$value$plusargs("FIRST_X_FILE=%s", first_x_file)) first_x_file = "x_flops_first_x.txt";
    do_read = $value$plusargs("READ_ADDR=%h", read_addr);
    do_loop = $test$plusargs("LOOP");

    // Gate cores 5 and 60 to 63 unless told otherwise
    if (!$value$plusargs("GATED=%h", gated_cores)) gated_cores = 64'hF000_0000_0000_0020;

    // List the flops at X every CENSUS_STEP cycles from CENSUS_FROM to CENSUS_TO, when asked
    if (!$value$plusargs("CENSUS_STEP=%d", census_step)) census_step = 0;
    if (!$value$plusargs("CENSUS_FROM=%d", census_from)) census_from = 0;
    if (!$value$plusargs("CENSUS_TO=%d", census_to)) census_to = -1;
    if (!$value$plusargs("CENSUS_PREFIX=%s", census_prefix)) census_prefix = "x_flops_cycle";
    first_result_cycle = EPOCH + EST_RESULT_CYCLE;
    if (do_loop)
      $display("reset from X: %0d reset cycle(s), then %0d cycles of the epoch loop, results read from cycle %0d",
               reset_cycles, cycles, first_result_cycle);
    else if (do_read)
      $display("reset from X: %0d reset cycle(s), then %0d cycles with an APB read of 0x%03x set up in cycle 0",
               reset_cycles, cycles, read_addr);
    else
      $display("reset from X: %0d reset cycle(s), then %0d cycles with idle inputs", reset_cycles,
               cycles);
    if (LAT_NV != NV || LAT_NF != NF || LAT_DVFS_VIDX_COUNT != NV || LAT_DVFS_FIDX_COUNT != NF) begin
      errors++;
      $display("ERROR: the register header gives %0d regulators and %0d PLLs, the bench %0d and %0d", LAT_NV, LAT_NF,
               NV, NF);
    end
    if (do_loop && cycles < first_result_cycle + 3 * EPOCH) begin
      errors++;
      $display("ERROR: %0d cycles do not reach two full epoch loops past the first result", cycles);
    end

    // Confirm the flops start at X before the first edge
    #(HALF_PERIOD / 2);
    census("before the first clock edge", "");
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
    census("after the reset edges", "");

    // Release reset and set up the read in cycle 0
    rst_n = 1'b1;
    if (do_read) begin
      psel  = 1'b1;
      paddr = 14'(read_addr);
    end

    // Run the loop alongside the output checks, or check the idle outputs alone
    if (do_loop) begin
      core_pg      = gated_cores;
      cycle_count  = 0;
      loop_running = 1;
      fork
        watch_outputs();
        drive_inputs();
        run_firmware();
      join
      check_loop();
    end else watch_outputs();
    census($sformatf("after %0d cycles", cycles), flop_file);

    // Print the verdict
    $display("%0d of %0d cycles had an output with X or Z", bad_cycles, cycles);
    $display("codes checked: %0d of %0d regulator and %0d of %0d PLL port(s) with a request risen, in %0d and %0d port cycles",
             $countones(vreg_risen), NV, $countones(pll_risen), NF, vreg_code_checks, pll_code_checks);
    if (first_bad >= 0) $display("the first was cycle %0d", first_bad);
    if (errors == 0) $display("RESET CHECK PASSED");
    else $display("RESET CHECK FAILED with %0d error(s)", errors);
    $finish;
  end

endmodule
