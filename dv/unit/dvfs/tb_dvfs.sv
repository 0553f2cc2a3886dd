// DVFS sequencer unit testbench
`include "lat_unit_tb.svh"

module tb_dvfs;

  import lat_cfg_pkg::*;
  import lat_pkg::*;

  // Ports, regulators first, then PLLs
  localparam int NP = NV + NF;
  localparam int ABORT_MAX = 256;

  // Device faults
  localparam int FAULT_NONE = 0;
  localparam int FAULT_LATE = 1;
  localparam int FAULT_MISSING = 2;
  localparam int FAULT_STUCK = 3;
  localparam int FAULT_AFTER_WD = 4;
  localparam int FAULT_SKIP = 5;

  // Regulator engine states
  localparam int ENGINE_GAP = 0;
  localparam int ENGINE_LOW = 1;
  localparam int ENGINE_IDLE = 2;
  localparam int ENGINE_RISE = 3;
  localparam int ENGINE_FALL = 4;
  localparam int ENGINE_ERROR = 5;

  // Clock, reset and timebase
  logic clk;
  logic rst_n;
  longint cyc;
  longint tb;
  logic epoch_start;
  epoch_cycle_t epoch_cycle;

  // Sequencer ports
  dvfs_cfg_t cfg;
  logic [NV-1:0] vreg_err_clr;
  logic [NF-1:0] pll_err_clr;
  logic target_valid;
  pstate_t [NA-1:0] target;
  gb_level_t [NV-1:0] gb_level;
  gb_step_t gb_step;
  logic [NV-1:0] vreg_req;
  vcode_t [NV-1:0] vreg_code;
  logic [NV-1:0] vreg_ack_sync;
  logic [NF-1:0] pll_req;
  fcode_t [NF-1:0] pll_code;
  logic [NF-1:0] pll_ack_sync;
  logic [NF-1:0] ps_req;
  ps_cmd_t [NF-1:0] ps_cmd;
  logic [NF-1:0] ps_gnt;
  vrep_t [NV-1:0] vrep;
  pstate_t [NV-1:0] vidx;
  gb_level_t [NV-1:0] vlevel;
  pstate_t [NF-1:0] fidx;
  logic [NV-1:0] vreg_err;
  logic [NF-1:0] pll_err;
  logic busy;
  logic ack_unexpected;

  // Port view, index p over regulators then PLLs
  logic [NP-1:0] req_all;
  logic [NP-1:0] ack_sync_all;
  logic [NP-1:0] err_all;
  logic [NP-1:0] ack_port;
  logic [NP-1:0] ack_s1;
  logic [NP-1:0] ack_s2;
  int code_all[NP];

  // Device models
  int dev_value[NP];
  int dev_goal[NP];
  bit dev_active[NP];
  bit dev_reached[NP];
  int dev_timer[NP];
  int dev_slew[NP];
  int dev_lock[NP];
  int dev_lat[NP];
  int dev_latcnt[NP];
  bit dev_ack[NP];
  longint dev_drop_at[NP];
  longint dev_late_at[NP];
  longint dev_late_end[NP];
  longint dev_deadline[NP];
  int dev_fault[NP];
  bit dev_req_q[NP];
  bit dev_align[NP];
  longint hold_until[NP];
  bit hold_in_reset[NP];
  longint inject_until[NP];

  // Checker state
  bit req_q[NP];
  bit ack_q[NP];
  bit err_q[NP];
  int code_q[NP];
  int highcnt[NP];
  int lowcnt[NP];
  int ackhigh_low[NP];
  bit withdrawn[NP];
  bit ack_in_req[NP];
  bit in_flight[NP];
  bit completing[NP];
  int evidence[NP];
  int exp_idx[NP];
  longint last_rise[NP];
  longint last_rise_tb[NP];
  longint last_fall[NP];
  longint last_ack[NP];
  longint err_rise_at[NP];
  longint last_clear[NP];
  int rises[NP];
  int acks[NP];
  int errors_seen[NP];
  bit fresh_b[NP];
  int vlb_b[NV];
  int fhb_b[NF];
  bit v_known[NV];
  bit f_booted[NF];
  bit any_ack_v[NV];
  int acked_vcode[NV];
  int changes_in_epoch[NV];
  vrep_t exp_rep[NV];
  int rep_start[NV];
  int rep_prev[NV];
  int rep_prev_vcode[NV];
  bit rep_changed[NV];
  int rep_at[NV];
  bit ps_pend_b[NF];
  int ps_q_b[NF];
  longint last_enable;
  longint reset_end;
  int unexpected_expect[$];
  int target_b[NA];
  int level_b[NV];

  // Guardband model: level targets, loaded targets and the move of each regulator
  int lt_b[NV];
  int tgt_ld[NA];
  bit tgt_ld_valid;
  bit boot_b[NV];
  int vlevel_b[NV];
  int move_q[NV];
  int move_l[NV];
  int move_code[NV];
  int rep_start_level[NV];
  int rep_prev_level[NV];
  int level_starts;
  int ps_ptr;
  logic [NF-1:0] gnt_nxt;
  int clear_delay[NP];

  // Regulator engine model and start prediction
  int engine[NV];
  int engine_count[NV];
  bit engine_timed_out[NV];
  bit engine_held[NV];
  bit engine_started[NV];
  longint start_tb[NV];
  longint hold_end[NV];
  bit starts[NV];
  bit engine_lost[NV];

  // Loop bound of the per-cycle regulator checks
  // It is a variable so that Verilator does not unroll the 64 regulators of the ivr build into
  // the clocked block.
  int regulator_count = NV;
  int predicted_starts;
  int strobe_starts;
  int saturated_acks;
  int recovery_levels;

  // Run statistics
  int failures;
  int total_rises;
  int total_acks;
  int total_errors;
  int total_unexpected;
  int total_ps;
  bit checks_on;
  bit levels_on;

  // Device view of the requests and codes held through a reset
  int dev_seen[NP] = '{default: 0};
  int dev_seen_code[NP];
  int code_at_reset[NP];
  bit reset_edge_seen = 1'b0;
  bit in_reset = 1'b0;
  int resets_vreq = 0;
  int resets_preq = 0;

  // Generate the clock
  // The clock is kept in the bench, because wait_cycles counts the edge that clearing the
  // random power-up value can give at time zero, and the random runs follow from it.
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a run that never finishes
  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(400000),
      .o_cycle()
  );

  // Instance of the build under test
  `LAT_DVFS_TOP u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_epoch_start   (epoch_start),
      .i_epoch_cycle   (epoch_cycle),
      .i_vreg_err_clr  (vreg_err_clr),
      .i_pll_err_clr   (pll_err_clr),
      .i_target_valid  (target_valid),
      .i_target        (target),
      .i_gb_level      (gb_level),
      .i_gb_step       (gb_step),
      .o_vreg_req      (vreg_req),
      .o_vreg_code     (vreg_code),
      .i_vreg_ack      (vreg_ack_sync),
      .o_pll_req       (pll_req),
      .o_pll_code      (pll_code),
      .i_pll_ack       (pll_ack_sync),
      .o_ps_req        (ps_req),
      .o_ps_cmd        (ps_cmd),
      .i_ps_gnt        (ps_gnt),
      .o_vrep          (vrep),
      .o_vidx          (vidx),
      .o_vlevel        (vlevel),
      .o_fidx          (fidx),
      .o_vreg_err      (vreg_err),
      .o_pll_err       (pll_err),
      .o_busy          (busy),
      .o_ack_unexpected(ack_unexpected)
  );

  // Flatten the ports
  always_comb begin
    for (int d = 0; d < NV; d++) begin
      req_all[d]  = vreg_req[d];
      err_all[d]  = vreg_err[d];
      code_all[d] = int'(vreg_code[d]);
    end
    for (int f = 0; f < NF; f++) begin
      req_all[NV+f]  = pll_req[f];
      err_all[NV+f]  = pll_err[f];
      code_all[NV+f] = int'(pll_code[f]);
    end
  end

  assign vreg_ack_sync = ack_s2[NV-1:0];
  assign pll_ack_sync  = ack_s2[NP-1:NV];
  assign ack_sync_all  = ack_s2;
  assign epoch_cycle   = epoch_cycle_t'(tb);
  assign epoch_start   = epoch_cycle == '0;

  // Report a failure and stop after a few
  task automatic fail(string msg);
    failures++;
    $display("TEST FAILED: cycle %0d (timebase %0d): %s", cyc, tb, msg);
    if (failures >= 10) begin
      $finish;
    end
  endtask

  // Table lookups
  function automatic int max_val(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int vidx_of(int code);
    for (int q = 0; q < NPSTATE; q++) begin
      if (int'(cfg.vf[q].vcode) == code) return q;
    end
    return -1;
  endfunction

  function automatic int fidx_of(int code);
    for (int q = 0; q < NPSTATE; q++) begin
      if (int'(cfg.vf[q].fcode) == code) return q;
    end
    return -1;
  endfunction

  // Highest table frequency allowed at an actual voltage
  function automatic int fmax_at(int volt);
    int best;
    best = -1;
    for (int q = 0; q < NPSTATE; q++) begin
      if (int'(cfg.vf[q].vcode) <= volt && int'(cfg.vf[q].fcode) > best) begin
        best = int'(cfg.vf[q].fcode);
      end
    end
    return best;
  endfunction

  // Guardband code of a move, from the table and GB_STEP
  function automatic int guard_code(int q, int level);
    int sum;
    sum = int'(cfg.vf[q].vcode) + level * int'(gb_step);
    return (sum > 255) ? 255 : sum;
  endfunction

  // Voltage target of a regulator from the loaded targets
  function automatic int vtarget_of(int d);
    int best;
    best = 0;
    for (int j = 0; j < F_PER_V; j++) begin
      best = max_val(best, tgt_ld_valid ? tgt_ld[d*F_PER_V+j] : int'(cfg.boot_pstate));
    end
    return best;
  endfunction

  function automatic int timeout_of(int p);
    int t;
    t = (p < NV) ? int'(cfg.vreg_timeout) : int'(cfg.pll_timeout);
    return (t < 1) ? 1 : t;
  endfunction

  function automatic int gap_len();
    return (cfg.req_gap < 16'd1) ? 1 : int'(cfg.req_gap);
  endfunction

  function automatic int reg_of(int f);
    return f / F_PER_V;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Default VF table, codes rising strictly with the P-state
  function automatic dvfs_cfg_t default_cfg();
    dvfs_cfg_t c;
    c = '0;
    for (int q = 0; q < NPSTATE; q++) begin
      c.vf[q].vcode = vcode_t'(8'h50 + 8 * q);
      c.vf[q].fcode = fcode_t'(8'h40 + 12 * q);
    end
    c.enable = 1'b0;
    c.boot_pstate = '0;
    c.vreg_timeout = 16'd400;
    c.pll_timeout = 16'd200;
    c.req_gap = 16'd300;
    return c;
  endfunction

  // Timebase and synchronizers
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      tb <= 0;
      ack_s1 <= '0;
      ack_s2 <= '0;
    end else begin
      tb <= tb + 1;
      ack_s1 <= ack_port;
      ack_s2 <= ack_s1;
    end
  end

  // Device step for one port
  task automatic device_step(int p);
    bit req;
    bit rise;
    bit fall;
    int t;
    req = req_all[p];
    rise = req && !dev_req_q[p];
    fall = !req && dev_req_q[p];
    t = timeout_of(p);

    if (rise) begin
      dev_goal[p] = code_all[p];
      dev_active[p] = 1'b1;
      dev_reached[p] = 1'b0;
      dev_timer[p] = 0;
      dev_latcnt[p] = 0;
      dev_late_at[p] = -1;
      dev_deadline[p] = -1;
      if (dev_fault[p] == FAULT_LATE) begin
        dev_lat[p] = t + rand_range(5, 40);
      end else begin
        dev_lat[p] = rand_range(0, 20);
      end
      // A PLL may run at the higher of the two frequencies while it relocks
      if (p >= NV) begin
        dev_value[p] = max_val(dev_value[p], dev_goal[p]);
      end
    end

    // Move toward the code
    if (dev_active[p] && !dev_reached[p]) begin
      dev_timer[p]++;
      if (p < NV) begin
        if (dev_timer[p] >= dev_slew[p]) begin
          dev_timer[p] = 0;
          if (dev_value[p] < dev_goal[p]) dev_value[p]++;
          else if (dev_value[p] > dev_goal[p]) dev_value[p]--;
        end
        if (dev_value[p] == dev_goal[p]) dev_reached[p] = 1'b1;
      end else if (dev_timer[p] >= dev_lock[p]) begin
        dev_value[p]   = dev_goal[p];
        dev_reached[p] = 1'b1;
      end
    end

    // Acknowledge once there
    if (dev_active[p] && dev_reached[p] && !dev_ack[p]) begin
      dev_latcnt[p]++;
      if (req && (dev_fault[p] == FAULT_NONE || dev_fault[p] == FAULT_STUCK)) begin
        // An aligned device is seen acknowledging in epoch cycle 1023
        if (dev_latcnt[p] >= dev_lat[p] && (!dev_align[p] || tb % EPOCH_CYCLES == 1020)) begin
          dev_ack[p] = 1'b1;
        end
      end else if (!req && dev_fault[p] == FAULT_LATE && dev_deadline[p] >= 0) begin
        if (dev_latcnt[p] >= dev_lat[p] && cyc < dev_deadline[p] - 40) begin
          dev_ack[p] = 1'b1;
          dev_drop_at[p] = cyc + rand_range(5, 30);
          dev_active[p] = 1'b0;
        end
      end
    end

    if (fall) begin
      if (dev_ack[p]) begin
        if (dev_fault[p] != FAULT_STUCK) begin
          dev_drop_at[p] = cyc + rand_range(0, 60);
        end else begin
          dev_drop_at[p] = -1;
        end
        dev_active[p] = 1'b0;
      end else begin
        dev_deadline[p] = cyc + ABORT_MAX - 10;
        // A skipping device lets its first request time out and answers the retry
        if (dev_fault[p] == FAULT_SKIP) begin
          dev_fault[p] = FAULT_NONE;
        end
        if (dev_fault[p] == FAULT_AFTER_WD) begin
          dev_late_at[p]  = cyc + rand_range(1, 3);
          dev_late_end[p] = dev_late_at[p] + rand_range(20, 150);
          dev_active[p]   = 1'b0;
        end else if (dev_fault[p] != FAULT_LATE) begin
          dev_active[p] = 1'b0;
        end
      end
    end

    // Late acknowledge just after a withdrawal
    if (dev_late_at[p] >= 0 && cyc == dev_late_at[p]) begin
      dev_ack[p] = 1'b1;
      dev_drop_at[p] = dev_late_end[p];
      dev_late_at[p] = -1;
    end

    // Abort a late device that ran out of time
    if (!req && dev_active[p] && dev_deadline[p] >= 0 && cyc >= dev_deadline[p]) begin
      dev_active[p] = 1'b0;
    end

    // Drop the acknowledge
    if (dev_ack[p] && dev_drop_at[p] >= 0 && cyc >= dev_drop_at[p] && !req) begin
      dev_ack[p] = 1'b0;
      dev_drop_at[p] = -1;
    end
    if (dev_ack[p] && !req && dev_fault[p] != FAULT_STUCK && dev_drop_at[p] < 0) begin
      dev_drop_at[p] = cyc + rand_range(0, 60);
    end

    dev_req_q[p] = req;
  endtask

  // Device models and the port acknowledge
  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n) begin
        device_step(p);
      end else begin
        // Reset drives every request low
        if (dev_req_q[p]) begin
          dev_req_q[p] = 1'b0;
          if (dev_ack[p]) dev_drop_at[p] = cyc + rand_range(0, 60);
          else dev_active[p] = 1'b0;
        end
        if (dev_ack[p] && dev_drop_at[p] >= 0 && cyc >= dev_drop_at[p]) begin
          dev_ack[p] = 1'b0;
          dev_drop_at[p] = -1;
        end
      end
      ack_port[p] <= dev_ack[p] || (cyc < hold_until[p]) || hold_in_reset[p] && !rst_n
          || (cyc < inject_until[p]);
    end
  end

  // Grant P-state commands one a cycle, round robin, with back-pressure
  always @(posedge clk) begin
    gnt_nxt = '0;
    if (rst_n && ($urandom % 4 != 0)) begin
      for (int k = 0; k < NF; k++) begin
        int f;
        f = (ps_ptr + k) % NF;
        if (ps_req[f] && gnt_nxt == '0) begin
          gnt_nxt[f] = 1'b1;
          ps_ptr = (f + 1) % NF;
        end
      end
    end
    // Never grant a command that is granted in this cycle
    gnt_nxt = gnt_nxt & ~ps_gnt;
    ps_gnt <= rst_n ? gnt_nxt : '0;
  end

  // Reset the checker state
  task automatic checker_reset();
    for (int p = 0; p < NP; p++) begin
      req_q[p] = 1'b0;
      ack_q[p] = 1'b0;
      err_q[p] = 1'b0;
      code_q[p] = 0;
      highcnt[p] = 0;
      lowcnt[p] = 0;
      ackhigh_low[p] = 0;
      withdrawn[p] = 1'b0;
      ack_in_req[p] = 1'b0;
      in_flight[p] = 1'b0;
      completing[p] = 1'b0;
      evidence[p] = 0;
      exp_idx[p] = 0;
      last_ack[p] = -1;
      fresh_b[p] = 1'b0;
    end
    tgt_ld_valid = 1'b0;
    for (int k = 0; k < NA; k++) tgt_ld[k] = 0;
    for (int d = 0; d < NV; d++) begin
      lt_b[d] = 0;
      boot_b[d] = 1'b1;
      vlevel_b[d] = 0;
      move_q[d] = 0;
      move_l[d] = 0;
      move_code[d] = 0;
      rep_start_level[d] = 0;
      rep_prev_level[d] = 0;
      engine[d] = ENGINE_GAP;
      engine_count[d] = 0;
      engine_timed_out[d] = 1'b0;
      engine_held[d] = 1'b0;
      engine_started[d] = 1'b0;
      start_tb[d] = -1;
      hold_end[d] = -1;
      engine_lost[d] = 1'b0;
      vlb_b[d] = 0;
      v_known[d] = 1'b0;
      any_ack_v[d] = 1'b0;
      acked_vcode[d] = 0;
      changes_in_epoch[d] = 0;
      exp_rep[d] = '{
          old_idx: '0,
          new_idx: '0,
          old_level: '0,
          new_level: '0,
          n_old: epoch_span_t'(1024),
          vcode: '0
      };
      rep_start[d] = 0;
      rep_prev[d] = 0;
      rep_prev_vcode[d] = 0;
      rep_changed[d] = 1'b0;
      rep_at[d] = 1024;
    end
    for (int f = 0; f < NF; f++) begin
      fhb_b[f] = 255;
      f_booted[f] = 1'b0;
      ps_pend_b[f] = 1'b0;
      ps_q_b[f] = 0;
    end
  endtask

  // Check the rules at a request rise
  task automatic check_rise(int p);
    int q;
    int t;
    longint boundary;
    t = timeout_of(p);
    rises[p]++;
    total_rises++;
    if (ack_q[p]) fail($sformatf("port %0d request rose after a high acknowledge", p));
    if (withdrawn[p] && lowcnt[p] < gap_len() + 1) begin
      fail($sformatf("port %0d request low only %0d cycles after a withdrawal", p, lowcnt[p]));
    end
    if (tb < gap_len() + 1) begin
      fail($sformatf("port %0d request rose %0d cycles after reset", p, tb));
    end
    if (!in_flight[p] && (tb - last_enable) > t + 2 && !cfg.enable) begin
      fail($sformatf("port %0d started a handshake while disabled", p));
    end
    if (p < NV) begin
      // Every rise, a retry included, carries the code of the move started last
      q = move_q[p];
      if (code_all[p] != move_code[p]) begin
        fail($sformatf(
             "regulator %0d code %0h, expected %0h of P%0d level %0d",
             p,
             code_all[p],
             move_code[p],
             move_q[p],
             move_l[p]
             ));
      end
      for (int j = 0; j < F_PER_V; j++) begin
        int f;
        f = p * F_PER_V + j;
        if (!f_booted[f]) fail($sformatf("regulator %0d requested before PLL %0d booted", p, f));
        if (fhb_b[f] > int'(cfg.vf[q].fcode)) begin
          fail($sformatf("regulator %0d request to P%0d below PLL %0d bound %0h", p, q, f, fhb_b[f]
               ));
        end
      end
      // A new handshake waits out the epoch of the last acknowledge
      if (!in_flight[p] && last_ack[p] >= 0) begin
        boundary = ((last_ack[p] + 1) / EPOCH_CYCLES + 1) * EPOCH_CYCLES;
        if (tb < boundary + 1) begin
          fail($sformatf(
               "regulator %0d new request at %0d, last acknowledge %0d", p, tb, last_ack[p]));
        end
      end
    end else begin
      int f;
      int d;
      int boot_q;
      f = p - NV;
      d = reg_of(f);
      q = fidx_of(code_all[p]);
      if (q < 0) begin
        fail($sformatf("PLL %0d code %0h not in the table", f, code_all[p]));
        return;
      end
      if (code_all[p] > int'(cfg.vf[vlb_b[d]].fcode)) begin
        fail($sformatf("PLL %0d request %0h above the ceiling of P%0d", f, code_all[p], vlb_b[d]));
      end
      if (!f_booted[f]) begin
        // Boot at P0 when the boot P-state does not fit the ceiling
        boot_q = int'(cfg.boot_pstate);
        if (cfg.vf[boot_q].fcode > cfg.vf[vlb_b[d]].fcode) boot_q = 0;
        if (q != boot_q) fail($sformatf("PLL %0d boot request P%0d, expected P%0d", f, q, boot_q));
      end else begin
        if (!in_flight[p] && fresh_b[p] && (q > exp_idx[p] || q > target_b[f])) begin
          fail($sformatf("PLL %0d fresh request P%0d raises", f, q));
        end
        if (!in_flight[p] && !fresh_b[p] && q > exp_idx[p] && !v_known[d]) begin
          fail($sformatf("PLL %0d raise to P%0d with regulator %0d unknown", f, q, d));
        end
      end
      fhb_b[f] = max_val(fhb_b[f], code_all[p]);
    end
    in_flight[p] = 1'b1;
    withdrawn[p] = 1'b0;
    ack_in_req[p] = 1'b0;
    last_rise[p] = cyc;
    last_rise_tb[p] = tb;
  endtask

  // Decide from the model whether regulator d starts a move in this cycle
  // The decision reads the model before the ports of this cycle update it, as the design decides
  // on its registers.
  task automatic predict_start(int d, output bit start);
    int q;
    int level;
    bit want;
    bit fits;
    bit boot_fit;
    bit strobe;
    start = 1'b0;
    if (engine_lost[d]) return;

    // Choose the index and level by mode
    if (boot_b[d]) begin
      boot_fit = 1'b1;
      want = 1'b1;
      for (int j = 0; j < F_PER_V; j++) begin
        if (fhb_b[d*F_PER_V+j] > int'(cfg.vf[cfg.boot_pstate].fcode)) boot_fit = 1'b0;
        if (!f_booted[d*F_PER_V+j]) want = 1'b0;
      end
      q = boot_fit ? int'(cfg.boot_pstate) : 0;
      level = lt_b[d];
    end else if (fresh_b[d]) begin
      q = vlb_b[d];
      level = move_l[d];
      want = 1'b1;
    end else begin
      q = vtarget_of(d);
      level = lt_b[d];
      want = q != exp_idx[d] || level != vlevel_b[d];
    end

    // Apply the fit, hold, enable and engine conditions
    fits = 1'b1;
    for (int j = 0; j < F_PER_V; j++) begin
      if (fhb_b[d*F_PER_V+j] > int'(cfg.vf[q].fcode)) fits = 1'b0;
    end
    start = engine[d] == ENGINE_IDLE && cfg.enable && tb > hold_end[d] && want && fits;

    // Read the start strobe where the acknowledge is high
    // Such a start moves the engine to Low with the request held, so no port shows it until the
    // acknowledge falls.
    if (engine[d] == ENGINE_IDLE && ack_sync_all[d]) begin
      strobe = u_dut.u_core.vstart[d];
      if (strobe != start) begin
        fail($sformatf(
             "regulator %0d start strobe %0b with the acknowledge high, expected %0b (P%0d level %0d)",
             d,
             strobe,
             start,
             q,
             level
             ));
        start = strobe;
      end
      if (start) strobe_starts++;
    end
    if (!start) return;

    // Take the move
    predicted_starts++;
    if (fresh_b[d] && guard_code(q, level) != guard_code(q, lt_b[d])) recovery_levels++;
    if (!boot_b[d] && !fresh_b[d] && q == exp_idx[d]) level_starts++;
    move_q[d] = q;
    move_l[d] = level;
    move_code[d] = guard_code(q, level);
    if (q < vlb_b[d]) vlb_b[d] = q;
    start_tb[d] = tb;
  endtask

  // Compare the regulator request and error flag with the engine model
  // The first difference is reported and the model of that regulator stops until the next reset,
  // because it no longer knows the engine state.
  task automatic check_engine(int d);
    bit req;
    bit err;
    req = req_all[d];
    err = err_all[d];
    if (engine_lost[d]) return;
    if (engine[d] == ENGINE_RISE && !req) begin
      if (engine_started[d]) begin
        fail($sformatf(
             "regulator %0d did not start its move to P%0d level %0d in epoch cycle %0d",
             d,
             move_q[d],
             move_l[d],
             start_tb[d] % EPOCH_CYCLES
             ));
      end else begin
        fail($sformatf("regulator %0d did not raise its retry", d));
      end
      engine_lost[d] = 1'b1;
    end else if (engine[d] != ENGINE_RISE && req) begin
      if (engine[d] == ENGINE_IDLE) begin
        fail($sformatf(
             "regulator %0d started in epoch cycle %0d, not expected (%s, P%0d level %0d, acknowledged P%0d level %0d, held to %0d, enable %0b)",
             d,
             (tb - 1) % EPOCH_CYCLES,
             boot_b[d] ? "boot" : fresh_b[d] ? "fresh" : "normal",
             vtarget_of(
                 d
             ),
             lt_b[d],
             exp_idx[d],
             vlevel_b[d],
             hold_end[d],
             cfg.enable
             ));
      end else begin
        fail($sformatf("regulator %0d request high in engine state %0d", d, engine[d]));
      end
      engine_lost[d] = 1'b1;
    end else if (err != (engine[d] == ENGINE_ERROR)) begin
      fail($sformatf("regulator %0d error flag %0b in engine state %0d", d, err, engine[d]));
      engine_lost[d] = 1'b1;
    end
  endtask

  // Step the engine model of regulator d over this cycle
  task automatic step_engine(int d, bit start);
    int spent;
    int next;
    bit ack;
    bit timeout;
    spent = engine_count[d] + 1;
    next = engine[d];
    ack = ack_sync_all[d];
    timeout = 1'b0;
    case (engine[d])
      ENGINE_GAP: if (spent >= gap_len()) next = ENGINE_LOW;
      ENGINE_LOW: begin
        if (!ack) next = engine_held[d] ? ENGINE_RISE : ENGINE_IDLE;
        else if (spent >= timeout_of(d)) timeout = 1'b1;
      end
      ENGINE_IDLE: begin
        if (start) begin
          engine_held[d] = 1'b1;
          engine_started[d] = 1'b1;
          next = ack ? ENGINE_LOW : ENGINE_RISE;
        end
      end
      ENGINE_RISE: begin
        if (ack) next = ENGINE_FALL;
        else if (spent >= timeout_of(d)) timeout = 1'b1;
      end
      ENGINE_FALL: begin
        if (!ack) next = ENGINE_IDLE;
        else if (spent >= timeout_of(d)) timeout = 1'b1;
      end
      default: if (vreg_err_clr[d]) next = ENGINE_GAP;
    endcase

    // First timeout keeps the move for a retry, the second fails the domain
    if (timeout) begin
      next = engine_timed_out[d] ? ENGINE_ERROR : ENGINE_GAP;
      engine_timed_out[d] = 1'b1;
    end
    if (next != ENGINE_LOW && next != ENGINE_RISE) engine_started[d] = 1'b0;
    if (next == ENGINE_IDLE || next == ENGINE_ERROR || engine[d] == ENGINE_ERROR) begin
      engine_held[d] = 1'b0;
    end
    if (next == ENGINE_IDLE || engine[d] == ENGINE_ERROR) engine_timed_out[d] = 1'b0;
    engine_count[d] = (next == engine[d]) ? spent : 0;
    engine[d] = next;
  endtask

  // Widen the PLL high bounds by the requests that rose in this cycle
  // The bound widens at the start, one cycle before the rise, so the regulator decisions of this
  // cycle already see it.
  task automatic widen_pll_bounds();
    for (int f = 0; f < NF; f++) begin
      if (req_all[NV+f] && !req_q[NV+f]) fhb_b[f] = max_val(fhb_b[f], code_all[NV+f]);
    end
  endtask

  // Check one port in one cycle
  task automatic check_port(int p);
    bit req;
    bit ack;
    bit err;
    int t;
    req = req_all[p];
    ack = ack_sync_all[p];
    err = err_all[p];
    t   = timeout_of(p);

    if (req && !req_q[p]) check_rise(p);
    if (req && req_q[p] && code_all[p] != code_q[p]) begin
      fail($sformatf("port %0d code changed while requested", p));
    end
    if (req && err) fail($sformatf("port %0d requests while in error", p));

    // Timed phases
    if (req) begin
      highcnt[p]++;
      lowcnt[p] = 0;
      if (highcnt[p] > t) fail($sformatf("port %0d request high %0d cycles", p, highcnt[p]));
      if (highcnt[p] == t && !ack) evidence[p]++;
    end else begin
      highcnt[p] = 0;
      lowcnt[p]++;
    end
    if (!req && ack) begin
      ackhigh_low[p]++;
      if (ackhigh_low[p] % t == 0) evidence[p]++;
    end else begin
      ackhigh_low[p] = 0;
    end

    // Acknowledge of the code
    if (req && ack) begin
      ack_in_req[p] = 1'b1;
      acks[p]++;
      total_acks++;
      last_ack[p] = tb;
      fresh_b[p]  = 1'b0;
      if (p < NV) begin
        exp_idx[p] = move_q[p];
        vlevel_b[p] = move_l[p];
        boot_b[p] = 1'b0;
        vlb_b[p] = exp_idx[p];
        v_known[p] = 1'b1;
        any_ack_v[p] = 1'b1;
        acked_vcode[p] = code_all[p];
        hold_end[p] = ((tb + 1) / EPOCH_CYCLES + 1) * EPOCH_CYCLES - 1;
        if (int'(cfg.vf[move_q[p]].vcode) + move_l[p] * int'(gb_step) > 255) saturated_acks++;
      end else begin
        int f;
        f = p - NV;
        exp_idx[p] = fidx_of(code_all[p]);
        fhb_b[f] = code_all[p];
        f_booted[f] = 1'b1;
        ps_pend_b[f] = 1'b1;
        ps_q_b[f] = exp_idx[p];
      end
    end

    // Fall of the request
    if (!req && req_q[p]) begin
      last_fall[p]  = cyc;
      withdrawn[p]  = !ack_in_req[p];
      completing[p] = ack_in_req[p];
      if (!ack_in_req[p]) withdrawn[p] = 1'b1;
    end
    if (!req && completing[p] && !ack) begin
      completing[p] = 1'b0;
      in_flight[p]  = 1'b0;
      evidence[p]   = 0;
    end
    if (!req && completing[p] && ack && ackhigh_low[p] >= t) begin
      // The return phase timed out, so a withdrawal follows
      completing[p] = 1'b0;
      withdrawn[p]  = 1'b1;
    end

    // Error flag
    if (err && !err_q[p]) begin
      err_rise_at[p] = cyc;
      errors_seen[p]++;
      total_errors++;
      if (evidence[p] < 2) begin
        fail($sformatf("port %0d error after %0d timeouts seen", p, evidence[p]));
      end
      in_flight[p] = 1'b0;
      completing[p] = 1'b0;
      evidence[p] = 0;
      fresh_b[p] = 1'b1;
      if (p < NV) begin
        v_known[p] = 1'b0;
        boot_b[p]  = 1'b0;
      end else f_booted[p-NV] = 1'b1;
    end
    if (!err && err_q[p]) begin
      withdrawn[p]  = 1'b1;
      last_clear[p] = cyc;
    end

    req_q[p]  = req;
    ack_q[p]  = ack;
    err_q[p]  = err;
    code_q[p] = code_all[p];
  endtask

  // Check the sequencer outputs against the expected state of this cycle
  task automatic check_outputs();
    // Acknowledged and locked indices
    for (int d = 0; d < NV; d++) begin
      if (int'(vidx[d]) != exp_idx[d]) begin
        fail($sformatf("o_vidx[%0d] %0d, expected %0d", d, vidx[d], exp_idx[d]));
      end
      if (int'(vlevel[d]) != vlevel_b[d]) begin
        fail($sformatf("o_vlevel[%0d] %0d, expected %0d", d, vlevel[d], vlevel_b[d]));
      end
      if (vrep[d] != exp_rep[d]) begin
        fail($sformatf(
             "o_vrep[%0d] {%0d %0d %0d %0d %0d %0h}, expected {%0d %0d %0d %0d %0d %0h}",
             d,
             vrep[d].old_idx,
             vrep[d].new_idx,
             vrep[d].old_level,
             vrep[d].new_level,
             vrep[d].n_old,
             vrep[d].vcode,
             exp_rep[d].old_idx,
             exp_rep[d].new_idx,
             exp_rep[d].old_level,
             exp_rep[d].new_level,
             exp_rep[d].n_old,
             exp_rep[d].vcode
             ));
      end
    end
    for (int f = 0; f < NF; f++) begin
      if (int'(fidx[f]) != exp_idx[NV+f]) begin
        fail($sformatf("o_fidx[%0d] %0d, expected %0d", f, fidx[f], exp_idx[NV+f]));
      end
    end

    // P-state commands
    for (int f = 0; f < NF; f++) begin
      ps_cmd_t want;
      want = '0;
      if (ps_pend_b[f]) begin
        want.valid  = 1'b1;
        want.pstate = pstate_t'(ps_q_b[f]);
`ifdef LAT_VARIANT_IVR
        want.mode = PS_MODE_CORE;
        want.dest = 6'(f);
`else
        want.mode = PS_MODE_CLUSTER;
        want.dest = {4'(f), 2'b00};
`endif
      end
      if (ps_req[f] != ps_pend_b[f]) begin
        fail($sformatf("o_ps_req[%0d] %0b, expected %0b", f, ps_req[f], ps_pend_b[f]));
      end else if (ps_cmd[f] != want) begin
        fail($sformatf("o_ps_cmd[%0d] %0h, expected %0h", f, ps_cmd[f], want));
      end
      if (ps_gnt[f] && ps_req[f]) begin
        total_ps++;
      end
    end

    // Busy covers every request
    if (!busy && ((|vreg_req) || (|pll_req) || (|ps_req))) begin
      fail("o_busy low with a request high");
    end
  endtask

  // Update the expected report and P-state commands for the next cycle
  task automatic expect_next();
    for (int d = 0; d < NV; d++) begin
      int vcode_now;
      bit moved;
      vcode_now = any_ack_v[d] ? acked_vcode[d] : int'(cfg.vf[0].vcode);
      moved = (int'(vidx[d]) != rep_prev[d]) || (int'(vlevel[d]) != rep_prev_level[d]);
      if (epoch_start) begin
        exp_rep[d].old_idx = pstate_t'(rep_start[d]);
        exp_rep[d].new_idx = pstate_t'(rep_prev[d]);
        exp_rep[d].old_level = gb_level_t'(rep_start_level[d]);
        exp_rep[d].new_level = gb_level_t'(rep_prev_level[d]);
        exp_rep[d].n_old = rep_changed[d] ? epoch_span_t'(rep_at[d]) : epoch_span_t'(1024);
        exp_rep[d].vcode = vcode_t'(rep_prev_vcode[d]);
        rep_start[d] = int'(vidx[d]);
        rep_start_level[d] = int'(vlevel[d]);
        rep_changed[d] = 1'b0;
        changes_in_epoch[d] = moved ? 1 : 0;
      end else if (moved) begin
        changes_in_epoch[d]++;
        if (changes_in_epoch[d] > 1) begin
          fail($sformatf("regulator %0d changed twice in one epoch", d));
        end
        if (!rep_changed[d]) begin
          rep_changed[d] = 1'b1;
          rep_at[d] = int'(epoch_cycle);
        end
      end
      rep_prev[d] = int'(vidx[d]);
      rep_prev_level[d] = int'(vlevel[d]);
      rep_prev_vcode[d] = vcode_now;
    end
    for (int f = 0; f < NF; f++) begin
      if (ps_gnt[f]) ps_pend_b[f] = 1'b0;
    end
  endtask

  // Safety of the plant: no PLL above the table frequency of its actual voltage
  task automatic check_plant();
    for (int f = 0; f < NF; f++) begin
      int limit;
      limit = fmax_at(dev_value[reg_of(f)]);
      if (dev_value[NV+f] > limit) begin
        fail($sformatf(
             "PLL %0d at %0h above %0h allowed at voltage %0h",
             f,
             dev_value[NV+f],
             limit,
             dev_value[reg_of(
                 f
             )]
             ));
      end
    end
  endtask

  // Expected unexpected-acknowledge pulses
  task automatic check_unexpected();
    bit want;
    want = 1'b0;
    for (int k = unexpected_expect.size() - 1; k >= 0; k--) begin
      if (longint'(unexpected_expect[k]) == cyc) begin
        want = 1'b1;
        unexpected_expect.delete(k);
      end else if (longint'(unexpected_expect[k]) < cyc) begin
        unexpected_expect.delete(k);
      end
    end
    if (want && !ack_unexpected) fail("o_ack_unexpected missing");
    if (ack_unexpected) total_unexpected++;
  endtask

  // Checkers, run on the values of the cycle that ends at this edge
  always @(posedge clk) begin
    if (!rst_n) begin
      checker_reset();
    end else if (checks_on) begin
      if (cfg.enable) last_enable = tb;
      check_outputs();
      check_unexpected();
      check_plant();
      expect_next();
      widen_pll_bounds();
      for (int d = 0; d < regulator_count; d++) begin
        check_engine(d);
        predict_start(d, starts[d]);
      end
      for (int p = 0; p < NP; p++) begin
        check_port(p);
      end
      for (int d = 0; d < regulator_count; d++) begin
        step_engine(d, starts[d]);
      end

      // Take the targets and levels loaded in this cycle, used from the next
      if (target_valid) begin
        tgt_ld_valid = 1'b1;
        for (int k = 0; k < NA; k++) tgt_ld[k] = int'(target[k]);
        for (int d = 0; d < NV; d++) lt_b[d] = int'(gb_level[d]);
      end
    end
  end

  // Check the codes that a device can sample and the codes held through a reset
  // A device sees the request through its own two-flop synchronizer, which the controller's
  // reset does not reach, so it can sample the code in the two cycles after any fall, a fall
  // made by a reset included. Every code must also hold through a reset and in cycles 0 to G
  // after it, before which no engine can start. The first reset cycle still shows the values
  // from before the reset, which are undefined at power-up.
  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (!reset_edge_seen) begin
        dev_seen[p] = 0;
      end else if (req_all[p]) begin
        dev_seen[p] = 2;
        dev_seen_code[p] = code_all[p];
      end else if (dev_seen[p] > 0) begin
        if (code_all[p] != dev_seen_code[p]) begin
          fail($sformatf(
               "port %0d code %0h while the device still sees the request of code %0h",
               p,
               code_all[p],
               dev_seen_code[p]
               ));
        end
        dev_seen[p]--;
      end
    end

    // Record the codes in the first reset cycle
    if (!rst_n && !in_reset) begin
      for (int p = 0; p < NP; p++) begin
        code_at_reset[p] = code_all[p];
      end
      if (reset_edge_seen && req_all[NV-1:0] != '0) resets_vreq++;
      if (reset_edge_seen && req_all[NP-1:NV] != '0) resets_preq++;
    end
    in_reset = !rst_n;

    if (reset_edge_seen && (!rst_n || tb <= gap_len())) begin
      for (int p = 0; p < NP; p++) begin
        if (code_all[p] != code_at_reset[p]) begin
          fail($sformatf("port %0d code %0h, held %0h through the reset", p, code_all[p],
                         code_at_reset[p]));
        end
      end
    end
    if (!rst_n) reset_edge_seen = 1'b1;
  end

  // Load targets for the next cycle
  task automatic load_targets();
    @(negedge clk);
    for (int k = 0; k < NA; k++) target[k] = pstate_t'(target_b[k]);
    for (int d = 0; d < NV; d++) gb_level[d] = gb_level_t'(level_b[d]);
    target_valid = 1'b1;
    @(negedge clk);
    target_valid = 1'b0;

    // Move the level inputs away from the loaded levels, which only a load may take
    for (int d = 0; d < NV; d++) gb_level[d] = ~gb_level_t'(level_b[d]);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait for an epoch cycle
  task automatic wait_epoch_cycle(int e);
    @(negedge clk);
    while (int'(epoch_cycle) != e) @(negedge clk);
  endtask

  // Clear every domain in error that has no active fault
  task automatic clear_errors(bit force_all);
    @(negedge clk);
    for (int p = 0; p < NP; p++) begin
      if (err_all[p] && (force_all || dev_fault[p] == FAULT_NONE)) begin
        last_clear[p] = cyc;
        if (p < NV) vreg_err_clr[p] = 1'b1;
        else pll_err_clr[p-NV] = 1'b1;
      end
    end
    @(negedge clk);
    vreg_err_clr = '0;
    pll_err_clr  = '0;
  endtask

  // Drop a fault and any acknowledge it left high
  task automatic heal(int p);
    dev_fault[p] = FAULT_NONE;
    if (dev_ack[p] && !req_all[p]) dev_drop_at[p] = cyc + 5;
  endtask

  // Pulse reset for a number of cycles
  task automatic pulse_reset(int n);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(n);
    rst_n = 1'b1;
    reset_end = cyc;
  endtask

  // Check that every domain reached its target
  task automatic check_converged(string where);
    for (int f = 0; f < NF; f++) begin
      if (int'(fidx[f]) != target_b[f]) begin
        fail($sformatf("%s: PLL %0d at P%0d, target P%0d", where, f, fidx[f], target_b[f]));
      end
      if (pll_err[f]) fail($sformatf("%s: PLL %0d in error", where, f));
    end
    for (int d = 0; d < NV; d++) begin
      int want;
      want = 0;
      for (int j = 0; j < F_PER_V; j++) want = max_val(want, target_b[d*F_PER_V+j]);
      if (int'(vidx[d]) != want) begin
        fail($sformatf("%s: regulator %0d at P%0d, target P%0d", where, d, vidx[d], want));
      end
      if (int'(vlevel[d]) != level_b[d]) begin
        fail($sformatf("%s: regulator %0d at level %0d, target %0d", where, d, vlevel[d], level_b[d]
             ));
      end
      if (vreg_err[d]) fail($sformatf("%s: regulator %0d in error", where, d));
    end
  endtask

  // Wait for the sequencer to settle on its targets
  task automatic settle(int epochs, string where);
    repeat (epochs) wait_epoch_cycle(1023);
    wait_cycles(2);
    check_converged(where);
    $display("[%0d] %s: settled, %0d rises, %0d acknowledges, %0d errors, %0d P-state commands",
             cyc, where, total_rises, total_acks, total_errors, total_ps);
  endtask

  // Random walk of the targets
  task automatic random_targets(int spread);
    for (int k = 0; k < NA; k++) begin
      int v;
      v = target_b[k] + rand_range(-spread, spread);
      if (v < 0) v = 0;
      if (v > NPSTATE - 1) v = NPSTATE - 1;
      target_b[k] = v;
    end
  endtask

  // Random guardband levels, most of them kept
  task automatic random_levels();
    for (int d = 0; d < NV; d++) begin
      if ($urandom % 3 == 0) level_b[d] = rand_range(0, GB_LEVELS - 1);
    end
    void'(levels_apart_from_errors());
  endtask

  // Give every regulator in error a level target apart from its failed move
  // The recovery repeats the failed move's level, so it then requests another code than the
  // level target would give.
  function automatic bit levels_apart_from_errors();
    bit changed;
    changed = 1'b0;
    for (int d = 0; d < NV; d++) begin
      if (vreg_err[d] && level_b[d] == move_l[d]) begin
        level_b[d] = (move_l[d] + rand_range(1, GB_LEVELS - 1)) % GB_LEVELS;
        changed = 1'b1;
      end
    end
    return changed;
  endfunction

  // Random run with faults, clears, enables and a reset under traffic
  task automatic run_random(int epochs);
    int reset_epoch;
    reset_epoch = epochs / 2;
    for (int e = 0; e < epochs; e++) begin
      wait_epoch_cycle(rand_range(100, 690));

      // Inject a fault on a random port, half of them on a regulator when levels move
      // A regulator error is what brings the recovery at the failed move's level.
      if ($urandom % 3 == 0) begin
        int p;
        p = rand_range(0, NP - 1);
        if (levels_on && $urandom % 2 == 0) p = rand_range(0, NV - 1);
        dev_fault[p] = rand_range(FAULT_LATE, FAULT_AFTER_WD);
      end

      // Heal some ports and clear their errors
      for (int p = 0; p < NP; p++) begin
        if (dev_fault[p] != FAULT_NONE && $urandom % 3 == 0) heal(p);
      end
      if (levels_on && levels_apart_from_errors()) load_targets();
      clear_errors(1'b0);

      // Disable for a while
      if ($urandom % 8 == 0) begin
        cfg.enable = 1'b0;
        wait_cycles(rand_range(50, 900));
        cfg.enable = 1'b1;
      end

      // Inject a spurious acknowledge on a port that is idle
      if ($urandom % 2 == 0) begin
        int p;
        p = rand_range(0, NP - 1);
        if (!req_all[p] && !in_flight[p] && !err_all[p] && !dev_ack[p] && !ack_port[p]
            && !ack_sync_all[p] && (cyc - last_fall[p]) > 1000 && (cyc - reset_end) > 1000
            && (cyc - last_clear[p]) > 1000
            && !hold_in_reset[p] && dev_fault[p] == FAULT_NONE) begin
          @(negedge clk);
          if (!req_all[p] && !ack_port[p]) begin
            inject_until[p] = cyc + 1 + rand_range(3, 40);
            $display("[%0d] spurious acknowledge on port %0d", cyc, p);
            // Port high from the next cycle, seen two cycles later, pulse one after
            unexpected_expect.push_back(int'(cyc + 1 + 3));
          end
        end
      end

      // Reset in mid-traffic with some acknowledges held through it
      if (e == reset_epoch && !$test$plusargs("NORESET")) begin
        for (int p = 0; p < NP; p++) begin
          if ($urandom % 4 == 0) begin
            hold_in_reset[p] = 1'b1;
          end
        end
        pulse_reset(rand_range(3, 20));
        for (int p = 0; p < NP; p++) begin
          if (hold_in_reset[p]) begin
            hold_until[p] = cyc + rand_range(1, 200);
            hold_in_reset[p] = 1'b0;
          end
        end
        cfg.enable = 1'b1;
      end

      wait_epoch_cycle(700);
      random_targets(4);
      if (levels_on) random_levels();
      load_targets();
      if (e % 8 == 0) begin
        $display(
            "[%0d] epoch %0d: %0d rises, %0d acknowledges, %0d errors, %0d unexpected, %0d starts",
            cyc, e, total_rises, total_acks, total_errors, total_unexpected, predicted_starts);
      end
    end

    // Heal everything and settle
    for (int p = 0; p < NP; p++) heal(p);
    wait_cycles(300);
    if (levels_on && levels_apart_from_errors()) load_targets();
    clear_errors(1'b1);
    wait_cycles(2 * gap_len() + 2000);
    clear_errors(1'b1);
    wait_epoch_cycle(700);
    random_targets(6);
    if (levels_on) random_levels();
    load_targets();
    settle(10, "random run");
  endtask

  // Wait for a port flag with a limit
  task automatic wait_for(int p, bit want_err, int limit, string what);
    int n;
    n = 0;
    while (err_all[p] != want_err) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("%s did not happen in %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // Directed faults on regulator 0 and its first PLL
  task automatic run_faults();
    int f0;
    int t;
    longint first_rise;
    int start_idx;
    f0 = NV;
    t  = timeout_of(0);

    // Start from P4 everywhere
    for (int k = 0; k < NA; k++) target_b[k] = 4;
    load_targets();
    settle(3, "start at P4");

    // Two timeouts of a missing acknowledge on a raise
    $display("[%0d] step: regulator acknowledge missing twice on a raise", cyc);
    dev_fault[0] = FAULT_MISSING;
    wait_epoch_cycle(100);
    target_b[0] = 9;
    load_targets();
    wait_for(0, 1'b1, 4 * t + 2 * gap_len() + 1500, "regulator error");
    @(negedge clk);
    if (err_rise_at[0] != last_fall[0]) begin
      fail($sformatf("error at %0d, second withdrawal at %0d", err_rise_at[0], last_fall[0]));
    end
    if (rises[0] < 2) fail("regulator error without a retry");
    if (int'(fidx[0]) != 4) fail("PLL raised without the voltage");
    if (vlb_b[0] != 4) fail($sformatf("low bound P%0d after a failed raise", vlb_b[0]));
    // Lowering proceeds but no raise while the regulator is unknown
    target_b[0] = 2;
    load_targets();
    wait_cycles(600);
    if (int'(fidx[0]) != 2) fail("PLL lowering blocked by a regulator error");
    target_b[0] = 4;
    load_targets();
    wait_cycles(600);
    if (int'(fidx[0]) != 2) fail("PLL raised on a regulator in error");
    if (!vreg_err[0] || vreg_req[0]) fail("regulator left error without a clear");
    target_b[0] = 9;
    load_targets();
    heal(0);
    clear_errors(1'b1);
    if (vreg_err[0]) fail("error flag still high after the clear");
    settle(3, "recovery after a missing acknowledge");

    // Acknowledges just after each withdrawal on a lowering
    $display("[%0d] step: acknowledges just after each withdrawal on a lowering", cyc);
    dev_fault[0] = FAULT_AFTER_WD;
    wait_epoch_cycle(100);
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 2;
    load_targets();
    wait_for(0, 1'b1, 3 * EPOCH_CYCLES, "regulator error on a lowering");
    if (vlb_b[0] != 2) fail($sformatf("low bound P%0d after a failed lowering", vlb_b[0]));
    // A raise must wait for the fresh handshake
    wait_epoch_cycle(100);
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 9;
    load_targets();
    wait_cycles(1500);
    for (int j = 0; j < F_PER_V; j++) begin
      if (int'(fidx[j]) > 2) fail($sformatf("PLL %0d raised on a regulator in error", j));
    end
    heal(0);
    clear_errors(1'b1);
    settle(4, "recovery after late acknowledges");

    // Acknowledge stuck high after a handshake
    $display("[%0d] step: acknowledge stuck high", cyc);
    dev_fault[0] = FAULT_STUCK;
    wait_epoch_cycle(100);
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 5;
    load_targets();
    wait_for(0, 1'b1, 4 * EPOCH_CYCLES, "regulator error on a stuck acknowledge");
    heal(0);
    wait_cycles(100);
    clear_errors(1'b1);
    settle(3, "recovery after a stuck acknowledge");

    // PLL lock timeout on a lowering keeps the voltage up
    $display("[%0d] step: PLL lock timeout", cyc);
    dev_fault[f0] = FAULT_MISSING;
    wait_epoch_cycle(100);
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 3;
    load_targets();
    wait_for(f0, 1'b1, 3 * EPOCH_CYCLES, "PLL error");
    @(negedge clk);
    if (err_rise_at[f0] != last_fall[f0]) begin
      fail($sformatf("PLL error at %0d, second withdrawal at %0d", err_rise_at[f0], last_fall[f0]));
    end
    settle_wait(2);
    if (int'(vidx[0]) != 5)
      fail($sformatf("regulator lowered to P%0d under a failed PLL", vidx[0]));
    heal(f0);
    clear_errors(1'b1);
    settle(3, "recovery after a PLL lock timeout");

    // Spurious acknowledge while idle
    $display("[%0d] step: spurious acknowledge", cyc);
    wait_epoch_cycle(50);
    while (busy) @(negedge clk);
    inject_until[0] = cyc + 1 + 40;
    unexpected_expect.push_back(int'(cyc + 1 + 3));
    wait_cycles(6);
    if (unexpected_expect.size() != 0) fail("unexpected acknowledge not flagged");
    // A raise started now must wait for the acknowledge to fall
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 4;
    load_targets();
    wait_cycles(20);
    if (vreg_req[0]) fail("request raised over a spurious acknowledge");
    settle(2, "raise after a spurious acknowledge");

    // One voltage change per epoch, a raise and a return in the same epoch
    $display("[%0d] step: raise and return within one epoch", cyc);
    start_idx = int'(vidx[0]);
    wait_epoch_cycle(1000);
    wait_epoch_cycle(20);
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 8;
    load_targets();
    wait_epoch_cycle(500);
    if (int'(vidx[0]) != 8) fail("raise not acknowledged by epoch cycle 500");
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 3;
    load_targets();
    wait_epoch_cycle(1023);
    if (int'(vidx[0]) != 8) fail("regulator lowered twice in one epoch");
    if (int'(fidx[0]) != 3) fail("PLL lowering waited for the epoch");
    wait_epoch_cycle(2);
    if (int'(vrep[0].old_idx) != start_idx || vrep[0].new_idx != 8 || vrep[0].n_old == 11'd1024)
    begin
      fail("voltage report missed the change");
    end
    settle(2, "lowering after the epoch boundary");

    // Acknowledge taking effect in epoch cycle 0 holds the whole epoch
    $display("[%0d] step: acknowledge seen in epoch cycle 1023", cyc);
    dev_align[0] = 1'b1;
    wait_epoch_cycle(800);
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 6;
    load_targets();
    wait_epoch_cycle(1);
    dev_align[0] = 1'b0;
    if (int'(vidx[0]) != 6 || int'(vrep[0].new_idx) == 6) begin
      fail($sformatf(
           "acknowledge did not take effect in epoch cycle 0: P%0d, report new P%0d",
           vidx[0],
           vrep[0].new_idx
           ));
    end
    wait_epoch_cycle(3);
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 8;
    load_targets();
    wait_epoch_cycle(1022);
    if (int'(vidx[0]) != 6) fail("second voltage change in the epoch of a boundary change");
    settle(3, "raise after a boundary change");

    // Reset in mid-handshake with the acknowledge held through it
    $display("[%0d] step: reset in mid-handshake, acknowledge held through reset", cyc);
    wait_epoch_cycle(100);
    for (int j = 0; j < F_PER_V; j++) target_b[j] = 7;
    load_targets();
    while (!vreg_req[0]) @(negedge clk);
    hold_in_reset[0] = 1'b1;
    first_rise = cyc;
    pulse_reset(8);
    hold_until[0] = cyc + 150;
    hold_in_reset[0] = 1'b0;
    cfg.enable = 1'b1;
    load_targets();
    wait_cycles(gap_len() + 200);
    if (vreg_err[0]) fail("acknowledge held through reset gave an error");
    settle(4, "recovery after reset");
    if (first_rise < 0) fail("no handshake before the reset");

    // One-cycle reset while PLL requests are high
    // The code checkers see every code held through the reset and the gap after it.
    $display("[%0d] step: one-cycle reset with PLL requests high", cyc);
    wait_epoch_cycle(100);
    for (int k = 0; k < NA; k++) target_b[k] = 2;
    load_targets();
    while (pll_req == '0) @(negedge clk);
    wait_cycles(3);
    pulse_reset(1);
    cfg.enable = 1'b1;
    load_targets();
    wait_cycles(gap_len() + 200);
    settle(4, "recovery after a one-cycle reset");

    // Require a reset with a regulator request high and one with a PLL request high
    if (resets_vreq == 0) fail("no reset with a regulator request high");
    if (resets_preq == 0) fail("no reset with a PLL request high");
  endtask

  // Change GB_STEP while the sequencer is disabled and idle, as its write rule requires
  task automatic set_step(int step);
    @(negedge clk);
    cfg.enable = 1'b0;
    while (busy) @(negedge clk);
    gb_step = gb_step_t'(step);
    wait_cycles(3);
    cfg.enable = 1'b1;
    $display("[%0d] GB_STEP %0d", cyc, step);
  endtask

  // Set the targets of every PLL of one regulator
  task automatic set_domain(int d, int q, int level);
    for (int j = 0; j < F_PER_V; j++) target_b[d*F_PER_V+j] = q;
    level_b[d] = level;
  endtask

  // Load targets and levels in epoch cycle 645, so that they are used from epoch cycle 646
  task automatic load_at_646();
    wait_epoch_cycle(644);
    load_targets();
  endtask

  // Check the epoch cycle and code of the last regulator rise
  task automatic expect_rise(string what, int d, int count, int rise_cycle, int code);
    if (rises[d] != count) begin
      fail($sformatf("%s: regulator %0d rose %0d times, expected %0d", what, d, rises[d], count));
    end else if (rise_cycle >= 0 && int'(last_rise_tb[d] % EPOCH_CYCLES) != rise_cycle) begin
      fail($sformatf(
           "%s: regulator %0d rose in epoch cycle %0d, expected %0d",
           what,
           d,
           last_rise_tb[d] % EPOCH_CYCLES,
           rise_cycle
           ));
    end
    if (code_q[d] != code) begin
      fail($sformatf("%s: regulator %0d code %0h, expected %0h", what, d, code_q[d], code));
    end
  endtask

  // Check the acknowledged pair and the report of the epoch that held the change
  task automatic expect_report(string what, int d, int old_q, int old_level, int new_q,
                               int new_level);
    int n_old;
    wait_epoch_cycle(1023);
    if (int'(vidx[d]) != new_q || int'(vlevel[d]) != new_level) begin
      fail($sformatf(
           "%s: regulator %0d at P%0d level %0d, expected P%0d level %0d",
           what,
           d,
           vidx[d],
           vlevel[d],
           new_q,
           new_level
           ));
    end
    n_old = int'((last_ack[d] + 1) % EPOCH_CYCLES);
    wait_epoch_cycle(1);
    if (int'(vrep[d].old_idx) != old_q || int'(vrep[d].old_level) != old_level
        || int'(vrep[d].new_idx) != new_q || int'(vrep[d].new_level) != new_level
        || int'(vrep[d].n_old) != n_old || int'(vrep[d].vcode) != guard_code(
            new_q, new_level
        )) begin
      fail($sformatf(
           "%s: report {%0d %0d %0d %0d %0d %0h}, expected {%0d %0d %0d %0d %0d %0h}",
           what,
           vrep[d].old_idx,
           vrep[d].new_idx,
           vrep[d].old_level,
           vrep[d].new_level,
           vrep[d].n_old,
           vrep[d].vcode,
           old_q,
           new_q,
           old_level,
           new_level,
           n_old,
           guard_code(
               new_q, new_level
           )
           ));
    end
    $display("[%0d] %s: report P%0d level %0d to P%0d level %0d after %0d cycles", cyc, what,
             old_q, old_level, new_q, new_level, n_old);
  endtask

  // Directed guardband level cases on regulator 0, with regulator 1 moving its own way
  task automatic run_levels();
    int count;
    int code;
    int step;
    step = int'(gb_step);

    // Start from P4 at level 0 everywhere
    for (int k = 0; k < NA; k++) target_b[k] = 4;
    for (int d = 0; d < NV; d++) level_b[d] = 0;
    load_targets();
    settle(3, "start at P4 level 0");

    // Level-only raise at the same index, started in epoch cycle 646
    $display("[%0d] step: level-only raise", cyc);
    count = rises[0];
    set_domain(0, 4, 2);
    set_domain(1, 4, 1);
    load_at_646();
    wait_epoch_cycle(700);
    expect_rise("level-only raise", 0, count + 1, 647, guard_code(4, 2));
    expect_report("level-only raise", 0, 4, 0, 4, 2);

    // Level-only lowering at the same index
    $display("[%0d] step: level-only lowering", cyc);
    count = rises[0];
    set_domain(0, 4, 1);
    load_at_646();
    wait_epoch_cycle(700);
    expect_rise("level-only lowering", 0, count + 1, 647, guard_code(4, 1));
    expect_report("level-only lowering", 0, 4, 2, 4, 1);

    // Level and P-state change of one epoch make one move
    $display("[%0d] step: level and P-state in one move", cyc);
    count = rises[0];
    set_domain(0, 7, 3);
    load_at_646();
    wait_epoch_cycle(1000);
    expect_rise("level and P-state", 0, count + 1, 647, guard_code(7, 3));
    expect_report("level and P-state", 0, 4, 1, 7, 3);
    settle(2, "level and P-state");

    // Level change while a move is outstanding
    $display("[%0d] step: level change during a move", cyc);
    dev_slew[0] = 5;
    count = rises[0];
    wait_epoch_cycle(98);
    set_domain(0, 12, 3);
    load_targets();
    while (!vreg_req[0]) @(negedge clk);
    wait_cycles(20);
    if (!vreg_req[0]) fail("move ended before the level change");
    set_domain(0, 12, 1);
    load_targets();
    wait_epoch_cycle(1000);
    expect_rise("move outstanding", 0, count + 1, -1, guard_code(12, 3));
    if (int'(vlevel[0]) != 3) fail("move outstanding: acknowledged level not that of the move");
    dev_slew[0] = 1;
    wait_epoch_cycle(100);
    expect_rise("level after the outstanding move", 0, count + 2, 1, guard_code(12, 1));
    settle(2, "level after the outstanding move");

    // Level change in the retry after one timeout
    $display("[%0d] step: level change in a retry", cyc);
    count = rises[0];
    dev_fault[0] = FAULT_SKIP;
    wait_epoch_cycle(20);
    set_domain(0, 9, 1);
    load_targets();
    while (!vreg_req[0]) @(negedge clk);
    while (vreg_req[0]) @(negedge clk);
    set_domain(0, 9, 2);
    load_targets();
    while (rises[0] < count + 2) @(negedge clk);
    expect_rise("retry", 0, count + 2, -1, guard_code(9, 1));
    wait_epoch_cycle(1000);
    if (int'(vidx[0]) != 9 || int'(vlevel[0]) != 1) begin
      fail($sformatf("retry: acknowledged P%0d level %0d, expected P9 level 1", vidx[0], vlevel[0]
           ));
    end
    wait_epoch_cycle(100);
    expect_rise("level after the retry", 0, count + 3, 1, guard_code(9, 2));
    settle(2, "level after the retry");

    // Level change while in error, and the recovery after the clear
    $display("[%0d] step: level change in error", cyc);
    count = rises[0];
    dev_fault[0] = FAULT_MISSING;
    wait_epoch_cycle(98);
    set_domain(0, 11, 3);
    load_targets();
    wait_for(0, 1'b1, 4 * timeout_of(0) + 2 * gap_len() + 1500, "regulator error");
    expect_rise("failed move", 0, count + 2, -1, guard_code(11, 3));
    set_domain(0, 11, 0);
    load_targets();
    wait_cycles(50);
    if (vreg_req[0] || int'(vreg_code[0]) != guard_code(11, 3)) begin
      fail("regulator in error did not keep the failed move's code");
    end
    heal(0);
    clear_errors(1'b1);
    while (rises[0] < count + 3) @(negedge clk);
    expect_rise("recovery", 0, count + 3, -1, guard_code(9, 3));
    while (vreg_req[0]) @(negedge clk);
    wait_cycles(2);
    if (int'(vidx[0]) != 9 || int'(vlevel[0]) != 3) begin
      fail($sformatf(
           "recovery: acknowledged P%0d level %0d, expected P9 level 3", vidx[0], vlevel[0]));
    end
    while (rises[0] < count + 4) @(negedge clk);
    expect_rise("move after the recovery", 0, count + 4, -1, guard_code(11, 0));
    settle(3, "move after the recovery");

    // Saturation at code 255 with GB_STEP 31, and a lowering between two saturated codes
    set_step(31);
    $display("[%0d] step: saturation", cyc);
    count = rises[0];
    set_domain(0, 15, 3);
    set_domain(1, 12, 2);
    load_at_646();
    settle(3, "saturated raise");
    expect_rise("saturated raise", 0, count + 1, -1, 255);
    if (guard_code(12, 2) >= 255) fail("regulator 1 case saturates");
    count = rises[0];
    set_domain(0, 13, 3);
    load_at_646();
    settle(3, "saturated lowering");
    expect_rise("saturated lowering", 0, count + 1, -1, 255);

    // GB_STEP 0: a level-only move keeps the table code
    set_step(0);
    $display("[%0d] step: GB_STEP 0", cyc);
    count = rises[0];
    set_domain(0, 13, 1);
    load_at_646();
    wait_epoch_cycle(700);
    expect_rise("GB_STEP 0 lowering", 0, count + 1, 647, int'(cfg.vf[13].vcode));
    expect_report("GB_STEP 0 lowering", 0, 13, 3, 13, 1);
    count = rises[0];
    set_domain(0, 13, 2);
    load_at_646();
    wait_epoch_cycle(700);
    expect_rise("GB_STEP 0 raise", 0, count + 1, 647, int'(cfg.vf[13].vcode));
    expect_report("GB_STEP 0 raise", 0, 13, 1, 13, 2);

    // Back to the bench's GB_STEP with every level moving
    set_step(step);
    for (int d = 0; d < NV; d++) level_b[d] = d % GB_LEVELS;
    wait_epoch_cycle(700);
    random_targets(6);
    load_targets();
    settle(4, "levels by domain");
    if (level_starts == 0) fail("no level-only move");
  endtask

  // Recovery of regulator 0 after an error that came before any move
  // The acknowledge is held high from reset by the main sequence, so the engine times out twice in
  // Low and the domain fails with no move started. Its recovery then carries level 0.
  task automatic run_level_reset_error();
    int step;
    int limit;
    int want;
    step  = int'(gb_step);
    limit = 4 * timeout_of(0) + 2 * gap_len() + 1500;
    if (step == 0) fail("GB_STEP 0 cannot tell level 0 from the level target");

    // Wait for the error with no request raised
    $display("[%0d] step: regulator 0 error from an acknowledge held since reset", cyc);
    wait_for(0, 1'b1, limit, "regulator error before any move");
    if (!vreg_err[0]) return;
    if (rises[0] != 0 || acks[0] != 0) begin
      fail($sformatf("error after %0d rises and %0d acknowledges, expected none", rises[0], acks[0]
           ));
    end

    // Load a level target above 0 while in error
    set_domain(0, 6, GB_LEVELS - 2);
    load_targets();
    wait_cycles(50);
    if (vreg_req[0] || !vreg_err[0]) fail("regulator left error without a clear");

    // Drop the acknowledge, then clear
    hold_until[0] = cyc;
    while (ack_sync_all[0]) @(negedge clk);
    clear_errors(1'b1);
    if (vreg_err[0]) fail("error flag still high after the clear");

    // Recovery at the low bound and level 0
    $display("[%0d] step: recovery with no move since reset", cyc);
    limit = gap_len() + 2 * timeout_of(0) + 200;
    while (rises[0] < 1 && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (rises[0] < 1) begin
      fail("no recovery request after the clear");
      return;
    end
    want = guard_code(vlb_b[0], 0);
    if (want == guard_code(
            vlb_b[0], GB_LEVELS - 2
        ) || want == guard_code(
            vlb_b[0], GB_LEVELS - 1
        )) begin
      fail("recovery code cannot tell level 0 from the other levels");
    end
    expect_rise("recovery", 0, 1, -1, want);
    $display("[%0d] recovery: P%0d code %0h, expected P%0d level 0 code %0h", cyc, move_q[0],
             code_q[0], vlb_b[0], want);
    while (vreg_req[0]) @(negedge clk);
    wait_cycles(2);
    if (int'(vidx[0]) != vlb_b[0] || int'(vlevel[0]) != 0) begin
      fail($sformatf(
           "recovery: acknowledged P%0d level %0d, expected P%0d level 0",
           vidx[0],
           vlevel[0],
           vlb_b[0]
           ));
    end

    // Move to the loaded target and level
    while (rises[0] < 2) @(negedge clk);
    expect_rise("move after the recovery", 0, 2, -1, guard_code(6, GB_LEVELS - 2));
    settle(3, "move after the recovery");
  endtask

  task automatic settle_wait(int epochs);
    repeat (epochs) wait_epoch_cycle(1023);
  endtask

  // Main sequence
  initial begin
    string test;
    int seed;
    int epochs;
    int boot;
    int step;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = 40;
    if (!$value$plusargs("GB_STEP=%d", step)) step = 0;
    levels_on = $test$plusargs("LEVELS");
    void'($urandom(seed));
    $display("tb_dvfs: test %s, seed %0d, %0d regulators, %0d PLLs", test, seed, NV, NF);

    cyc = 0;
    failures = 0;
    checks_on = 1'b1;
    rst_n = 1'b0;
    cfg = default_cfg();
    vreg_err_clr = '0;
    pll_err_clr = '0;
    target_valid = 1'b0;
    target = '0;
    gb_level = '0;
    gb_step = gb_step_t'(step);
    level_starts = 0;
    predicted_starts = 0;
    strobe_starts = 0;
    saturated_acks = 0;
    recovery_levels = 0;
    for (int d = 0; d < NV; d++) level_b[d] = 0;
    ps_ptr = 0;
    last_enable = 0;
    reset_end = 0;
    for (int p = 0; p < NP; p++) begin
      dev_slew[p] = rand_range(1, 2);
      dev_lock[p] = rand_range(10, 80);
      dev_fault[p] = FAULT_NONE;
      dev_ack[p] = 1'b0;
      dev_drop_at[p] = -1;
      dev_late_at[p] = -1;
      dev_deadline[p] = -1;
      dev_active[p] = 1'b0;
      dev_req_q[p] = 1'b0;
      dev_align[p] = 1'b0;
      hold_until[p] = 0;
      hold_in_reset[p] = 1'b0;
      inject_until[p] = 0;
      last_fall[p] = 0;
      last_clear[p] = 0;
      rises[p] = 0;
      acks[p] = 0;
      errors_seen[p] = 0;
    end

    // Plant left anywhere at or above the boot point
    if ($value$plusargs("BOOT=%d", boot)) cfg.boot_pstate = pstate_t'(boot);
    for (int d = 0; d < NV; d++) begin
      int q;
      q = rand_range(int'(cfg.boot_pstate), NPSTATE - 1);
      dev_value[d] = int'(cfg.vf[q].vcode);
      for (int j = 0; j < F_PER_V; j++) begin
        dev_value[NV+d*F_PER_V+j] = int'(cfg.vf[rand_range(0, q)].fcode);
      end
    end
    for (int k = 0; k < NA; k++) target_b[k] = rand_range(0, NPSTATE - 1);

    // Regulator 0 acknowledge held from reset until the test drops it
    if (test == "level_reset_error") hold_until[0] = 64'd1 << 40;

    // Stale acknowledges held through the first reset
    if (test == "random") begin
      for (int p = 0; p < NP; p++) begin
        if ($urandom % 8 == 0) hold_until[p] = rand_range(1, 150);
      end
    end

    wait_cycles(10);
    rst_n = 1'b1;
    reset_end = cyc;
    wait_cycles(50);
    cfg.enable = 1'b1;
    load_targets();

    if (test == "random") begin
      run_random(epochs);
    end else if (test == "faults") begin
      run_faults();
    end else if (test == "levels") begin
      run_levels();
    end else if (test == "level_reset_error") begin
      run_level_reset_error();
    end else begin
      fail({"unknown test ", test});
    end

    if (total_acks == 0) fail("no handshake completed");

    // Require the level cases of a random run
    if (test == "random" && levels_on) begin
      $display(
          "%0d acknowledged moves saturated at 255, %0d recoveries at a level apart from the target",
          saturated_acks, recovery_levels);
      if (saturated_acks == 0) fail("no acknowledged move saturated at 255");
      if (recovery_levels == 0)
        fail("no recovery whose level gave another code than the target level");
    end
    lat_unit_pkg::finish_test(failures, $sformatf(
                              "%0d rises, %0d acknowledges, %0d errors, %0d unexpected, %0d P-state commands, %0d starts (%0d by strobe), %0d level-only moves",
                              total_rises,
                              total_acks,
                              total_errors,
                              total_unexpected,
                              total_ps,
                              predicted_starts,
                              strobe_starts,
                              level_starts
                              ));
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
