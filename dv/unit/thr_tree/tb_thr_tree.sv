// Throttle tree unit testbench
`include "lat_unit_tb.svh"

module tb_thr_tree;

  import lat_pkg::*;

  logic   clk;
  int     nreq;
  logic   done16;
  logic   done64;
  int     errors16;
  int     errors64;
  longint cycle;

  lat_unit_clock #(.HALF_PERIOD_PS(5)) u_clock (.o_clk(clk));

  // Count cycles and stop a run that never finishes
  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(200000),
      .o_cycle(cycle)
  );

  // Pick the arbiter size under test
  initial begin
    if (!$value$plusargs("NREQ=%d", nreq)) nreq = 16;
    if (nreq != 16 && nreq != 64) begin
      $display("TEST FAILED: +NREQ must be 16 or 64, got %0d", nreq);
      $finish;
    end
    $display("tb_thr_tree: NREQ %0d", nreq);
  end

  thr_tree_env #(
      .NREQ(16)
  ) u_env16 (
      .i_clk   (clk),
      .i_enable(nreq == 16),
      .o_done  (done16),
      .o_errors(errors16)
  );

  thr_tree_env #(
      .NREQ(64)
  ) u_env64 (
      .i_clk   (clk),
      .i_enable(nreq == 64),
      .o_done  (done64),
      .o_errors(errors64)
  );

  // Report the selected environment
  initial begin
    @(posedge clk);
    wait (nreq == 16 ? done16 : done64);
    lat_unit_pkg::finish_test(nreq == 16 ? errors16 : errors64);
  end

endmodule

// One tree with its requesters, reference model and checks
module thr_tree_env
  import lat_pkg::*;
#(
    parameter int NREQ = 16
) (
    input  logic i_clk,
    input  logic i_enable,
    output logic o_done,
    output int   o_errors
);

  localparam int DEPTH = 3;

  // Inputs of one cycle as the model sees them
  typedef struct {
    thr_lane_t level;
    logic      epoch;
    logic      cmd_valid;
    ps_cmd_t   cmd;
  } record_t;

  logic                   rst_n;
  thr_lane_t              thr_level;
  logic                   epoch;
  logic       [ NREQ-1:0] ps_req;
  ps_cmd_t    [ NREQ-1:0] ps_cmd;
  logic       [ NREQ-1:0] ps_gnt;
  thr_level_t [NCORE-1:0] core_level;
  logic       [NCORE-1:0] core_level_update;
  pstate_t    [NCORE-1:0] core_pstate;
  logic       [NCORE-1:0] core_pstate_update;
  logic       [NCORE-1:0] core_epoch;

  lat_thr_tree #(
      .NREQ(NREQ)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_thr_level         (thr_level),
      .i_epoch             (epoch),
      .i_ps_req            (ps_req),
      .i_ps_cmd            (ps_cmd),
      .o_ps_gnt            (ps_gnt),
      .o_core_thr_level    (core_level),
      .o_core_thr_update   (core_level_update),
      .o_core_pstate       (core_pstate),
      .o_core_pstate_update(core_pstate_update),
      .o_core_epoch        (core_epoch)
  );

  // Model state
  record_t    hist             [DEPTH];
  int         ptr;
  logic       model_live;
  thr_level_t exp_level        [NCORE];
  logic       exp_level_update [NCORE];
  pstate_t    exp_pstate       [NCORE];
  logic       exp_pstate_update[NCORE];
  logic       exp_epoch        [NCORE];
  int         wait_cycles      [ NREQ];

  // Test statistics
  int         errors;
  int         landed_mode      [    4];
  int         port_hits        [NCORE];
  int         grants;
  int         contended;
  int         level_changes;
  int         epochs_seen;
  int         resets;
  int         max_wait;

  string      test;
  int         seed;
  int         cycles;

  // Decode the cores a command addresses, one core at a time
  function automatic logic addressed(ps_cmd_t cmd, int core);
    case (cmd.mode)
      PS_MODE_CORE: return int'(cmd.dest) == core;
      PS_MODE_CLUSTER: return int'(cmd.dest[5:2]) == core / 4;
      PS_MODE_GROUP: return cmd.group_mask[core/16];
      default: return 1'b1;
    endcase
  endfunction

  function automatic record_t zero_record();
    record_t r;
    r.level = '0;
    r.epoch = 1'b0;
    r.cmd_valid = 1'b0;
    r.cmd = '0;
    return r;
  endfunction

  function automatic ps_cmd_t random_cmd();
    ps_cmd_t c;
    c.valid = 1'($urandom_range(0, 1));
    c.mode = ps_mode_e'($urandom_range(0, 3));
    c.dest = 6'($urandom_range(0, 63));
    c.group_mask = 4'($urandom_range(0, 15));
    c.pstate = 4'($urandom_range(0, 15));
    return c;
  endfunction

  task automatic error(string what);
    errors++;
    if (errors <= 20) $display("ERROR [NREQ %0d cycle %0d] %s", NREQ, tb_thr_tree.cycle, what);
  endtask

  // Reset the model as the edge with reset low does
  task automatic model_reset();
    for (int i = 0; i < DEPTH; i++) hist[i] = zero_record();
    ptr = 0;
    for (int c = 0; c < NCORE; c++) begin
      exp_level[c] = '0;
      exp_level_update[c] = 1'b0;
      exp_pstate[c] = '0;
      exp_pstate_update[c] = 1'b0;
      exp_epoch[c] = 1'b0;
    end
    model_live = 1'b1;
  endtask

  // Compare every output of this cycle with the model
  task automatic check_outputs();
    if (!model_live) return;
    for (int c = 0; c < NCORE; c++) begin
      if (core_level[c] !== exp_level[c])
        error($sformatf("core %0d level %0d, expected %0d", c, core_level[c], exp_level[c]));
      if (core_level_update[c] !== exp_level_update[c])
        error(
            $sformatf(
            "core %0d level update %0b, expected %0b", c, core_level_update[c], exp_level_update[c]
            ));
      if (core_pstate_update[c] !== exp_pstate_update[c])
        error($sformatf(
              "core %0d pstate update %0b, expected %0b",
              c,
              core_pstate_update[c],
              exp_pstate_update[c]
              ));
      if (core_pstate[c] !== exp_pstate[c])
        error($sformatf("core %0d pstate %0d, expected %0d", c, core_pstate[c], exp_pstate[c]));
      if (core_epoch[c] !== exp_epoch[c])
        error($sformatf("core %0d epoch %0b, expected %0b", c, core_epoch[c], exp_epoch[c]));
    end
  endtask

  // Grant of this cycle from the round-robin rule
  function automatic int expected_grant();
    for (int k = 0; k < NREQ; k++) begin
      int r = (ptr + k) % NREQ;
      if (ps_req[r]) return r;
    end
    return -1;
  endfunction

  // Check the grant and advance the model by one edge
  task automatic model_step();
    record_t rec;
    int g;
    int waiting;

    if (!rst_n) begin
      if (ps_gnt !== '0) error("grant while in reset");
      model_reset();
      for (int r = 0; r < NREQ; r++) wait_cycles[r] = 0;
      return;
    end

    // Arbiter
    g = expected_grant();
    waiting = 0;
    for (int r = 0; r < NREQ; r++) begin
      if (ps_req[r]) waiting++;
      if (ps_gnt[r] !== (r == g))
        error($sformatf(
              "grant bit %0d is %0b, expected grant to %0d (pointer %0d)", r, ps_gnt[r], g, ptr));
    end
    if (waiting > 1) contended++;
    rec.level = thr_level;
    rec.epoch = epoch;
    rec.cmd_valid = g >= 0;
    rec.cmd = g >= 0 ? ps_cmd[g] : '0;
    if (g >= 0) begin
      ptr = (g + 1) % NREQ;
      grants++;
    end

    // Fairness bound on every held request
    for (int r = 0; r < NREQ; r++) begin
      if (ps_req[r] && r != g) begin
        wait_cycles[r]++;
        if (wait_cycles[r] > max_wait) max_wait = wait_cycles[r];
        if (wait_cycles[r] >= NREQ)
          error($sformatf("requester %0d waited %0d cycles", r, wait_cycles[r]));
      end else begin
        wait_cycles[r] = 0;
      end
    end

    // Shift the history, the oldest record reaches the ports
    for (int i = DEPTH - 1; i > 0; i--) hist[i] = hist[i-1];
    hist[0] = rec;

    for (int c = 0; c < NCORE; c++) begin
      thr_level_t level;
      level = hist[DEPTH-1].level[c/16];
      exp_level_update[c] = level != exp_level[c];
      exp_level[c] = level;
      exp_epoch[c] = hist[DEPTH-1].epoch;
      exp_pstate_update[c] = hist[DEPTH-1].cmd_valid && addressed(hist[DEPTH-1].cmd, c);
      if (exp_pstate_update[c]) exp_pstate[c] = hist[DEPTH-1].cmd.pstate;
    end
  endtask

  // Count what reached the ports
  task automatic collect();
    logic any_landed;
    any_landed = 1'b0;
    for (int c = 0; c < NCORE; c++) begin
      if (core_pstate_update[c]) begin
        port_hits[c]++;
        any_landed = 1'b1;
      end
      if (core_level_update[c]) level_changes++;
    end
    if (core_epoch[0]) epochs_seen++;
    if (any_landed && model_live) landed_mode[hist[DEPTH-1].cmd.mode]++;
  endtask

  // Directed command queue, one entry per command to send
  typedef struct {
    int      requester;
    ps_cmd_t cmd;
  } directed_t;

  directed_t directed[$];

  task automatic build_directed();
    ps_cmd_t c;
    for (int core = 0; core < NCORE; core++) begin
      c = random_cmd();
      c.mode = PS_MODE_CORE;
      c.dest = 6'(core);
      directed.push_back('{$urandom_range(0, NREQ - 1), c});
    end
    for (int cl = 0; cl < NCLUSTER; cl++) begin
      c = random_cmd();
      c.mode = PS_MODE_CLUSTER;
      c.dest = {4'(cl), 2'($urandom_range(0, 3))};
      directed.push_back('{$urandom_range(0, NREQ - 1), c});
    end
    for (int m = 0; m < 16; m++) begin
      c = random_cmd();
      c.mode = PS_MODE_GROUP;
      c.group_mask = 4'(m);
      directed.push_back('{$urandom_range(0, NREQ - 1), c});
    end
    for (int i = 0; i < 4; i++) begin
      c = random_cmd();
      c.mode = PS_MODE_BCAST;
      directed.push_back('{$urandom_range(0, NREQ - 1), c});
    end
  endtask

  // Requester and throttle stimulus of one cycle
  int   request_pct;
  int   level_pct;
  int   reset_pct;
  int   epoch_period;
  logic granted_prev [NREQ];

  task automatic drive(int n);
    // Retire or keep each request
    for (int r = 0; r < NREQ; r++) begin
      if (granted_prev[r]) ps_req[r] = 1'b0;
    end
    if (test == "modes") begin
      // Send the directed list one command at a time, gaps between
      if (ps_req == '0 && directed.size() > 0 && ($urandom_range(0, 3) == 0)) begin
        directed_t d;
        d = directed.pop_front();
        ps_req[d.requester] = 1'b1;
        ps_cmd[d.requester] = d.cmd;
      end
    end else begin
      for (int r = 0; r < NREQ; r++) begin
        if (!ps_req[r] && ($urandom_range(0, 99) < request_pct)) begin
          ps_req[r] = 1'b1;
          ps_cmd[r] = random_cmd();
        end
      end
    end

    // Throttle levels, sometimes unchanged, sometimes every group at once
    if ($urandom_range(0, 99) < level_pct) begin
      if ($urandom_range(0, 3) == 0) begin
        thr_level_t l;
        l = 3'($urandom_range(0, 7));
        for (int g = 0; g < NGROUP; g++) thr_level[g] = l;
      end else begin
        thr_level[$urandom_range(0, NGROUP-1)] = 3'($urandom_range(0, 7));
      end
    end

    epoch = (n % epoch_period) == 0;

    // Reset in mid-traffic
    if (n > 8 && ($urandom_range(0, 999) < reset_pct)) begin
      rst_n = 1'b0;
      resets++;
    end else begin
      rst_n = 1'b1;
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    thr_level = '0;
    epoch = 1'b0;
    ps_req = '0;
    ps_cmd = '0;
    model_live = 1'b0;
    errors = 0;
    grants = 0;
    contended = 0;
    level_changes = 0;
    epochs_seen = 0;
    resets = 0;
    max_wait = 0;
    for (int m = 0; m < 4; m++) landed_mode[m] = 0;
    for (int c = 0; c < NCORE; c++) port_hits[c] = 0;
    for (int r = 0; r < NREQ; r++) begin
      granted_prev[r] = 1'b0;
      wait_cycles[r]  = 0;
    end

    wait (i_enable === 1'b1);
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    void'($urandom(seed * 7919 + NREQ));
    $display("thr_tree_env: test %s, NREQ %0d, seed %0d, %0d cycles", test, NREQ, seed, cycles);

    request_pct = 30;
    level_pct = 20;
    reset_pct = 0;
    epoch_period = 64;
    case (test)
      "modes": begin
        build_directed();
        level_pct = 5;
      end
      "random": ;
      "fair":   request_pct = 100;
      "reset":  reset_pct = 4;
      default: begin
        error($sformatf("unknown +TEST=%s", test));
        o_errors = errors;
        o_done = 1'b1;
      end
    endcase

    // Hold reset for two cycles
    repeat (2) begin
      @(negedge i_clk);
      rst_n = 1'b0;
      #1;
      model_step();
    end

    for (int n = 0; n < cycles && !o_done; n++) begin
      @(negedge i_clk);
      drive(n);
      #1;
      check_outputs();
      collect();
      for (int r = 0; r < NREQ; r++) granted_prev[r] = ps_gnt[r];
      model_step();
      if (test == "modes" && directed.size() == 0 && ps_req == '0 && n > 0 && errors == 0
          && (n % 64) == 63) begin
        // Let the last command land before stopping
        repeat (4) begin
          @(negedge i_clk);
          drive(n);
          #1;
          check_outputs();
          collect();
          for (int r = 0; r < NREQ; r++) granted_prev[r] = ps_gnt[r];
          model_step();
        end
        break;
      end
      if ((n % 5000) == 4999)
        $display("progress: cycle %0d, %0d grants, %0d errors", n + 1, grants, errors);
    end

    // Require evidence that the test exercised what it claims
    $display("summary: grants %0d, contended cycles %0d, max wait %0d, level updates %0d", grants,
             contended, max_wait, level_changes);
    $display("summary: landed core %0d cluster %0d group %0d bcast %0d, epochs %0d, resets %0d",
             landed_mode[0], landed_mode[1], landed_mode[2], landed_mode[3], epochs_seen, resets);
    if (grants == 0) error("no command was granted");
    if (epochs_seen == 0) error("no epoch strobe reached the cores");
    if (level_changes == 0) error("no throttle level update was seen");
    for (int m = 0; m < 4; m++)
    if (landed_mode[m] == 0) error($sformatf("no command of mode %0d landed", m));
    if (test == "modes") begin
      if (directed.size() != 0) error("directed commands left unsent");
      for (int c = 0; c < NCORE; c++)
      if (port_hits[c] < 4) error($sformatf("core %0d hit %0d times", c, port_hits[c]));
    end
    if (test != "modes" && contended == 0) error("no cycle with competing requests");
    if (test == "fair" && max_wait != NREQ - 1)
      error($sformatf("max wait %0d with all requesting", max_wait));
    if (test == "reset" && resets == 0) error("no reset in mid-traffic");
    o_errors = errors;
    o_done = 1'b1;
  end

  lat_unit_coverage u_coverage (
      .i_clk  (i_clk),
      .i_rst_n(rst_n)
  );

endmodule
