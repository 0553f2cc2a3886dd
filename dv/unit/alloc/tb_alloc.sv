// Budget allocator unit testbench
`include "lat_unit_tb.svh"

`ifdef LAT_VARIANT_IVR
`define LAT_ALLOC_TOP lat_alloc_ivr
`else
`define LAT_ALLOC_TOP lat_alloc_rail
`endif

module tb_alloc;
  import lat_cfg_pkg::*;
  import lat_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int LATENCY = 320;
  localparam int GRANT_CYCLE = 362;
  localparam int LEVEL_BITS = 24;
  localparam int ROUNDS = 15;
  localparam bit RAIL = (BUILD_VARIANT == VARIANT_RAIL);
  localparam int CORES = NCORE / NA;
  localparam int PER_RAIL = NCLUSTER / NRAIL;
  localparam int PROMOTE_LANES = RAIL ? 4 : 16;
  localparam int RESET_STEP = 8;
  localparam int NPHASE = 6;
  localparam int DOMAINS_PER_V = NA / NV;

  // Clock and reset
  logic clk;
  logic rst_n;
  lat_unit_clock #(.HALF_PERIOD_PS(1000)) u_clock (.o_clk(clk));

  // Stimulus
  alloc_cfg_t cfg;
  logic epoch_start;
  logic grant_valid;
  mw_t grant_mw;
  logic [NCORE-1:0] core_pg;
  gb_vsq_tab_t gb_vsq;
  gb_level_t [NV-1:0] gb_level;
  gb_level_t [NV-1:0] ack_level;

  // Results
  logic valid;
  pstate_t [NA-1:0] target;
  mw_t floor_sum;
  logic floor_limit;

  `LAT_ALLOC_TOP u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_gb_vsq     (gb_vsq),
      .i_gb_level   (gb_level),
      .i_ack_level  (ack_level),
      .i_epoch_start(epoch_start),
      .i_grant_valid(grant_valid),
      .i_grant_mw   (grant_mw),
      .i_core_pg    (core_pg),
      .o_valid      (valid),
      .o_target     (target),
      .o_floor_sum  (floor_sum),
      .o_floor_limit(floor_limit)
  );

  // Test settings and counters
  string mode;
  int epochs;
  int seed;
  int errors = 0;
  int checks = 0;
  longint cycle_count = 0;
  longint watchdog_limit;
  int run_count = 0;
  int pointer = 0;
  int sweeps;
  int expected_pulses = 0;

  // Guardband levels of the run, decided and acknowledged per voltage domain, and the level each
  // domain is priced at
  string level_mode;
  string vsq_mode;
  int run_decided[NV];
  int run_acked[NV];
  int dom_level[NA];

  // Level situations met by the last run and by the whole test
  int exp_level_moved;
  int exp_level_faster;
  int acked_above = 0;
  int acked_below = 0;
  int acked_equal = 0;
  int mixed_level_runs = 0;
  int top_level_runs = 0;
  int moved_runs = 0;
  int faster_runs = 0;

  // Expected results of the last run
  int exp_target[NA];
  longint exp_floor_sum;
  bit exp_floor_limit;
  int exp_quant[NA];
  longint exp_final_total;
  longint exp_budget_fit;
  bit exp_remain_neg;
  int exp_promoted;
  int exp_lowered;
  int total_promoted = 0;
  int total_lowered = 0;
  longint exp_total;
  bit exp_cand[NA];
  longint exp_inc[NA];
  longint exp_level;
  bit exp_last_rejected;
  int exp_lower_rounds;
  int exp_trial_high;
  bit exp_promote[NA];
  bit exp_raise[NA];
  int exp_stop_pos;
  int exp_cores[NA];

  // Boundary cases met by the last run and by the whole test
  int ceil_ties;
  int sibling_ties;
  int sibling_refusals;
  int remain_ties;
  int total_ceil_ties = 0;
  int total_sibling_ties = 0;
  int total_sibling_refusals = 0;
  int total_remain_ties = 0;
  int floor_runs = 0;
  int tie_runs = 0;

  // Walk situations met at each pointer position
  typedef struct {
    int sides;
    int first;
    int last;
    int at_end;
    int first_promoted;
    int full;
    int raise;
    int raise_siblings;
  } walk_hits_t;
  walk_hits_t hits[NA] = '{default: '{default: 0}};
  int wrapped_siblings = 0;

  // Level and limit situations
  int final_hits = 0;
  int weight_zero_hits = 0;
  int ceil_below_hits = 0;
  int limit_runs = 0;
  int gated_runs = 0;
  int gated_manual_runs = 0;
  int manual_limit_runs = 0;
  int manual_gated_targets = 0;

  // Runs that lower and then promote
  int planned_rounds = 0;
  int both_runs = 0;
  int short_runs = 0;

  // Resets taken during a run, by the kind of run cut
  typedef enum int {
    TRIAL_WALK,
    TRIAL_LOWER,
    TRIAL_BOTH
  } trial_e;
  typedef struct {
    int offset;
    trial_e kind;
  } reset_trial_t;
  reset_trial_t reset_plan[$];
  trial_e run_kind = TRIAL_WALK;
  int reset_hits[3][LATENCY+2] = '{default: '{default: 0}};
  int pointer_sensitive = 0;
  int pointer_zero_runs = 0;

  // Stimulus stream, keyed by the seed, the mode and the run index
  // The levels and their tables come from a stream of their own, so that the draws of every mode
  // are those it had before the levels were added.
  lat_unit_pkg::keyed_stream stream = new();
  lat_unit_pkg::keyed_stream level_stream = new();

  // Look up the phase cycles of the interface specification, the level search starting at the grant
  function automatic int phase_cycles(int p);
    case (p)
      0: return RAIL ? 128 : 232;
      1: return RAIL ? 4 : 40;
      2: return RAIL ? 96 : 0;
      3: return RAIL ? 20 : 0;
      4: return RAIL ? 7 : 8;
      default: return RAIL ? 6 : 36;
    endcase
  endfunction

  function automatic string phase_name(int p);
    case (p)
      0: return "level search";
      1: return "quantization";
      2: return "lowering";
      3: return "rail walks";
      4: return "remainder promotion";
      default: return "check pricing";
    endcase
  endfunction

  // Start of a phase, and with NPHASE the cycle in which the last phase ends
  // The publish takes one cycle to start the remainder promotion, so the two phases from it begin
  // one cycle late.
  function automatic int phase_start(int p);
    int start;
    start = (p >= 4) ? 1 : 0;
    for (int i = 0; i < p; i++) start += phase_cycles(i);
    return start;
  endfunction

  // Name the part of the run in which a reset lands
  function automatic string reset_place(int offset);
    if (offset == 0) return "grant cycle";
    if (offset == LATENCY) return "o_valid cycle";
    if (offset > LATENCY) return "after o_valid";
    for (int p = 0; p < NPHASE; p++) begin
      if (offset >= phase_start(p) && offset < phase_start(p) + phase_cycles(p)) return phase_name(p);
    end
    return (offset < phase_start(NPHASE)) ? "promotion start" : "wait for the publish";
  endfunction

  function automatic void plan_range(int first, int last, trial_e kind);
    for (int offset = first; offset <= last; offset++) reset_plan.push_back('{offset, kind});
  endfunction

  // Plan a reset in every cycle from the grant to the cycle after o_valid
  // A reset in the cycle before a grant needs no trial of its own, because the run after every
  // trial is granted in the first cycle after its reset.
  function automatic void plan_resets();
    reset_plan.delete();
    plan_range(0, LATENCY + 1, TRIAL_WALK);
    if (phase_cycles(2) == 0) return;

    // Repeat the lowering rounds and two cycles either side with a run that lowers in every round
    // The walk runs of the plan lower nothing, so their resets meet idle rounds only. One more
    // trial of each kind below resets after o_valid, so that a whole run is checked as well.
    plan_range(phase_start(2) - 2, phase_start(3) + 1, TRIAL_LOWER);
    plan_range(LATENCY + 1, LATENCY + 1, TRIAL_LOWER);

    // Reset runs that lower in every round and then promote, from the lowering to the last phase
    plan_range(phase_start(2) - 2, phase_start(NPHASE) + 2, TRIAL_BOTH);
    plan_range(LATENCY + 1, LATENCY + 1, TRIAL_BOTH);
  endfunction

  // Reference model, written from the interface specification

  // Keep every model loop rolled. Verilator unrolls nested loops at each inlined call,
  // and the unrolled model made the bench take about five CPU minutes to compile.

  // Price of frequency q at the voltage of row r and a guardband level
  function automatic longint level_price(int q, int r, int level);
    longint vsq;
    vsq = (level == 0) ? longint'(cfg.vsq[r]) : longint'(gb_vsq[level][r]);
    return (longint'(cfg.pcoef[q]) * vsq) >> 16;
  endfunction

  // Price at the level of domain k
  function automatic longint price(int k, int q, int r);
    return level_price(q, r, dom_level[k]);
  endfunction

  function automatic int core_count(int k);
    int n;
    n = 0;
    /*verilator unroll_disable*/
    for (int c = 0; c < CORES; c++) begin
      if (!core_pg[k*CORES+c]) n++;
    end
    return n;
  endfunction

  function automatic longint alloc_at(int k, longint level);
    longint x;
    longint capped;
    x = (level * longint'(cfg.weight[k])) >> 8;
    capped = (x < longint'(cfg.ceil_mw[k])) ? x : longint'(cfg.ceil_mw[k]);
    return (capped < longint'(cfg.floor_mw[k])) ? longint'(cfg.floor_mw[k]) : capped;
  endfunction

  // Highest P-state whose own-voltage price fits the allocation, 0 when none does
  function automatic int quantize_at(int n, longint a, int level);
    int q;
    q = 0;
    /*verilator unroll_disable*/
    for (int p = 0; p < NPSTATE; p++) begin
      if (n * level_price(p, p, level) <= a) q = p;
    end
    return q;
  endfunction

  function automatic int quantize(int k, int n, longint a);
    return quantize_at(n, a, dom_level[k]);
  endfunction

  function automatic longint ceil_eff(int k);
    return (cfg.ceil_mw[k] < cfg.floor_mw[k]) ? longint'(cfg.floor_mw[k]) : longint'(cfg.ceil_mw[k]);
  endfunction

  // Rail voltage P-state of one rail, 0 when no cluster is present
  function automatic int rail_top(int g, int q[NA], int n[NA]);
    int r;
    r = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < PER_RAIL; i++) begin
      if (n[g*PER_RAIL+i] > 0 && q[g*PER_RAIL+i] > r) r = q[g*PER_RAIL+i];
    end
    return r;
  endfunction

  // Rail cost of the clusters of one rail at the given P-states
  function automatic longint rail_cost(int g, int q[NA], int n[NA]);
    int r;
    longint cost;
    r = rail_top(g, q, n);
    cost = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < PER_RAIL; i++) begin
      if (n[g*PER_RAIL+i] > 0) cost += n[g*PER_RAIL+i] * price(g*PER_RAIL+i, q[g*PER_RAIL+i], r);
    end
    return cost;
  endfunction

  function automatic longint total_of(int q[NA], int n[NA]);
    longint total;
    total = 0;
    if (RAIL) begin
      /*verilator unroll_disable*/
      for (int g = 0; g < NRAIL; g++) total += rail_cost(g, q, n);
    end else begin
      /*verilator unroll_disable*/
      for (int k = 0; k < NA; k++) begin
        if (n[k] > 0) total += n[k] * price(k, q[k], q[k]);
      end
    end
    return total;
  endfunction

  // Highest P-state of the present domains, 0 when none is present
  function automatic int top_pstate(int q[NA], int n[NA]);
    int top;
    top = 0;
    /*verilator unroll_disable*/
    for (int k = 0; k < NA; k++) begin
      if (n[k] > 0 && q[k] > top) top = q[k];
    end
    return top;
  endfunction

  // Lower every present domain at the highest P-state by one, as one lowering round does
  function automatic void lower_top(inout int q[NA], input int n[NA]);
    int top;
    top = top_pstate(q, n);
    /*verilator unroll_disable*/
    for (int k = 0; k < NA; k++) begin
      if (n[k] > 0 && q[k] == top && top > 0) q[k]--;
    end
  endfunction

  function automatic void model_run(longint budget, int ptr);
    int n[NA];
    int q[NA];
    longint level;
    longint sum;
    longint effective;
    longint total;
    longint remain;
    longint prefix;
    bit cand[NA];
    bit cand_tie[NA];
    bit sibling_tie[NA];
    longint inc[NA];
    bit stopped;

    ceil_ties = 0;
    sibling_ties = 0;
    sibling_refusals = 0;
    remain_ties = 0;

    // Present cores and floor sum
    exp_floor_sum = 0;
    /*verilator unroll_disable*/
    for (int k = 0; k < NA; k++) begin
      n[k] = core_count(k);
      if (n[k] > 0) exp_floor_sum += cfg.floor_mw[k];
    end
    exp_floor_limit = exp_floor_sum > budget;

    // Water level, most significant bit first
    level = 0;
    /*verilator unroll_disable*/
    for (int b = LEVEL_BITS - 1; b >= 0; b--) begin
      longint trial;
      trial = level | (longint'(1) << b);
      sum   = 0;
      /*verilator unroll_disable*/
      for (int k = 0; k < NA; k++) begin
        if (n[k] > 0) sum += alloc_at(k, trial);
      end
      if (sum <= budget) level = trial;
    end
    exp_level = level;
    exp_last_rejected = (level[0] == 1'b0);

    // Quantize at the own voltage and level
    exp_trial_high = 0;
    exp_level_moved = 0;
    exp_level_faster = 0;
    /*verilator unroll_disable*/
    for (int k = 0; k < NA; k++) begin
      q[k] = 0;
      if (n[k] > 0) begin
        int q_base;
        q[k] = quantize(k, n[k], alloc_at(k, level));

        // Count the domains that their level moved from the level 0 P-state
        q_base = quantize_at(n[k], alloc_at(k, level), 0);
        if (q[k] != q_base) exp_level_moved++;
        if (q[k] > q_base) exp_level_faster++;

        // Count the domains that the rejected last trial would have put higher
        if (exp_last_rejected && quantize(k, n[k], alloc_at(k, level | 1)) > q[k]) exp_trial_high++;
      end
      exp_quant[k] = q[k];
    end

    effective = exp_floor_limit ? exp_floor_sum : budget;
    exp_budget_fit = effective;

    // Lower the top P-states until the rail-priced total fits
    exp_lower_rounds = 0;
    if (RAIL) begin
      /*verilator unroll_disable*/
      for (int round = 0; round < ROUNDS; round++) begin
        if (total_of(q, n) > effective && top_pstate(q, n) > 0) begin
          exp_lower_rounds++;
          lower_top(q, n);
        end
      end
    end
    total = total_of(q, n);
    exp_total = total;
    exp_lowered = 0;
    /*verilator unroll_disable*/
    for (int k = 0; k < NA; k++) exp_lowered += exp_quant[k] - q[k];

    // Candidates and increments
    /*verilator unroll_disable*/
    for (int k = 0; k < NA; k++) begin
      cand[k] = 0;
      cand_tie[k] = 0;
      sibling_tie[k] = 0;
      inc[k] = 0;
      exp_raise[k] = 0;
    end
    if (RAIL) begin
      /*verilator unroll_disable*/
      for (int g = 0; g < NRAIL; g++) begin
        int s[NA];
        int first;
        longint cost;
        s = q;
        cost = rail_cost(g, s, n);
        first = (ptr / PER_RAIL == g) ? ptr % PER_RAIL : 0;
        /*verilator unroll_disable*/
        for (int j = 0; j < PER_RAIL; j++) begin
          int k;
          k = g * PER_RAIL + (first + j) % PER_RAIL;
          if (n[k] > 0 && s[k] < NPSTATE - 1) begin
            int trial[NA];
            int r;
            longint cost_new;
            bit siblings_fit;
            bit tie;
            trial = s;
            trial[k] = s[k] + 1;
            cost_new = rail_cost(g, trial, n);
            r = rail_top(g, trial, n);

            // A trial that raises the rail holds every present cluster of the rail to its ceiling
            siblings_fit = 1;
            tie = 0;
            if (r > rail_top(g, s, n)) begin
              /*verilator unroll_disable*/
              for (int i = 0; i < PER_RAIL; i++) begin
                int j;
                j = g * PER_RAIL + i;
                if (n[j] > 0 && j != k) begin
                  if (n[j] * price(j, trial[j], r) > ceil_eff(j)) siblings_fit = 0;
                  if (n[j] * price(j, trial[j], r) == ceil_eff(j)) tie = 1;
                end
              end
            end

            if (n[k] * price(k, trial[k], r) <= ceil_eff(k)) begin
              if (siblings_fit) begin
                cand[k] = 1;
                cand_tie[k] = (n[k] * price(k, trial[k], r) == ceil_eff(k));
                sibling_tie[k] = tie;
                exp_raise[k] = (r > rail_top(g, s, n));
                inc[k] = (cost_new > cost) ? cost_new - cost : 0;
                s = trial;
                cost = cost_new;
              end else begin
                sibling_refusals++;
              end
            end
          end
        end
      end
    end else begin
      /*verilator unroll_disable*/
      for (int k = 0; k < NA; k++) begin
        if (n[k] > 0 && q[k] < NPSTATE - 1 &&
            n[k] * price(k, q[k] + 1, q[k] + 1) <= ceil_eff(k)) begin
          longint up;
          longint now;
          up = n[k] * price(k, q[k] + 1, q[k] + 1);
          now = n[k] * price(k, q[k], q[k]);
          cand[k] = 1;
          cand_tie[k] = (up == ceil_eff(k));
          inc[k] = (up > now) ? up - now : 0;
        end
      end
    end

    // Promote the longest prefix of candidates that fits
    remain = effective - total;
    exp_remain_neg = (remain < 0);
    prefix = 0;
    stopped = exp_floor_limit || cfg.manual || remain < 0;
    exp_stop_pos = -1;
    /*verilator unroll_disable*/
    for (int j = 0; j < NA; j++) begin
      int k;
      k = (ptr + j) % NA;
      exp_target[k] = q[k];
      exp_promote[k] = 0;
      if (cand[k] && !stopped) begin
        prefix += inc[k];
        if (prefix <= remain) begin
          exp_target[k]  = q[k] + 1;
          exp_promote[k] = 1;
          if (prefix == remain) remain_ties++;
          if (cand_tie[k]) ceil_ties++;
          if (sibling_tie[k]) sibling_ties++;
        end else begin
          stopped = 1;
          exp_stop_pos = j;
        end
      end
    end
    exp_cand = cand;
    exp_inc = inc;
    exp_cores = n;
    exp_final_total = total_of(exp_target, n);
    exp_promoted = 0;
    /*verilator unroll_disable*/
    for (int k = 0; k < NA; k++) exp_promoted += exp_target[k] - q[k];

    // Manual mode and gated domains
    /*verilator unroll_disable*/
    for (int k = 0; k < NA; k++) begin
      if (n[k] == 0) exp_target[k] = 0;
      else if (cfg.manual) exp_target[k] = cfg.manual_target[k];
    end
  endfunction

  // Stimulus helpers

  task automatic default_tables();
    for (int q = 0; q < NPSTATE; q++) begin
      real volt;
      volt = 0.60 + 0.033 * q;
      cfg.vsq[q] = 16'(int'(volt * volt / 1.21 * 65535.0));
      cfg.pcoef[q] = 16'(300 + 250 * q + stream.draw_range(0, 40));
    end
    level_tables();
    for (int k = 0; k < NA; k++) begin
      cfg.weight[k] = 8'd128;
      cfg.floor_mw[k] = 16'd0;
      cfg.ceil_mw[k] = 16'hFFFF;
      cfg.manual_target[k] = pstate_t'(stream.draw());
    end
    cfg.manual = 1'b0;
  endtask

  // Draw the voltage terms of levels 1 to 3
  // Mode up squares the row voltage plus a guardband step per level and saturates at 0xFFFF, as
  // a row calibrated for a saturated code would. Mode cheap lowers every level below the one
  // beneath it, so a higher level is cheaper.
  task automatic level_tables();
    real step;
    step = 0.005 * level_stream.draw_range(1, 6);
    for (int level = 1; level < GB_LEVELS; level++) begin
      for (int q = 0; q < NPSTATE; q++) begin
        if (vsq_mode == "cheap") begin
          int below;
          below = (level == 1) ? int'(cfg.vsq[q]) : int'(gb_vsq[level-1][q]);
          gb_vsq[level][q] = 16'(below - level_stream.draw_range(1, (below > 15) ? below / 8 : 1));
        end else begin
          real volt;
          int value;
          volt  = 0.60 + 0.033 * q + step * level;
          value = int'(volt * volt / 1.21 * 65535.0);
          gb_vsq[level][q] = (value > 65535) ? 16'hFFFF : 16'(value);
        end
      end
    end
  endtask

  // Draw the decided and acknowledged level of every voltage domain
  // Mode random draws both freely, so the acknowledged level falls above, below and on the
  // decided one. Mode top puts one of the two at level 3 in every domain.
  task automatic draw_levels();
    for (int v = 0; v < NV; v++) begin
      case (level_mode)
        "random": begin
          run_decided[v] = level_stream.draw_range(0, GB_LEVELS - 1);
          run_acked[v]   = level_stream.draw_range(0, GB_LEVELS - 1);
        end
        "top": begin
          run_decided[v] = level_stream.draw_range(0, GB_LEVELS - 1);
          run_acked[v]   = level_stream.draw_range(0, GB_LEVELS - 1);
          if (level_stream.draw_range(0, 1) == 0) run_decided[v] = GB_LEVELS - 1;
          else run_acked[v] = GB_LEVELS - 1;
        end
        default: begin
          run_decided[v] = 0;
          run_acked[v]   = 0;
        end
      endcase
    end
    for (int k = 0; k < NA; k++) begin
      int v;
      v = k / DOMAINS_PER_V;
      dom_level[k] = (run_acked[v] > run_decided[v]) ? run_acked[v] : run_decided[v];
    end
  endtask

  // Count the level situations of the run
  function automatic void count_levels();
    int seen[GB_LEVELS];
    int kinds;
    bit all_top;
    for (int v = 0; v < NV; v++) begin
      if (run_acked[v] > run_decided[v]) acked_above++;
      else if (run_acked[v] < run_decided[v]) acked_below++;
      else acked_equal++;
    end
    for (int level = 0; level < GB_LEVELS; level++) seen[level] = 0;
    all_top = 1;
    for (int k = 0; k < NA; k++) begin
      seen[dom_level[k]]++;
      if (dom_level[k] != GB_LEVELS - 1) all_top = 0;
    end
    kinds = 0;
    for (int level = 0; level < GB_LEVELS; level++) kinds += (seen[level] > 0);
    if (kinds > 1) mixed_level_runs++;
    if (all_top) top_level_runs++;
    if (exp_level_moved > 0) moved_runs++;
    if (exp_level_faster > 0) faster_runs++;
    if (level_mode != "zero")
      $display("run %0d: domain levels %p, %0d domains moved by their level, %0d of them faster",
               run_count, dom_level, exp_level_moved, exp_level_faster);
  endfunction

  function automatic longint table_total();
    longint total;
    total = 0;
    for (int k = 0; k < NA; k++) total += core_count(k) * price(k, NPSTATE - 1, NPSTATE - 1);
    return total;
  endfunction

  // Model total plus the increments of the first take candidates in pointer order
  function automatic longint prefix_budget(int ptr, int take);
    longint budget;
    int taken;
    budget = exp_total;
    taken  = 0;
    for (int j = 0; j < NA && taken < take; j++) begin
      int k;
      k = (ptr + j) % NA;
      if (exp_cand[k]) begin
        budget += exp_inc[k];
        taken++;
      end
    end
    return budget;
  endfunction

  // Pin every allocation to its floor and put ceilings and the remainder on their boundaries
  task automatic edge_setup(int index, int ptr, output longint budget);
    int n[NA];
    int q[NA];
    int count;
    int take;

    // Floors at the price of a chosen P-state, weight 0 so the budget leaves them alone
    for (int c = 0; c < NCORE; c++) core_pg[c] = (stream.draw_range(0, 7) == 0);
    for (int k = 0; k < NA; k++) n[k] = core_count(k);
    for (int g = 0; g < NA / PER_RAIL; g++) begin
      int top;
      top = stream.draw_range(1, NPSTATE - 3);
      for (int i = 0; i < PER_RAIL; i++) begin
        int k;
        k = g * PER_RAIL + i;
        if (RAIL) q[k] = (stream.draw_range(0, 3) == 0) ? top - 1 : top;
        else q[k] = stream.draw_range(0, NPSTATE - 3);
      end
    end
    for (int k = 0; k < NA; k++) begin
      cfg.weight[k]   = 8'd0;
      cfg.floor_mw[k] = 16'(n[k] * price(k, q[k], q[k]));
    end

    // Ceilings at the trial price, one below it, or at a sibling's price on the raised rail
    for (int k = 0; k < NA; k++) begin
      int top;
      int r;
      int choice;
      longint ceiling;
      top = RAIL ? rail_top(k / PER_RAIL, q, n) : q[k];
      r = (q[k] + 1 > top) ? q[k] + 1 : top;
      choice = (mode == "siblings") ? stream.draw_range(0, 3) : stream.draw_range(0, 2);
      case (choice)
        1: ceiling = n[k] * price(k, q[k] + 1, r);
        2:
        ceiling = (mode == "siblings") ? n[k] * price(k, q[k], top + 1) :
            n[k] * price(k, q[k] + 1, r) - 1;
        3: ceiling = n[k] * price(k, q[k], top + 1) - 1;
        default: ceiling = 64'hFFFF;
      endcase
      cfg.ceil_mw[k] = 16'((ceiling > 64'hFFFF) ? 64'hFFFF : (ceiling < 0 ? 0 : ceiling));
    end

    // Set the budget so the remainder equals a prefix of the increments
    model_run(64'hFFFFF, ptr);
    count = 0;
    for (int k = 0; k < NA; k++) count += exp_cand[k];
    take   = (index % 2 == 1) ? count : stream.draw_range(1, (count > 0) ? count : 1);
    budget = prefix_budget(ptr, take);
  endtask

  // Put a promoted ceiling and the remainder exactly on their limits
  task automatic tie_setup(int index, int ptr, output longint budget);
    int q[NA];
    int take;

    // Floors at one P-state price per rail, weight 0 so every allocation is its floor
    core_pg = '0;
    for (int k = 0; k < NA; k++) begin
      q[k] = 1 + 3 * ((k / PER_RAIL) % 4) + (index % 2);
      cfg.weight[k] = 8'd0;
      cfg.floor_mw[k] = 16'(core_count(k) * price(k, q[k], q[k]));
      cfg.ceil_mw[k] = 16'hFFFF;
    end

    // Put the ceiling of the first domain in the walk on its raised price
    cfg.ceil_mw[ptr] = 16'(core_count(ptr) * price(ptr, q[ptr] + 1, q[ptr] + 1));

    // Budget the total plus the increments of a prefix, so its last candidate ties
    model_run(64'hFFFFF, ptr);
    take   = (index % 2 == 0) ? NA : NA / 2 - 1;
    budget = prefix_budget(ptr, take);
  endtask

  // Random candidate position of the walk from ptr between first and last, -1 when none
  function automatic int pick_candidate(int ptr, int first, int last);
    int count;
    int choice;
    count = 0;
    for (int j = first; j <= last; j++) count += exp_cand[(ptr+j)%NA];
    if (count == 0) return -1;
    choice = stream.draw_range(1, count);
    for (int j = first; j <= last; j++) begin
      if (exp_cand[(ptr+j)%NA]) begin
        choice--;
        if (choice == 0) return j;
      end
    end
    return -1;
  endfunction

  // Budget that stops the promotion at walk position stop, or promotes every candidate
  function automatic longint stop_budget(int ptr, int stop, int index);
    longint budget;
    longint step;
    budget = exp_total;
    for (int j = 0; j < NA && (stop < 0 || j < stop); j++) begin
      if (exp_cand[(ptr+j)%NA]) budget += exp_inc[(ptr+j)%NA];
    end
    if (stop < 0) return budget + stream.draw_range(0, 2);

    // Leave the remainder short of the stopping increment by all of it, by one, or by a random part
    step = exp_inc[(ptr+stop)%NA];
    if (step == 0) return budget;
    case (index % 3)
      0: return budget;
      1: return budget + step - 1;
      default: return budget + stream.draw_range(0, int'(step) - 1);
    endcase
  endfunction

  // Floors at chosen P-state prices, so the promotion walk alone decides the targets
  task automatic walk_setup(int index, int ptr, output longint budget);
    int q[NA];
    bit forced[NA];
    bit blocked[NA];
    int row_start;
    int row_end;
    int first_end;
    int last_start;
    int plan;
    int stop;
    int rail;

    // Place candidates on both sides of each boundary of the pointer's row and of the pointer
    row_start = ptr - ptr % PROMOTE_LANES;
    row_end   = row_start + PROMOTE_LANES - 1;
    for (int k = 0; k < NA; k++) forced[k] = 0;
    forced[ptr] = 1;
    forced[row_start] = 1;
    forced[row_end] = 1;
    forced[(row_start+NA-1)%NA] = 1;
    forced[(row_end+1)%NA] = 1;
    if (ptr < row_end) forced[ptr+1] = 1;
    if (ptr > row_start) forced[ptr-1] = 1;
    rail = ptr / PER_RAIL;
    if (mode == "raise") begin
      for (int i = 0; i < PER_RAIL; i++) forced[rail*PER_RAIL+i] = 1;
    end

    // Gate some cores, keep at least one core of every forced domain
    for (int c = 0; c < NCORE; c++) core_pg[c] = (stream.draw_range(0, 5) == 0);
    for (int k = 0; k < NA; k++) begin
      if (forced[k]) core_pg[k*CORES] = 1'b0;
    end

    // Block some other domains from promotion
    for (int k = 0; k < NA; k++) blocked[k] = !forced[k] && (stream.draw_range(0, 3) == 0);
    if (RAIL) begin
      // A blocked cluster sits at P15, which also keeps its rail from being raised
      for (int g = 0; g < NRAIL; g++) begin
        int top;
        top = stream.draw_range(1, NPSTATE - 3);
        for (int i = 0; i < PER_RAIL; i++) begin
          int k;
          k = g * PER_RAIL + i;
          q[k] = (stream.draw_range(0, 3) == 0) ? top - 1 : top;
          if (mode == "raise" && k == ptr) q[k] = top;
          if (blocked[k]) q[k] = NPSTATE - 1;
        end
      end
    end else begin
      for (int k = 0; k < NA; k++) q[k] = stream.draw_range(0, NPSTATE - 3);
    end
    for (int k = 0; k < NA; k++) begin
      cfg.weight[k]   = 8'd0;
      cfg.floor_mw[k] = 16'(core_count(k) * price(k, q[k], q[k]));
      cfg.ceil_mw[k]  = (!RAIL && blocked[k]) ? 16'd0 : 16'hFFFF;
    end

    // Place the stop of the promotion
    model_run(64'hFFFFF, ptr);
    first_end  = PROMOTE_LANES - 1 - ptr % PROMOTE_LANES;
    last_start = NA - ptr % PROMOTE_LANES;
    case (mode)
      "rotation": plan = (index / NA) % 3;
      "raise": plan = ((index / NA) % 2 == 0) ? 2 : 1;
      default: plan = 3;
    endcase
    case (plan)
      0: stop = pick_candidate(ptr, (first_end > 0) ? 1 : 0, first_end);
      1:
      stop = (last_start < NA) ? pick_candidate(ptr, last_start, NA - 1) :
          pick_candidate(ptr, NA - 1, NA - 1);
      3: stop = pick_candidate(ptr, NA / 4, 3 * NA / 4);
      default: stop = -1;
    endcase
    budget = stop_budget(ptr, stop, index);
  endtask

  // Put one domain one below a P-state price at the final level, with the last level bit rejected
  task automatic final_setup(int index, output longint budget);
    int target;
    int q[NA];
    int weight;
    int step;
    longint want;
    longint level;
    longint others;

    // Hold the other domains on their floors and out of the promotion
    target = stream.draw_range(0, NA - 1);
    for (int c = 0; c < NCORE; c++) core_pg[c] = (stream.draw_range(0, 7) == 0);
    for (int g = 0; g < NA / PER_RAIL; g++) begin
      int top;
      top = stream.draw_range(0, NPSTATE - 1);
      for (int i = 0; i < PER_RAIL; i++) q[g*PER_RAIL+i] = RAIL ? top : stream.draw_range(0, NPSTATE - 1);
    end
    for (int k = 0; k < NA; k++) begin
      cfg.weight[k]   = 8'd0;
      cfg.floor_mw[k] = 16'(core_count(k) * price(k, q[k], q[k]));
      cfg.ceil_mw[k]  = 16'd0;
    end

    // Gate the siblings of the target so its rail voltage is its own
    if (RAIL) begin
      for (int i = 0; i < PER_RAIL; i++) begin
        int k;
        k = (target / PER_RAIL) * PER_RAIL + i;
        if (k != target) for (int c = 0; c < CORES; c++) core_pg[k*CORES+c] = 1'b1;
      end
    end
    core_pg[target*CORES] = 1'b0;
    others = 0;
    for (int k = 0; k < NA; k++) begin
      if (k != target && core_count(k) > 0) others += cfg.floor_mw[k];
    end

    // Find a weight whose last level at the allocation below the price is even
    q[target] = stream.draw_range(0, NPSTATE - 2);
    want = core_count(target) * price(target, q[target] + 1, q[target] + 1) - 1;
    weight = stream.draw_range(64, 255);
    level = 0;
    for (step = 0; step < 256; step++) begin
      level = (((want + 1) << 8) + weight - 1) / weight - 1;
      if (level % 2 == 0 && ((level * weight) >> 8) == want) break;
      weight = (weight == 255) ? 64 : weight + 1;
    end
    cfg.weight[target] = 8'(weight);
    cfg.floor_mw[target] = 16'(stream.draw_range(0, int'(want / 2)));
    cfg.ceil_mw[target] = 16'hFFFF;
    budget = others + want;
  endtask

  // Sum of the allocations of the present domains at one level
  function automatic longint level_sum(longint level);
    longint sum;
    sum = 0;
    for (int k = 0; k < NA; k++) begin
      if (core_count(k) > 0) sum += alloc_at(k, level);
    end
    return sum;
  endfunction

  // Mix weight 0 and ceilings below floors, take the floor limit, or gate every domain
  task automatic limits_setup(int index, output longint budget);
    longint floors;
    longint top;
    for (int c = 0; c < NCORE; c++) core_pg[c] = (stream.draw_range(0, 7) == 0);
    for (int k = 0; k < NA; k++) begin
      case (k % 3)
        0: begin
          cfg.weight[k]   = 8'd0;
          cfg.floor_mw[k] = 16'(stream.draw_range(200, 2000) * CORES);
          cfg.ceil_mw[k]  = 16'(stream.draw_range(0, 65535));
        end
        1: begin
          cfg.weight[k]   = 8'(stream.draw_range(64, 255));
          cfg.floor_mw[k] = 16'(stream.draw_range(1000, 3000) * CORES);
          cfg.ceil_mw[k]  = 16'(stream.draw_range(0, int'(cfg.floor_mw[k]) - 1));
        end
        default: begin
          cfg.weight[k]   = 8'(stream.draw_range(16, 255));
          cfg.floor_mw[k] = 16'(stream.draw_range(0, 500) * CORES);
          cfg.ceil_mw[k]  = 16'(stream.draw_range(8000 * CORES, 65535));
        end
      endcase
    end
    floors = level_sum(0);
    top = level_sum(64'hFFFFFF);
    case (index % 3)
      0: budget = floors + (top - floors) * stream.draw_range(20, 90) / 100;
      1: budget = floors - stream.draw_range(1, int'(floors / 4));
      default: begin
        core_pg = '1;
        cfg.manual = ((index / 3) % 2 == 1);
        budget = stream.draw_range(0, 200000);
      end
    endcase
  endtask

  // Lower in every round of a rail run
  // The lead cluster of each rail has one core and a floor at its top P-state price, and its
  // siblings have every core present at P0. With a nearly flat price table, the siblings' cost
  // at the rail voltage keeps the total above the floor sum until every cluster is at P0.
  // With rounds above 0 the budget stops the lowering after that many rounds and leaves a
  // remainder that promotes a prefix of the candidates.
  task automatic lowering_setup(int index, int ptr, int rounds, output longint budget);
    int top_rail;
    int lowered[NA];
    int count;
    int take;
    longint above;
    top_rail = stream.draw_range(0, NRAIL - 1);
    for (int q = 0; q < NPSTATE; q++) cfg.pcoef[q] = 16'(stream.draw_range(2000, 2100));
    budget = 0;
    for (int g = 0; g < NRAIL; g++) begin
      int lead;
      int top;
      lead = g * PER_RAIL + stream.draw_range(0, PER_RAIL - 1);
      top  = (g == top_rail) ? NPSTATE - 1 : stream.draw_range(1, NPSTATE - 1);

      // Keep the lead off the pointer, so the walk starts at a cheap sibling
      if (rounds > 0 && lead == ptr) lead = g * PER_RAIL + (lead + 1) % PER_RAIL;
      for (int c = 1; c < CORES; c++) core_pg[lead*CORES+c] = 1'b1;
      for (int i = 0; i < PER_RAIL; i++) begin
        int k;
        k = g * PER_RAIL + i;
        cfg.weight[k]   = 8'd0;
        cfg.floor_mw[k] = (k == lead) ? 16'(price(lead, top, top)) : 16'd0;
        cfg.ceil_mw[k]  = 16'hFFFF;
        budget += cfg.floor_mw[k];
      end
    end

    // Leave nothing to promote, with the floor limit set in every other trial
    if (rounds == 0) begin
      if ((index / 2) % 2 == 1) budget -= stream.draw_range(1, 100);
      return;
    end

    // Take the totals before and after the last planned round from the own-voltage P-states
    model_run(64'hFFFFF, ptr);
    lowered = exp_quant;
    for (int round = 1; round < rounds; round++) lower_top(lowered, exp_cores);
    above = total_of(lowered, exp_cores);
    lower_top(lowered, exp_cores);

    // Fund a prefix of the candidates after the last round, staying below the total before it
    model_run(total_of(lowered, exp_cores), ptr);
    count = 0;
    for (int k = 0; k < NA; k++) count += exp_cand[k];
    take = stream.draw_range(1, (count > 0) ? count : 1);
    budget = prefix_budget(ptr, take);
    while (take > 1 && budget >= above) begin
      take--;
      budget = prefix_budget(ptr, take);
    end
    budget += stream.draw_range(0, 3);
    if (budget >= above) budget = above - 1;
  endtask

  // Set up one run of the selected mode
  task automatic setup_run(int index, int ptr, output longint budget);
    longint top;
    default_tables();
    core_pg = '0;
    budget  = 0;
    case (mode)
      "equal": begin
        // Every run draws the same table and budget, so only the pointer moves the promoted set
        top = table_total();
        budget = stream.draw_range(int'(top / 3), int'(top));
      end
      "floors": begin
        for (int k = 0; k < NA; k++) begin
          cfg.floor_mw[k] = 16'(stream.draw_range(500, 2500) * CORES);
          cfg.weight[k]   = 8'(stream.draw_range(0, 255));
        end
        for (int c = 0; c < NCORE; c++) core_pg[c] = (stream.draw_range(0, 7) == 0);
        // Saturate the floor sum output once in a while
        if (index % 3 == 2) begin
          for (int k = 0; k < NA; k++) cfg.floor_mw[k] = 16'hFFFF;
        end
        budget = 0;
        for (int k = 0; k < NA; k++) begin
          if (core_count(k) > 0) budget += cfg.floor_mw[k];
        end
        budget = budget - stream.draw_range(1, int'(budget / 4));
      end
      "gated": begin
        for (int c = 0; c < NCORE; c++) core_pg[c] = (stream.draw_range(0, 2) == 0);
        if (index % 3 == 0) core_pg = '1;
        for (int k = 0; k < NA; k++) cfg.weight[k] = 8'(stream.draw_range(16, 255));
        top = table_total();
        budget = stream.draw_range(0, int'(top) + 1);
      end
      "manual": begin
        cfg.manual = 1'b1;
        for (int c = 0; c < NCORE; c++) core_pg[c] = (stream.draw_range(0, 4) == 0);

        // Gate one whole domain, so a gated domain with a manual target exists in both builds
        for (int c = 0; c < CORES; c++) core_pg[(index%NA)*CORES+c] = 1'b1;
        cfg.manual_target[index%NA] = pstate_t'(stream.draw_range(1, NPSTATE - 1));
        for (int k = 0; k < NA; k++) cfg.floor_mw[k] = 16'(stream.draw_range(0, 3000));
        budget = stream.draw_range(0, 200000);

        // Put every other budget below the floor sum
        if (index % 2 == 1) budget = level_sum(0) - stream.draw_range(1, 1000);
      end
      "mixed": begin
        // One cluster per rail capped at the P12 price and three at the P4 price
        for (int k = 0; k < NA; k++) begin
          int want;
          want = (k % PER_RAIL == index % PER_RAIL) ? 12 : 4;
          cfg.ceil_mw[k] = 16'(CORES * price(k, want, want));
          cfg.weight[k] = 8'd255;
        end
        budget = 0;
        for (int k = 0; k < NA; k++) budget += cfg.ceil_mw[k];
      end
      "edge", "siblings": begin
        edge_setup(index, ptr, budget);
      end
      "ties": begin
        tie_setup(index, ptr, budget);
      end
      "phases": begin
        case (run_kind)
          TRIAL_LOWER: lowering_setup(index, ptr, 0, budget);
          TRIAL_BOTH: lowering_setup(index, ptr, planned_rounds, budget);
          default: walk_setup(index, ptr, budget);
        endcase
      end
      "lowering": begin
        lowering_setup(index, ptr, planned_rounds, budget);
      end
      "rotation", "raise": begin
        walk_setup(index, ptr, budget);
      end
      "final": begin
        final_setup(index, budget);
      end
      "limits": begin
        limits_setup(index, budget);
      end
      default: begin
        for (int c = 0; c < NCORE; c++) core_pg[c] = (stream.draw_range(0, 5) == 0);
        for (int k = 0; k < NA; k++) begin
          cfg.weight[k]   = 8'(stream.draw_range(0, 255));
          cfg.floor_mw[k] = 16'(stream.draw_range(0, 2000 * CORES));
          cfg.ceil_mw[k]  = 16'(stream.draw_range(0, 16000 * CORES > 65535 ? 65535 : 16000 * CORES));
        end
        for (int q = 0; q < NPSTATE; q++) begin
          if (stream.draw_range(0, 7) == 0) cfg.pcoef[q] = 16'(stream.draw());
        end
        top = table_total();
        budget = stream.draw_range(0, int'(top) + 20000);
        if (index % 4 == 3) budget = 64'hFFFFF;
      end
    endcase
    if (budget > 64'hFFFFF) budget = 64'hFFFFF;
    if (budget < 0) budget = 0;
  endtask

  // Count an error and print it
  function automatic void fail(string text);
    errors++;
    $display("ERROR %s", text);
  endfunction

  function automatic bit at_reset_values();
    return valid === 1'b0 && target === '0 && floor_sum === '0 && floor_limit === 1'b0;
  endfunction

  // Compare the outputs with the model
  task automatic check_outputs(string when);
    for (int k = 0; k < NA; k++) begin
      checks++;
      if (int'(target[k]) != exp_target[k]) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR %s run %0d domain %0d: target %0d, expected %0d",
              when,
              run_count,
              k,
              target[k],
              exp_target[k]
          );
      end
    end
    checks++;
    if (longint'(floor_sum) != ((exp_floor_sum > 64'hFFFFF) ? 64'hFFFFF : exp_floor_sum))
      fail($sformatf("%s run %0d: floor sum %0d, expected %0d", when, run_count, floor_sum,
                     exp_floor_sum));
    checks++;
    if (floor_limit != exp_floor_limit)
      fail($sformatf("%s run %0d: floor limit %0b, expected %0b", when, run_count, floor_limit,
                     exp_floor_limit));
  endtask

  // Compare the total that the check pricing reached with the model's price of the targets
  // The total is internal, so it is read at the publish stage's port in the last check cycle.
  // Only an assertion reads it in the design, and that assertion passes a total that is too low.
  longint check_total_seen;
  always @(posedge clk) begin
    if (u_dut.u_publish.o_check) check_total_seen <= longint'(u_dut.u_publish.i_check_total);
  end

  task automatic check_total();
    checks++;
    if (check_total_seen != exp_final_total)
      fail($sformatf("run %0d: check pricing total %0d, expected %0d", run_count,
                     check_total_seen, exp_final_total));
  endtask

  // Count the situations that the last run reached
  task automatic count_hits(int ptr);
    int row_start;
    int row_end;
    int first_end;
    int last_start;
    int candidates;
    int promoted;
    int present;

    row_start = ptr - ptr % PROMOTE_LANES;
    row_end = row_start + PROMOTE_LANES - 1;
    first_end = PROMOTE_LANES - 1 - ptr % PROMOTE_LANES;
    last_start = NA - ptr % PROMOTE_LANES;
    candidates = 0;
    promoted = 0;
    present = 0;
    for (int k = 0; k < NA; k++) begin
      candidates += exp_cand[k];
      promoted += exp_promote[k];
      present += (exp_cores[k] > 0);
    end

    // Count stops and full walks from the pointer
    if (mode == "rotation" || mode == "raise") begin
      if (exp_cand[row_start] && exp_cand[row_end] && exp_cand[(row_start+NA-1)%NA] &&
          exp_cand[(row_end+1)%NA])
        hits[ptr].sides++;
      if (exp_stop_pos >= 0 && exp_stop_pos <= first_end) begin
        hits[ptr].first++;
        if (exp_stop_pos > 0 && exp_promote[ptr]) hits[ptr].first_promoted++;
      end
      if (exp_stop_pos >= last_start) hits[ptr].last++;

      // Every lane of the last beat is masked when the pointer opens a row
      if (last_start == NA && exp_stop_pos == NA - 1) hits[ptr].at_end++;
      if (exp_stop_pos < 0 && candidates > 0 && promoted == candidates) hits[ptr].full++;
      $display("run %0d: pointer %0d, %0d candidates, %0d promoted, stop at walk position %0d",
               run_count, ptr, candidates, promoted, exp_stop_pos);
    end

    // Count siblings promoted after a promotion that raised their rail
    if (mode == "raise") begin
      if (exp_raise[ptr] && exp_promote[ptr]) begin
        hits[ptr].raise++;
        for (int i = 0; i < PER_RAIL; i++) begin
          int k;
          k = (ptr / PER_RAIL) * PER_RAIL + i;
          if (k != ptr && exp_promote[k] && !exp_raise[k]) begin
            hits[ptr].raise_siblings++;
            if (k < ptr) wrapped_siblings++;
          end
        end
      end
    end

    if (mode == "final") begin
      if (exp_last_rejected && exp_trial_high > 0) final_hits++;
      $display(
          "run %0d: level 0x%06h, last bit rejected %0b, %0d domains one P-state high at the trial",
          run_count, exp_level, exp_last_rejected, exp_trial_high);
    end

    // Count weight 0 floors and ceilings below a floor that the level passed
    if (mode == "limits" || mode == "gated" || mode == "manual") begin
      for (int k = 0; k < NA; k++) begin
        if (exp_cores[k] > 0 && !exp_floor_limit && exp_level > 0) begin
          if (cfg.weight[k] == 0 && cfg.floor_mw[k] > 0) weight_zero_hits++;
          if (cfg.ceil_mw[k] < cfg.floor_mw[k] &&
              ((exp_level * longint'(cfg.weight[k])) >> 8) > longint'(cfg.floor_mw[k]))
            ceil_below_hits++;
        end
        if (cfg.manual && exp_cores[k] == 0 && cfg.manual_target[k] != 0) manual_gated_targets++;
      end
      if (exp_floor_limit) limit_runs++;
      if (cfg.manual && exp_floor_limit) manual_limit_runs++;
      if (present == 0) gated_runs++;
      if (present == 0 && cfg.manual) gated_manual_runs++;
    end

    if (mode == "phases" && ptr == 0 && run_kind == TRIAL_WALK) begin
      pointer_zero_runs++;
      if (exp_promote[0] && exp_stop_pos >= NA / 4) pointer_sensitive++;
    end
  endtask

  // Count a run planned to lower and then promote, and whether it did both as planned
  function automatic void count_both();
    both_runs++;
    if (exp_lower_rounds != planned_rounds || exp_promoted == 0) short_runs++;
    if (mode == "lowering")
      $display("run %0d: pointer %0d, lowered in %0d of %0d planned rounds, %0d domains promoted",
               run_count - 1, pointer, exp_lower_rounds, planned_rounds, exp_promoted);
  endfunction

  // Describe the lowering and promotion of a run cut by reset
  function automatic string run_note();
    if (run_kind == TRIAL_WALK) return "";
    return $sformatf(" in a run lowering in %0d rounds and promoting %0d domains",
                     exp_lower_rounds, exp_promoted);
  endfunction

  function automatic string trial_name(trial_e kind);
    case (kind)
      TRIAL_LOWER: return "lowering";
      TRIAL_BOTH: return "lowering and promotion";
      default: return "walk";
    endcase
  endfunction

  // Count the cycles from first to last, and the cycle after o_valid, that no trial of a kind reset
  function automatic int missed_resets(trial_e kind, int first, int last);
    int missed;
    int taken;
    missed = 0;
    taken = 0;
    for (int offset = first; offset <= last; offset++) begin
      if (reset_hits[kind][offset] == 0) missed++;
      else taken++;
    end
    if (last < LATENCY + 1 && reset_hits[kind][LATENCY+1] == 0) missed++;
    $display("%s trials: resets in %0d of the %0d cycles from %0d to %0d after the grant, %0d after o_valid",
             trial_name(kind), taken, last - first + 1, first, last, reset_hits[kind][LATENCY+1]);
    return missed;
  endfunction

  // Cycle counter and watchdog
  always @(posedge clk) cycle_count <= cycle_count + 1;

  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(watchdog_limit),
      .o_cycle()
  );

  // Run one epoch with a grant after grant_cycle cycles
  // When cut is not negative, reset is held low for hold cycles from cut cycles after the grant,
  // and released so that the next grant can come in the first cycle after it.
  task automatic run_epoch(int index, int ptr, int grant_cycle, int cut, int hold);
    longint budget;
    int last;
    int pulses;
    int first_pulse;
    bit completes;

    // Draw every run of mode equal from the key of run 0, so that only the pointer changes
    stream.start(seed, mode, (mode == "equal") ? 0 : index);
    level_stream.start(seed, {mode, " levels"}, index);
    draw_levels();
    setup_run(index, ptr, budget);
    model_run(budget, ptr);
    // A reset in the o_valid cycle acts only after that edge, so the run has already published
    completes = (cut < 0 || cut >= LATENCY);
    if (completes) expected_pulses++;
    repeat (grant_cycle) @(posedge clk);
    grant_valid <= 1'b1;
    grant_mw    <= mw_t'(budget);
    for (int v = 0; v < NV; v++) begin
      gb_level[v]  <= gb_level_t'(run_decided[v]);
      ack_level[v] <= gb_level_t'(run_acked[v]);
    end
    if (cut == 0) rst_n <= 1'b0;
    @(posedge clk);

    // Leave the inputs to the next grant when it follows in the next cycle
    // Its setup runs in this same step, and Verilator lost its write of grant_valid to the
    // clearing write below.
    last = (cut < 0) ? LATENCY + 10 : cut + hold - 1;
    if (last > 0) begin
      grant_valid <= 1'b0;
      grant_mw    <= mw_t'(stream.draw());
      core_pg     <= NCORE'({stream.draw(), stream.draw()});
      for (int v = 0; v < NV; v++) begin
        gb_level[v]  <= gb_level_t'(level_stream.draw());
        ack_level[v] <= gb_level_t'(level_stream.draw());
      end
    end

    // Wait for o_valid, or to the last reset cycle
    pulses = 0;
    first_pulse = -1;
    for (int k = 1; k <= last; k++) begin
      if (k == cut) rst_n <= 1'b0;
      @(posedge clk);
      if (valid === 1'b1) begin
        pulses++;
        if (first_pulse < 0) begin
          first_pulse = k;
          if (completes) begin
            check_outputs("valid");
            check_total();
          end
        end
        if (cut < 0) break;
      end
    end
    if (cut >= 0) rst_n <= 1'b1;

    // Expect one o_valid at the fixed cycle, or none from a run cut before it
    checks++;
    if (completes && (pulses != 1 || first_pulse != LATENCY))
      fail($sformatf("run %0d: %0d o_valid pulses, the first %0d cycles after the grant, expected one at %0d",
                     run_count, pulses, first_pulse, LATENCY));
    if (!completes && pulses != 0)
      fail($sformatf("run cut %0d cycles after its grant: o_valid %0d cycles after the grant",
                     cut, first_pulse));
    if (!completes) return;
    if (RAIL && mode == "mixed") begin
      $display("run %0d: own-voltage P-states %p", run_count, exp_quant);
      $display("run %0d: targets %p, rail-priced total %0d mW, budget %0d mW", run_count,
               exp_target, exp_final_total, budget);
    end
    // A domain priced above its allocation at P0 is the only overrun the specification allows
    if (!cfg.manual && !exp_floor_limit && !exp_remain_neg) begin
      checks++;
      if (exp_final_total > exp_budget_fit)
        fail($sformatf("run %0d: model total %0d exceeds budget %0d", run_count, exp_final_total,
                       exp_budget_fit));
    end
    if (mode == "equal") begin
      string mask;
      mask = "";
      for (int k = 0; k < NA; k++) mask = {mask, (exp_target[k] > exp_quant[k]) ? "+" : "."};
      $display("run %0d: pointer %0d, promoted %s", run_count, ptr, mask);
    end
    $display(
        "run %0d: budget %0d mW, floor sum %0d, flag %0b, %0d steps lowered, %0d domains promoted, total %0d mW",
        run_count, budget, exp_floor_sum, exp_floor_limit, exp_lowered, exp_promoted,
        exp_final_total);
    total_promoted += exp_promoted;
    total_lowered += exp_lowered;
    total_ceil_ties += ceil_ties;
    total_sibling_ties += sibling_ties;
    total_sibling_refusals += sibling_refusals;
    total_remain_ties += remain_ties;
    if (mode == "edge" || mode == "siblings" || mode == "ties") begin
      $display(
          "run %0d: %0d ceiling ties, %0d sibling ties, %0d sibling refusals, %0d remainder ties",
          run_count, ceil_ties, sibling_ties, sibling_refusals, remain_ties);
    end
    if (exp_floor_limit) floor_runs++;
    if (ceil_ties > 0 && remain_ties > 0 && exp_promoted > 0) tie_runs++;
    count_levels();
    count_hits(ptr);
    run_count++;
  endtask

  // Outputs at reset values after a reset edge, and steady outside o_valid cycles
  bit monitor_on = 1'b0;
  bit was_reset;
  int valid_pulses = 0;
  pstate_t [NA-1:0] last_target;
  mw_t last_floor_sum;
  logic last_floor_limit;
  always @(posedge clk) begin
    if (monitor_on) begin
      if (valid === 1'b1) valid_pulses++;
      if (was_reset) begin
        if (!at_reset_values())
          fail($sformatf("cycle %0d: outputs not at reset values after a reset edge", cycle_count));
      end else if (valid !== 1'b1) begin
        if (target !== last_target || floor_sum !== last_floor_sum ||
            floor_limit !== last_floor_limit)
          fail($sformatf("cycle %0d: outputs changed without o_valid", cycle_count));
      end
    end
    was_reset <= !rst_n;
    last_target <= target;
    last_floor_sum <= floor_sum;
    last_floor_limit <= floor_limit;
  end

  // Epoch strobe every 1,024 cycles from reset
  int epoch_cycle;
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_cycle <= 0;
      epoch_start <= 1'b0;
    end else begin
      epoch_cycle <= (epoch_cycle + 1) % EPOCH_CYCLES;
      epoch_start <= ((epoch_cycle + 1) % EPOCH_CYCLES == 0);
    end
  end

  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = 8;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("LEVELS=%s", level_mode)) level_mode = "zero";
    if (!$value$plusargs("VSQ=%s", vsq_mode)) vsq_mode = "up";
    if ((level_mode != "zero" && level_mode != "random" && level_mode != "top") ||
        (vsq_mode != "up" && vsq_mode != "cheap"))
      $fatal(1, "tb_alloc: unknown +LEVELS=%s or +VSQ=%s", level_mode, vsq_mode);
    if ($value$plusargs("SWEEPS=%d", sweeps)) epochs = sweeps * NA;

    // Give mode phases one trial of two runs for every planned reset
    if (mode == "phases") begin
      plan_resets();
      epochs = 2 * reset_plan.size() + 1;
      $display("mode phases: %0d reset offsets planned", reset_plan.size());
    end
    watchdog_limit = longint'(epochs + 4) * EPOCH_CYCLES;
    $display("tb_alloc: %s build, mode %s, levels %s, tables %s, %0d epochs, seed %0d",
             RAIL ? "rail" : "ivr", mode, level_mode, vsq_mode, epochs, seed);

    // Draw the power-up tables from a key outside the run indexes
    cfg = '0;
    stream.start(seed, mode, -1);
    default_tables();
    grant_valid = 1'b0;
    grant_mw = '0;
    core_pg = '0;
    gb_level = '0;
    ack_level = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    monitor_on = 1'b1;

    // Outputs at their reset values
    checks++;
    if (!at_reset_values()) fail("outputs not at reset values during reset");
    rst_n <= 1'b1;

    // Call run_epoch from this one place, because every call inlines the whole model
    for (int e = 0; e < epochs; e++) begin
      bit cut_run;
      bit after_reset;
      int trial;
      int cut;
      int hold;

      // Cut a run by reset, and grant in the first cycle after reset in the next step
      cut_run = (mode == "reset" && e == 0) || (mode == "phases" && e % 2 == 1);
      after_reset = (mode == "reset" && e == 1) || (mode == "phases" && e > 0 && !cut_run);
      trial = (mode == "reset") ? 12 : (e - 1) / 2;
      cut = -1;
      hold = 0;
      if (cut_run) begin
        cut  = (mode == "reset") ? 1 + RESET_STEP * trial : reset_plan[trial].offset;
        hold = 1 + trial % 3;
      end

      // Repeat a run that lowers and promotes after the reset that cut one
      run_kind = TRIAL_WALK;
      if (mode == "phases" && e > 0) run_kind = reset_plan[trial].kind;
      if (after_reset && run_kind == TRIAL_LOWER) run_kind = TRIAL_WALK;
      planned_rounds = (mode == "lowering") ? 1 + e % ROUNDS : ROUNDS;

      // Align to the grant cycle of each epoch
      if (!after_reset) begin
        while (epoch_cycle != 0) @(posedge clk);
      end
      run_epoch(e, pointer, after_reset ? 0 : GRANT_CYCLE - 1, cut, hold);
      if (mode == "lowering" || run_kind == TRIAL_BOTH) count_both();
      if (cut_run) begin
        pointer = 0;
        reset_hits[run_kind][cut]++;
        if (run_kind == TRIAL_LOWER && exp_lower_rounds != ROUNDS) short_runs++;
        $display("trial %0d: reset %0d cycles after the grant (%s) for %0d cycles%s, %0d errors so far",
                 trial, cut, reset_place(cut), hold, run_note(), errors);
        continue;
      end
      pointer = (pointer + 1) % NA;
      if (!after_reset) begin
        $display("epoch %0d: run %0d checked, %0d errors so far", e, run_count - 1, errors);
      end else begin
        $display("epoch %0d: run %0d after reset checked, %0d errors so far", e, run_count - 1,
                 errors);
      end

      // Outputs hold until the next update
      if (mode != "reset") begin
        repeat (200) @(posedge clk);
        check_outputs("hold");
      end
    end

    // Fail a mode that never reached the case it exists for
    if ((mode == "equal" || mode == "random") && total_promoted == 0)
      fail($sformatf("mode %s promoted nothing", mode));
    if (mode == "mixed" && total_lowered == 0) fail("mode mixed lowered nothing");
    if (mode == "edge" && (total_ceil_ties == 0 || total_remain_ties == 0))
      fail($sformatf("mode edge met %0d ceiling ties and %0d remainder ties", total_ceil_ties,
                     total_remain_ties));
    if (mode == "siblings" && (total_sibling_ties == 0 || total_sibling_refusals == 0))
      fail($sformatf("mode siblings met %0d sibling ties and %0d sibling refusals",
                     total_sibling_ties, total_sibling_refusals));
    if (mode == "ties" && tie_runs != run_count)
      fail($sformatf("mode ties met both ties in %0d of %0d runs", tie_runs, run_count));
    if (mode == "floors" && floor_runs != run_count)
      fail($sformatf("mode floors set the flag in %0d of %0d runs", floor_runs, run_count));
    if (mode == "rotation" || mode == "raise") begin
      int missed;
      missed = 0;
      for (int p = 0; p < NA; p++) begin
        bit opens_row;
        opens_row = (p % PROMOTE_LANES == 0);
        $display(
            "pointer %0d: %0d with candidates on both row sides, %0d stops in the first beat (%0d after a promotion there), %0d in the last beat, %0d at the walk end, %0d full walks",
            p, hits[p].sides, hits[p].first, hits[p].first_promoted, hits[p].last, hits[p].at_end,
            hits[p].full);
        if (hits[p].sides == 0 || hits[p].full == 0) missed++;
        if (opens_row ? hits[p].at_end == 0 : hits[p].last == 0) missed++;
        if (mode == "rotation" && hits[p].first == 0) missed++;
        if (mode == "rotation" && p % PROMOTE_LANES < PROMOTE_LANES - 1 && hits[p].first_promoted == 0)
          missed++;
        if (mode == "raise") begin
          $display("pointer %0d: %0d raising promotions, %0d siblings promoted after them", p,
                   hits[p].raise, hits[p].raise_siblings);
          if (hits[p].raise == 0 || hits[p].raise_siblings == 0) missed++;
        end
      end
      if (mode == "raise") $display("%0d siblings promoted in the last beat", wrapped_siblings);
      if (missed > 0 || (mode == "raise" && wrapped_siblings == 0))
        fail($sformatf("mode %s missed %0d planned situations", mode, missed));
    end
    if (mode == "final" && final_hits != run_count)
      fail($sformatf("mode final met a rejected last bit one P-state low in %0d of %0d runs",
                     final_hits, run_count));
    if (mode == "limits" || mode == "gated" || mode == "manual") begin
      $display(
          "%0d weight 0 domains at an interior level, %0d ceilings below a passed floor, %0d floor limit runs",
          weight_zero_hits, ceil_below_hits, limit_runs);
      $display("%0d runs with every domain gated (%0d manual), %0d manual floor limit runs",
               gated_runs, gated_manual_runs, manual_limit_runs);
      $display("%0d gated domains with a manual target above P0", manual_gated_targets);
    end
    if (mode == "limits" && (weight_zero_hits == 0 || ceil_below_hits == 0 || limit_runs == 0 ||
                             gated_runs == 0 || gated_manual_runs == 0))
      fail("mode limits missed a planned situation");
    if (mode == "gated" && gated_runs == 0) fail("mode gated never gated every domain");
    if (mode == "manual" && (manual_limit_runs == 0 || manual_gated_targets == 0))
      fail($sformatf("mode manual met %0d floor limit runs and %0d gated manual targets",
                     manual_limit_runs, manual_gated_targets));
    if (mode == "lowering" && (both_runs != run_count || short_runs > 0))
      fail($sformatf("mode lowering lowered as planned and promoted in %0d of %0d runs",
                     both_runs - short_runs, run_count));
    if (mode == "phases") begin
      int missed;
      missed = 0;

      // Report the resets taken in each phase
      for (int p = 0; p < NPHASE; p++) begin
        int start;
        int taken;
        start = phase_start(p);
        taken = 0;
        for (int offset = start; offset < start + phase_cycles(p); offset++) begin
          if (offset > 0 && reset_hits[TRIAL_WALK][offset] > 0) taken++;
        end
        if (phase_cycles(p) > 0)
          $display("%s: %0d cycles from %0d, %0d of them reset", phase_name(p), phase_cycles(p),
                   start, taken);
      end

      // Require a reset in every cycle from the grant to the cycle after o_valid
      missed += missed_resets(TRIAL_WALK, 0, LATENCY + 1);

      // Require the lowering trials and those that lower and promote
      if (phase_cycles(2) > 0) begin
        missed += missed_resets(TRIAL_LOWER, phase_start(2) - 2, phase_start(3) + 1);
        missed += missed_resets(TRIAL_BOTH, phase_start(2) - 2, phase_start(NPHASE) + 2);
        $display("%0d runs planned to lower and promote, %0d of them and of the lowering trials short of %0d rounds or without a promotion",
                 both_runs, short_runs, ROUNDS);
        if (short_runs > 0) missed++;
      end
      $display("%0d resets in the grant cycle, %0d in the o_valid cycle, %0d of %0d walk runs from pointer 0 pointer-sensitive",
               reset_hits[TRIAL_WALK][0], reset_hits[TRIAL_WALK][LATENCY], pointer_sensitive,
               pointer_zero_runs);
      if (missed > 0 || pointer_sensitive != pointer_zero_runs || pointer_zero_runs == 0)
        fail($sformatf("mode phases missed %0d reset cases", missed));
    end

    // Fail a level mode that never met the cases it exists for
    $display("levels: acknowledged above decided %0d, below %0d, equal %0d times, %0d runs with mixed levels, %0d all at level 3",
             acked_above, acked_below, acked_equal, mixed_level_runs, top_level_runs);
    $display("levels: %0d runs with a P-state moved by a level, %0d with one raised by it",
             moved_runs, faster_runs);
    // Only mode random draws free allocations, so only there must a level move a P-state. The
    // other modes set their allocations from the level prices themselves.
    if (level_mode == "random" && (acked_above == 0 || acked_below == 0 || acked_equal == 0 ||
                                   mixed_level_runs == 0 || (moved_runs == 0 && mode == "random")))
      fail("level mode random missed a planned situation");
    if (level_mode == "top" &&
        (top_level_runs != run_count || (moved_runs == 0 && mode == "random")))
      fail($sformatf("level mode top put every domain at level 3 in %0d of %0d runs",
                     top_level_runs, run_count));
    if (vsq_mode == "cheap" && faster_runs == 0)
      fail("table mode cheap never let a level raise a P-state");
    if (level_mode == "zero" && (mixed_level_runs != 0 || moved_runs != 0))
      fail("level mode zero priced a domain above level 0");

    // Exactly one o_valid for every run that was not reset
    repeat (2) @(posedge clk);
    checks++;
    if (valid_pulses != expected_pulses)
      fail($sformatf("%0d o_valid pulses for %0d completed runs", valid_pulses, expected_pulses));

    $display("tb_alloc: %0d checks, %0d errors, %0d promotions, %0d lowering steps", checks,
             errors, total_promoted, total_lowered);
    lat_unit_pkg::finish_test(errors, "", checks > 0);
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
