// Budget allocator, shared-rail build
module lat_alloc_rail
  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_alloc_pkg::*;
#(
    parameter int QUANT_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Active tables
    input alloc_cfg_t  i_cfg,
    input gb_vsq_tab_t i_gb_vsq,

    // Decided and acknowledged guardband levels per rail
    input gb_level_t [NV-1:0] i_gb_level,
    input gb_level_t [NV-1:0] i_ack_level,

    // Epoch strobe and grant
    input logic i_epoch_start,
    input logic i_grant_valid,
    input mw_t  i_grant_mw,

    // Core power gating
    input logic [NCORE-1:0] i_core_pg,

    // P-state targets and floor status
    output logic             o_valid,
    output pstate_t [NA-1:0] o_target,
    output mw_t              o_floor_sum,
    output logic             o_floor_limit
);

  localparam int PER_RAIL = NCLUSTER / NRAIL;
  localparam int CORES = NCORE / NCLUSTER;
  localparam int PTR_W = $clog2(NCLUSTER);
  localparam int CNT_W = 3;
  localparam int ROUND_W = 4;
  localparam int STAGE_W = 2;
  localparam int ROUNDS = 15;
  localparam int BEATS = NCLUSTER / QUANT_LANES;
  localparam int ROW_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // Pipeline depths of the rail pricing
  localparam logic [CNT_W-1:0] COST_READY = CNT_W'(4);
  localparam logic [CNT_W-1:0] TOTAL_READY = CNT_W'(5);

  localparam logic [ROUND_W-1:0] LAST_ROUND = ROUND_W'(ROUNDS);
  localparam logic [STAGE_W-1:0] LAST_STAGE = STAGE_W'(PER_RAIL - 1);
  localparam logic [CNT_W-1:0] LAST_BEAT = CNT_W'(BEATS - 1);

  // Cycles from the level search to the hand-over, and the budgets of the phases
  localparam int QUANT_CYCLES = BEATS;
  localparam int LOWER_CYCLES = (ROUNDS + 1) * (int'(TOTAL_READY) + 1);
  localparam int STAGE_CYCLES = PER_RAIL * (int'(COST_READY) + 1);
  localparam int QUANT_BUDGET = 12;
  localparam int LOWER_BUDGET = 96;
  localparam int STAGE_BUDGET = 24;

  // Specified cycles from the start to the level search's done and to the hand-over
  // The hand-over adds the specified phase lengths rather than the counts above, so that its
  // check also sees a phase that the pipeline lengthens.
  localparam int LEVEL_CYCLES = 128;
  localparam int HANDOVER_CYCLES = LEVEL_CYCLES + 4 + 96 + 20;

  typedef logic [2:0] count_t;
  typedef logic [1:0] slot_t;
  typedef logic [RAIL_COST_W-1:0] rail_cost_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [GB_LEVELS-1:0][NPSTATE-1:0][PRICE_W-1:0] vsq_levels_t;
  typedef logic [NPSTATE-1:0][PRICE_W-1:0] vsq_row_t;
  typedef logic [GB_LEVELS-1:0] gb_onehot_t;

  typedef enum logic [2:0] {
    PH_IDLE  = 3'd0,
    PH_LEVEL = 3'd1,
    PH_QUANT = 3'd2,
    PH_LOWER = 3'd3,
    PH_STAGE = 3'd4
  } phase_e;

  if (NA != NCLUSTER || NV != NRAIL || NRAIL != GB_LEVELS) begin : g_bad_build
    $error(
        "lat_alloc_rail needs a domain per cluster, a regulator per rail and a price row per rail"
    );
  end

  // Keep every beat inside one rail, so that its lanes share one price row
  if (QUANT_LANES < 2 || PER_RAIL % QUANT_LANES != 0) begin : g_bad_lanes
    $error("lat_alloc_rail needs QUANT_LANES from 2 up dividing %0d", PER_RAIL);
  end

  if (QUANT_CYCLES > QUANT_BUDGET || LOWER_CYCLES > LOWER_BUDGET || STAGE_CYCLES > STAGE_BUDGET)
  begin : g_bad_budget
    $error(
        "lat_alloc_rail phases take %0d, %0d and %0d cycles",
        QUANT_CYCLES,
        LOWER_CYCLES,
        STAGE_CYCLES
    );
  end

  // Run control
  phase_e                                       phase_r;
  logic          [      CNT_W-1:0]              cnt_r;
  logic          [    ROUND_W-1:0]              round_r;
  logic          [    STAGE_W-1:0]              stage_r;
  mw_t                                          budget_r;
  count_t        [   NCLUSTER-1:0]              count_r;
  gb_level_t     [      NRAIL-1:0]              gb_level_r;
  gb_onehot_t    [      NRAIL-1:0]              gb_level_sel_r;
  logic                                         start;
  logic                                         handover;
  logic                                         run_idle;
  logic          [      PTR_W-1:0]              ptr_r;
  logic          [      PTR_W-1:0]              run_ptr_r;

  // Results
  alloc_sum_t                                   floor_sum_r;
  logic                                         floor_limit_r;
  alloc_sum_t                                   effective_r;
  alloc_sum_t                                   total_r;
  pstate_t       [   NCLUSTER-1:0]              pstate_r;
  pstate_t       [   NCLUSTER-1:0]              stage_pstate_r;
  rail_cost_t    [      NRAIL-1:0]              stage_cost_r;
  logic          [   NCLUSTER-1:0]              cand_r;
  rail_cost_t    [   NCLUSTER-1:0]              inc_r;

  // Submodule results
  logic                                         level_done;
  logic          [   NCLUSTER-1:0][       15:0] alloc;
  alloc_sum_t                                   level_floor_sum;
  logic                                         ptab_done;
  price_t        [      NRAIL-1:0][NPSTATE-1:0] rail_rows;
  price_t        [    NPSTATE-1:0]              row_price;
  domain_price_t [      CORES-1:0][NPSTATE-1:0] own_price;
  vsq_levels_t                                  vsq_levels;
  vsq_row_t      [      NRAIL-1:0]              rail_vsq;
  logic                                         quant_fire;
  row_t                                         quant_row;
  logic          [QUANT_LANES-1:0][       15:0] quant_alloc;
  count_t        [QUANT_LANES-1:0]              quant_count;
  pstate_t       [QUANT_LANES-1:0]              quant_pstate;
  pstate_t       [   NCLUSTER-1:0]              price_pstate;
  domain_price_t [   NCLUSTER-1:0]              rail_price;
  rail_cost_t    [      NRAIL-1:0]              rail_cost;
  alloc_sum_t                                   rail_total;
  logic                                         check;
  pstate_t       [   NCLUSTER-1:0]              check_pstate;

  // Per-domain settings
  logic          [   NCLUSTER-1:0]              present;
  logic          [   NCLUSTER-1:0][       15:0] ceil_eff;
  pstate_t                                      top_pstate;
  logic                                         lower;
  logic          [   NCLUSTER-1:0]              stage_pick;
  pstate_t       [   NCLUSTER-1:0]              stage_trial;
  logic          [   NCLUSTER-1:0]              stage_eligible;
  logic          [      NRAIL-1:0]              rail_raise;
  logic          [      NRAIL-1:0]              rail_fits;
  alloc_sum_t                                   floor_sum_nxt;
  logic                                         floor_limit_nxt;

  assign start = i_grant_valid && run_idle;

  // Mark present clusters and effective ceilings
  always_comb begin
    for (int k = 0; k < NCLUSTER; k++) begin
      present[k]  = (count_r[k] != '0);
      ceil_eff[k] = (i_cfg.ceil_mw[k] < i_cfg.floor_mw[k]) ? i_cfg.floor_mw[k] : i_cfg.ceil_mw[k];
    end
  end

  // Sequence the front phases up to the hand-over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PH_IDLE;
      cnt_r     <= '0;
      round_r   <= '0;
      stage_r   <= '0;
      ptr_r     <= '0;
      run_ptr_r <= '0;
      budget_r  <= '0;
      count_r   <= '0;
    end else begin
      case (phase_r)
        PH_IDLE: begin
          if (start) begin
            phase_r   <= PH_LEVEL;
            ptr_r     <= ptr_r + 1'b1;
            run_ptr_r <= ptr_r;
            budget_r  <= i_grant_mw;
            for (int k = 0; k < NCLUSTER; k++) begin
              count_r[k] <= count_t'(CORES - $countones(i_core_pg[k*CORES+:CORES]));
            end
          end
        end
        PH_LEVEL: begin
          if (level_done) begin
            phase_r <= PH_QUANT;
            cnt_r   <= '0;
          end
        end
        PH_QUANT: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == LAST_BEAT) begin
            phase_r <= PH_LOWER;
            cnt_r   <= '0;
            round_r <= '0;
          end
        end
        PH_LOWER: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == TOTAL_READY) begin
            cnt_r   <= '0;
            round_r <= round_r + 1'b1;
            if (round_r == LAST_ROUND) begin
              phase_r <= PH_STAGE;
              stage_r <= '0;
            end
          end
        end
        PH_STAGE: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == COST_READY) begin
            cnt_r   <= '0;
            stage_r <= stage_r + 1'b1;
            if (stage_r == LAST_STAGE) begin
              phase_r <= PH_IDLE;
            end
          end
        end
        default: phase_r <= PH_IDLE;
      endcase
    end
  end

  assign handover = (phase_r == PH_STAGE) && (cnt_r == COST_READY) && (stage_r == LAST_STAGE);

  // Price each rail at the higher of its decided and acknowledged levels, taken at the grant
  // The level is also kept one-hot, so that the voltage terms of each rail are read through one
  // AND-OR gate per bit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gb_level_r <= '0;
      for (int g = 0; g < NRAIL; g++) begin
        gb_level_sel_r[g] <= gb_onehot_t'(1'b1);
      end
    end else if (start) begin
      for (int g = 0; g < NRAIL; g++) begin
        gb_level_t level;
        level = (i_ack_level[g] > i_gb_level[g]) ? i_ack_level[g] : i_gb_level[g];
        gb_level_r[g] <= level;
        gb_level_sel_r[g] <= gb_onehot_t'(1'b1) << level;
      end
    end
  end

  // Search the water level
  lat_alloc_level #(
      .N           (NCLUSTER),
      .CYCLE_BUDGET(LEVEL_CYCLES)
  ) u_level (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (start),
      .i_budget   (budget_r),
      .i_present  (present),
      .i_weight   (i_cfg.weight),
      .i_floor    (i_cfg.floor_mw),
      .i_ceil     (i_cfg.ceil_mw),
      .o_done     (level_done),
      .o_alloc    (alloc),
      .o_floor_sum(level_floor_sum)
  );

  // Price the P-states at their own voltage, one row per rail at the rail's level
  lat_alloc_ptab u_ptab (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (start),
      .i_pcoef    (i_cfg.pcoef),
      .i_vsq      (i_cfg.vsq),
      .i_gb_vsq   (i_gb_vsq),
      .i_row_level(gb_level_r),
      .i_rotate   (1'b0),
      .o_done     (ptab_done),
      .o_price    (rail_rows)
  );

  // Select the row of the beat's rail
  assign row_price = rail_rows[int'(quant_row)*QUANT_LANES/PER_RAIL];


  // Scale the row to one to four cores
  always_comb begin
    for (int q = 0; q < NPSTATE; q++) begin
      price_t unit;
      unit = row_price[q];
      for (int n = 0; n < CORES; n++) begin
        case (n)
          0: own_price[n][q] = domain_price_t'(unit);
          1: own_price[n][q] = domain_price_t'({unit, 1'b0});
          2: own_price[n][q] = domain_price_t'({unit, 1'b0}) + domain_price_t'(unit);
          default: own_price[n][q] = domain_price_t'({unit, 2'b00});
        endcase
      end
    end
  end

  // Read one row of allocations a beat
  assign quant_fire = (phase_r == PH_QUANT);
  assign quant_row  = row_t'(cnt_r);

  always_comb begin
    for (int i = 0; i < QUANT_LANES; i++) begin
      quant_alloc[i] = alloc[int'(quant_row)*QUANT_LANES+i];
      quant_count[i] = count_r[int'(quant_row)*QUANT_LANES+i];
    end
  end

  // Quantize each lane at its own voltage
  for (genvar i = 0; i < QUANT_LANES; i++) begin : g_lane
    lat_alloc_quant #(
        .NMAX(CORES)
    ) u_quant (
        .i_alloc (quant_alloc[i]),
        .i_count (quant_count[i]),
        .i_price (own_price),
        .o_pstate(quant_pstate[i])
    );
  end

  // Decide the floor limit and the budget to fit
  assign floor_sum_nxt   = level_floor_sum;
  assign floor_limit_nxt = (level_floor_sum > alloc_sum_t'(budget_r));

  // Find the highest P-state of any present cluster
  always_comb begin
    logic [NPSTATE-1:0] used;
    for (int q = 0; q < NPSTATE; q++) begin
      logic [NCLUSTER-1:0] at_level;
      for (int k = 0; k < NCLUSTER; k++) begin
        at_level[k] = present[k] && (pstate_r[k] == pstate_t'(q));
      end
      used[q] = |at_level;
    end
    top_pstate = highest_pstate(used);
  end

  assign lower = (round_r != LAST_ROUND) && (rail_total > effective_r) && (top_pstate != '0);

  // Pick each rail's cluster for this stage in pointer order
  always_comb begin
    for (int g = 0; g < NRAIL; g++) begin
      logic [1:0] first;
      logic [1:0] slot;
      first = (run_ptr_r[PTR_W-1:2] == slot_t'(g)) ? run_ptr_r[1:0] : 2'd0;
      slot  = first + stage_r;
      for (int i = 0; i < PER_RAIL; i++) begin
        stage_pick[g*PER_RAIL+i] = (slot == slot_t'(i));
      end
    end
    for (int k = 0; k < NCLUSTER; k++) begin
      stage_eligible[k] = stage_pick[k] && present[k] && (stage_pstate_r[k] != pstate_t'(NPSTATE - 1));
      stage_trial[k] = stage_eligible[k] ? stage_pstate_r[k] + 1'b1 : stage_pstate_r[k];
    end
  end

  // Hold every cluster of a rail to its ceiling when the trial raises the rail
  always_comb begin
    for (int g = 0; g < NRAIL; g++) begin
      logic [PER_RAIL-1:0] raise;
      logic [PER_RAIL-1:0] fits;
      for (int i = 0; i < PER_RAIL; i++) begin
        int k;
        k = g * PER_RAIL + i;
        raise[i] = stage_eligible[k];
        for (int j = 0; j < PER_RAIL; j++) begin
          if (present[g*PER_RAIL+j] && stage_pstate_r[g*PER_RAIL+j] > stage_pstate_r[k]) begin
            raise[i] = 1'b0;
          end
        end
        fits[i] = !present[k] || (rail_price[k] <= domain_price_t'(ceil_eff[k]));
      end
      rail_raise[g] = |raise;
      rail_fits[g]  = &fits;
    end
  end

  // Feed the rail pricing from the phase in progress
  always_comb begin
    if (phase_r == PH_STAGE) begin
      price_pstate = stage_trial;
    end else if (check) begin
      price_pstate = check_pstate;
    end else begin
      price_pstate = pstate_r;
    end
  end

  // Give each rail the voltage terms of its level
  assign vsq_levels = vsq_levels_t'({i_gb_vsq, i_cfg.vsq});

  always_comb begin
    for (int g = 0; g < NRAIL; g++) begin
      rail_vsq[g] = '0;
      for (int level = 0; level < GB_LEVELS; level++) begin
        rail_vsq[g] = rail_vsq[g] |
            (vsq_levels[level] & vsq_row_t'({$bits(vsq_row_t) {gb_level_sel_r[g][level]}}));
      end
    end
  end

  lat_alloc_rail_price u_rail_price (
      .i_clk   (i_clk),
      .i_pstate(price_pstate),
      .i_count (count_r),
      .i_pcoef (i_cfg.pcoef),
      .i_vsq   (rail_vsq),
      .o_price (rail_price),
      .o_cost  (rail_cost),
      .o_total (rail_total)
  );

  // Take the row quantizations, lower until the rail-priced total fits, then stage the increments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_sum_r    <= '0;
      floor_limit_r  <= 1'b0;
      effective_r    <= '0;
      total_r        <= '0;
      pstate_r       <= '0;
      stage_pstate_r <= '0;
      stage_cost_r   <= '0;
      cand_r         <= '0;
      inc_r          <= '0;
    end else begin
      if (phase_r == PH_LEVEL && level_done) begin
        floor_sum_r   <= floor_sum_nxt;
        floor_limit_r <= floor_limit_nxt;
        effective_r   <= floor_limit_nxt ? floor_sum_nxt : alloc_sum_t'(budget_r);
      end

      for (int r = 0; r < BEATS; r++) begin
        if (quant_fire && quant_row == row_t'(r)) begin
          pstate_r[r*QUANT_LANES+:QUANT_LANES] <= quant_pstate;
        end
      end

      if (phase_r == PH_LOWER && cnt_r == TOTAL_READY) begin
        if (lower) begin
          for (int k = 0; k < NCLUSTER; k++) begin
            if (present[k] && pstate_r[k] == top_pstate) begin
              pstate_r[k] <= pstate_r[k] - 1'b1;
            end
          end
        end
        if (round_r == LAST_ROUND) begin
          total_r        <= rail_total;
          stage_pstate_r <= pstate_r;
          stage_cost_r   <= rail_cost;
          cand_r         <= '0;
          inc_r          <= '0;
        end
      end

      // A trial that raises the rail voltage also needs every sibling within its ceiling
      if (phase_r == PH_STAGE && cnt_r == COST_READY) begin
        for (int k = 0; k < NCLUSTER; k++) begin
          if (stage_eligible[k] && rail_price[k] <= domain_price_t'(ceil_eff[k])) begin
            if (!rail_raise[k/PER_RAIL] || rail_fits[k/PER_RAIL]) begin
              cand_r[k] <= 1'b1;
              stage_pstate_r[k] <= stage_trial[k];
              stage_cost_r[k/PER_RAIL] <= rail_cost[k/PER_RAIL];
              inc_r[k] <= (rail_cost[k/PER_RAIL] > stage_cost_r[k/PER_RAIL])
                  ? rail_cost[k/PER_RAIL] - stage_cost_r[k/PER_RAIL] : '0;
            end
          end
        end
      end
    end
  end

  // Promote, check and publish
  lat_alloc_publish #(
      .N              (NCLUSTER),
      .LANES          (4),
      .INC_W          (RAIL_COST_W),
      .CHECK_READY    (int'(TOTAL_READY)),
      .HANDOVER_CYCLES(HANDOVER_CYCLES)
  ) u_publish (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_epoch_start  (i_epoch_start),
      .i_grant_valid  (i_grant_valid),
      .i_start        (start),
      .i_handover     (handover),
      .i_ptr          (run_ptr_r),
      .o_idle         (run_idle),
      .i_present      (present),
      .i_pstate       (pstate_r),
      .i_cand         (cand_r),
      .i_inc          (inc_r),
      .i_effective    (effective_r),
      .i_total        (total_r),
      .i_floor_sum    (floor_sum_r),
      .i_floor_limit  (floor_limit_r),
      .i_manual       (i_cfg.manual),
      .i_manual_target(i_cfg.manual_target),
      .o_check        (check),
      .o_check_pstate (check_pstate),
      .i_check_total  (rail_total),
      .o_valid        (o_valid),
      .o_target       (o_target),
      .o_floor_sum    (o_floor_sum),
      .o_floor_limit  (o_floor_limit)
  );

  // Assertions
`ifndef SYNTHESIS
  a_front_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> phase_r == PH_IDLE);

  a_tables_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptab_done |-> phase_r == PH_LEVEL);

  a_count_held_outside_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != PH_QUANT && phase_r != PH_LOWER && phase_r != PH_STAGE |-> cnt_r == '0);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cnt_r <= ((phase_r == PH_LOWER) ? TOTAL_READY : COST_READY));

  a_level_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_done |-> phase_r == PH_LEVEL);

  a_quant_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quant_fire |-> cnt_r <= LAST_BEAT && int'(quant_row) < BEATS);

  a_levels_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !start |=> $stable(gb_level_r));

  for (genvar g = 0; g < NRAIL; g++) begin : g_level_check
    a_level_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        gb_level_sel_r[g] == gb_onehot_t'(1'b1) << gb_level_r[g]);
  end

  for (genvar g = 0; g < NRAIL; g++) begin : g_rail_check
    a_one_trial_per_rail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_STAGE |-> $onehot0(
        stage_eligible[g*PER_RAIL+:PER_RAIL]
    ));
  end

  // Phase table of the specification, last cycle of each phase counted from the start
  // These repeat the specified figures instead of the pipeline counts above, so that a phase
  // that ends early and one that runs as much longer both fail.
  localparam int SPEC_TABLE_END = 67;
  localparam int SPEC_QUANT_END = LEVEL_CYCLES + 4;
  localparam int SPEC_LOWER_END = SPEC_QUANT_END + 96;
  localparam int SPEC_WALK_END = SPEC_LOWER_END + 20;
  localparam int SPEC_PROMOTE_END = SPEC_WALK_END + 1 + 7;
  localparam int SPEC_CHECK_END = SPEC_PROMOTE_END + 6;

  // Count the cycles since the start, held at the publish cycle until the next start
  int run_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_cycle_r <= 0;
    end else if (start) begin
      run_cycle_r <= 1;
    end else if (run_cycle_r != 0 && run_cycle_r < ALLOC_LATENCY) begin
      run_cycle_r <= run_cycle_r + 1;
    end
  end

  // Test a cycle against the first and last cycle of a phase
  function automatic logic run_within(int cycle, int first, int last);
    return cycle >= first && cycle <= last;
  endfunction

  a_table_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptab_done == (run_cycle_r == SPEC_TABLE_END));

  a_level_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_done == (run_cycle_r == LEVEL_CYCLES));

  a_level_phase_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r == PH_LEVEL) == run_within(run_cycle_r, 1, LEVEL_CYCLES));

  a_quant_phase_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r == PH_QUANT) == run_within(run_cycle_r, LEVEL_CYCLES + 1, SPEC_QUANT_END));

  a_lower_phase_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r == PH_LOWER) == run_within(run_cycle_r, SPEC_QUANT_END + 1, SPEC_LOWER_END));

  a_walk_phase_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r == PH_STAGE) == run_within(run_cycle_r, SPEC_LOWER_END + 1, SPEC_WALK_END));

  // Start the lowering at round 0 and the walks at the first cluster
  a_lower_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_cycle_r == SPEC_QUANT_END + 1 |-> cnt_r == '0 && round_r == '0);

  a_walk_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_cycle_r == SPEC_LOWER_END + 1 |-> cnt_r == '0 && stage_r == '0);

  a_handover_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handover == (run_cycle_r == SPEC_WALK_END));

  a_check_phase_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check == run_within(run_cycle_r, SPEC_PROMOTE_END + 1, SPEC_CHECK_END));
`endif

endmodule
