// DVFS frequency domain unit testbench
`include "lat_unit_tb.svh"

module tb_dvfs_fdom;
  import lat_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int TIMEOUT = 20;
  localparam int GAP = 4;
  localparam int ACK_DELAY = 3;
  localparam int DROP_DELAY = 2;
  localparam int WATCHDOG_CYCLES = 20000;

  logic                    clk;
  logic                    rst_n;
  vf_entry_t [NPSTATE-1:0] vf;
  pstate_t                 boot_pstate;
  fcode_t                  ceiling;
  logic                    target_valid;
  pstate_t                 target;
  logic                    ack;
  logic                    ps_gnt;
  logic                    err_clr;

  fcode_t                  fhb;
  logic                    boot;
  pstate_t                 target_used;
  logic                    err;
  logic                    busy;
  logic                    unexpected;
  logic                    req;
  fcode_t                  code;
  pstate_t                 fidx;
  logic                    ps_req;
  pstate_t                 ps_pstate;

  // PLL model
  bit                      stuck;
  bit                      grant_with_ack;
  logic                    ps_gnt_bench;
  logic                    ps_gnt_model;
  int                      high_for;
  int                      low_for;
  int                      acks;

  int                      errors;
  longint                  cycle;

  lat_dvfs_fdom u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (1'b1),
      .i_vf          (vf),
      .i_boot_pstate (boot_pstate),
      .i_boot_fcode  (vf[boot_pstate].fcode),
      .i_timeout     (16'(TIMEOUT)),
      .i_gap         (16'(GAP)),
      .i_target_valid(target_valid),
      .i_target      (target),
      .i_ceiling     (ceiling),
      .i_vnormal     (1'b1),
      .i_vstart      (1'b0),
      .o_fhb         (fhb),
      .o_boot        (boot),
      .o_target      (target_used),
      .i_err_clr     (err_clr),
      .o_err         (err),
      .o_busy        (busy),
      .o_unexpected  (unexpected),
      .o_req         (req),
      .o_code        (code),
      .i_ack         (ack),
      .o_fidx        (fidx),
      .o_ps_req      (ps_req),
      .o_ps_pstate   (ps_pstate),
      .i_ps_gnt      (ps_gnt)
  );

  lat_unit_clock #(.HALF_PERIOD_PS(HALF_PERIOD)) u_clock (.o_clk(clk));

  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(WATCHDOG_CYCLES),
      .o_cycle(cycle)
  );

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Acknowledge a request after a delay, drop after the withdrawal unless stuck
  always @(negedge clk) begin
    ps_gnt_model <= 1'b0;
    if (!rst_n) begin
      ack      <= 1'b0;
      high_for <= 0;
      low_for  <= 0;
    end else begin
      high_for <= req ? high_for + 1 : 0;
      low_for  <= req ? 0 : low_for + 1;
      if (req && high_for + 1 >= ACK_DELAY) begin
        ack <= 1'b1;
        if (!ack && grant_with_ack) ps_gnt_model <= 1'b1;
      end
      if (!req && ack && !stuck && low_for + 1 >= DROP_DELAY) ack <= 1'b0;
    end
  end

  assign ps_gnt = ps_gnt_bench || ps_gnt_model;

  // Count the acknowledges the engine takes, a high acknowledge under a high request
  always @(posedge clk) begin
    if (rst_n && req && ack) acks <= acks + 1;
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Load a new target for one cycle
  task automatic load_target(pstate_t value);
    target_valid = 1'b1;
    target = value;
    @(negedge clk);
    target_valid = 1'b0;
  endtask

  // Wait for a lock and check the command it raises in the next cycle
  task automatic expect_lock(pstate_t index, int limit);
    int waited;
    int seen;
    seen = acks;
    while (acks == seen && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (acks == seen) begin
      fail($sformatf("no acknowledge of P%0d", index));
      return;
    end
    if (code !== vf[index].fcode) fail($sformatf("code 0x%02h for P%0d", code, index));
    if (ps_req !== 1'b1 || ps_pstate !== index)
      fail($sformatf("command %0b P%0d after the lock of P%0d", ps_req, ps_pstate, index));
    if (fidx !== index) fail($sformatf("locked P%0d, expected P%0d", fidx, index));
  endtask

  // Grant the waiting command for one cycle
  task automatic grant();
    ps_gnt_bench = 1'b1;
    @(negedge clk);
    ps_gnt_bench = 1'b0;
  endtask

  // A waiting command holds back the next request until the cycle after its grant
  task automatic command_blocks_start();
    $display("tb_dvfs_fdom: new target while the command of P0 waits for its grant");
    load_target(pstate_t'(5));
    wait_cycles(60);
    if (req !== 1'b0) fail("request raised while a command waits");
    if (ps_req !== 1'b1) fail("command dropped without a grant");
    grant();
    if (ps_req !== 1'b0) fail("command still up in the cycle after its grant");
    if (req !== 1'b0) fail("request up in the cycle after the grant");
    @(negedge clk);
    if (req !== 1'b1 || code !== vf[5].fcode)
      fail($sformatf("request %0b code 0x%02h two cycles after the grant", req, code));
    expect_lock(pstate_t'(5), 20);
  endtask

  // A retry that is acknowledged in the grant cycle keeps the command up
  task automatic retry_lock_in_grant();
    $display("tb_dvfs_fdom: retry acknowledged in the grant cycle of the previous lock");
    grant();
    wait_cycles(10);
    if (ack !== 1'b0 || busy !== 1'b0) fail("handshake of P5 not complete");
    stuck = 1'b1;
    load_target(pstate_t'(2));
    expect_lock(pstate_t'(2), 40);

    // Release the acknowledge after the Fall timeout, inside the gap
    wait_cycles(TIMEOUT + 2);
    if (req !== 1'b0) fail("request up during the stuck acknowledge");
    stuck = 1'b0;

    // Grant the waiting command in the cycle the retry is acknowledged
    grant_with_ack = 1'b1;
    expect_lock(pstate_t'(2), 200);
    grant_with_ack = 1'b0;
    wait_cycles(5);
    if (ps_req !== 1'b1 || ps_pstate !== pstate_t'(2))
      fail($sformatf("command %0b P%0d after a lock in the grant cycle", ps_req, ps_pstate));
    grant();
    if (ps_req !== 1'b0) fail("command still up after the second grant");
    if (err !== 1'b0) fail("error flag after a successful retry");
  endtask

  // Boot P-state above the ceiling boots at P0 and raises once the ceiling allows it
  task automatic boot_above_ceiling();
    $display("tb_dvfs_fdom: boot P-state 8 with the ceiling at the P0 frequency");
    expect_lock(pstate_t'(0), 100);
    if (boot !== 1'b0) fail("still in boot mode after the P0 lock");
    grant();
    wait_cycles(60);
    if (req !== 1'b0) fail("raise requested above the ceiling");
    if (fidx !== pstate_t'(0)) fail($sformatf("locked P%0d under the P0 ceiling", fidx));

    // Lift the ceiling as a regulator acknowledge of P8 would
    $display("tb_dvfs_fdom: ceiling raised to the P8 frequency");
    ceiling = vf[8].fcode;
    expect_lock(pstate_t'(8), 40);
    grant();
  endtask

  // Boot P-state within the ceiling boots there at once
  task automatic boot_within_ceiling();
    $display("tb_dvfs_fdom: boot P-state 8 with the ceiling at the P8 frequency");
    expect_lock(pstate_t'(8), 100);
    grant();
    wait_cycles(20);
    if (req !== 1'b0) fail("request after the boot lock at the target");
  endtask

  // Reset for one cycle with the ceiling back at the P0 frequency, as after a controller reset
  // The code must hold until the next request rises, which carries the boot code. The acknowledge
  // is low at the first start after the reset, so that start and the rise share their cycle.
  task automatic reset_holding(fcode_t held, fcode_t next, int limit);
    int waited;
    waited = 0;
    ceiling = vf[0].fcode;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    while (req !== 1'b1 && waited < limit) begin
      if (code !== held) fail($sformatf("code 0x%02h after the reset, held 0x%02h", code, held));
      @(negedge clk);
      waited++;
    end
    if (req !== 1'b1) begin
      fail("no request after the reset");
    end else if (code !== next) begin
      fail($sformatf("request code 0x%02h after the reset, expected 0x%02h", code, next));
    end
  endtask

  // A one-cycle reset keeps the code, a code above the new ceiling included
  task automatic reset_hold();
    $display("tb_dvfs_fdom: one-cycle reset after the lock of P8");
    expect_lock(pstate_t'(8), 100);
    grant();
    wait_cycles(10);
    if (req !== 1'b0 || busy !== 1'b0) fail("handshake of P8 not complete");
    reset_holding(vf[8].fcode, vf[0].fcode, 40);
    expect_lock(pstate_t'(0), 40);
    grant();

    $display("tb_dvfs_fdom: one-cycle reset while the request of P8 is high");
    ceiling = vf[8].fcode;
    wait_cycles(1);
    for (int n = 0; n < 40 && req !== 1'b1; n++) @(negedge clk);
    if (req !== 1'b1 || code !== vf[8].fcode) begin
      fail($sformatf("request %0b code 0x%02h for the raise to P8", req, code));
    end
    reset_holding(vf[8].fcode, vf[0].fcode, 40);
    expect_lock(pstate_t'(0), 40);
    grant();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "command_and_retry";
    errors = 0;
    stuck = 1'b0;
    target_valid = 1'b0;
    target = '0;
    ps_gnt_bench = 1'b0;
    grant_with_ack = 1'b0;
    acks = 0;
    err_clr = 1'b0;
    for (int q = 0; q < NPSTATE; q++) begin
      vf[q].vcode = vcode_t'(8 * q + 4);
      vf[q].fcode = fcode_t'(16 * q + 8);
    end
    boot_pstate = '0;
    ceiling = '1;
    if (test != "command_and_retry") boot_pstate = pstate_t'(8);
    if (test == "boot_low") ceiling = vf[0].fcode;
    if (test == "boot_fits" || test == "reset_hold") ceiling = vf[8].fcode;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;

    // Run the chosen sequence
    if (test == "command_and_retry") begin
      expect_lock(pstate_t'(0), 100);
      command_blocks_start();
      retry_lock_in_grant();
    end else if (test == "boot_low") begin
      boot_above_ceiling();
    end else if (test == "boot_fits") begin
      boot_within_ceiling();
    end else if (test == "reset_hold") begin
      reset_hold();
    end else begin
      fail({"unknown test ", test});
    end

    lat_unit_pkg::finish_test(errors);
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
