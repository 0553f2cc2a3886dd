// Budget allocator, per-core regulator build
module lat_alloc_ivr
  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_alloc_pkg::*;
#(
    parameter int QUANT_LANES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Active tables
    input alloc_cfg_t  i_cfg,
    input gb_vsq_tab_t i_gb_vsq,

    // Decided and acknowledged guardband levels per voltage domain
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

  localparam int PTR_W = $clog2(NCORE);
  localparam int BEATS = NCORE / QUANT_LANES;
  localparam int ROW_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int GROUP = 4;
  localparam int GROUPS = (QUANT_LANES + GROUP - 1) / GROUP;
  localparam int CNT_W = $clog2(BEATS + 1);
  localparam int DOMAINS_PER_V = NA / NV;
  localparam int GB_LEVEL_W = $bits(gb_level_t);

  // Each level takes its own pass over the rows, and every lane acts only on the domains at the
  // pass level. A pass quantizes a row a beat and prices it a beat later, so it takes one slot more
  // than its rows. The sums then drain over lane groups, the row and the beats.
  localparam int PASS_SLOTS = BEATS + 1;
  localparam int DRAIN_CYCLES = 4;
  localparam int QUANT_CYCLES = GB_LEVELS * PASS_SLOTS + DRAIN_CYCLES;
  localparam int CHECK_BEATS_ALL = GB_LEVELS * BEATS;
  localparam int SUM_READY = CHECK_BEATS_ALL + 3;

  // Specified cycles from the start to the level search's done and to the hand-over
  localparam int LEVEL_CYCLES = 232;
  localparam int HANDOVER_CYCLES = LEVEL_CYCLES + QUANT_CYCLES;

  // Promotion length of the publish stage, and the margin the publish flop needs after the check
  localparam int PROMOTE_CYCLES = 8;
  localparam int RUN_CYCLES = HANDOVER_CYCLES + 1 + PROMOTE_CYCLES + SUM_READY + 1;

  // First and last cycle of the publish stage's check phase, counted from the hand-over
  localparam int CHECK_FIRST = PROMOTE_CYCLES + 2;
  localparam int CHECK_LAST = CHECK_FIRST + SUM_READY;
  localparam int WINDOW_W = $clog2(CHECK_LAST + 1);
  localparam logic [WINDOW_W-1:0] WINDOW_FIRST = WINDOW_W'(CHECK_FIRST);
  localparam logic [WINDOW_W-1:0] WINDOW_LAST = WINDOW_W'(CHECK_LAST);

  localparam pstate_t TOP_PSTATE = pstate_t'(NPSTATE - 1);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROW_W+GB_LEVEL_W:0] beat_t;
  typedef logic [CNT_W-1:0] cnt_t;

  localparam beat_t CHECK_BEATS = beat_t'(CHECK_BEATS_ALL);
  localparam cnt_t QUANT_BEATS = cnt_t'(BEATS);
  localparam cnt_t DRAIN_END = cnt_t'(DRAIN_CYCLES - 1);
  localparam gb_level_t LAST_PASS = gb_level_t'(GB_LEVELS - 1);

  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_LEVEL = 2'd1,
    PH_QUANT = 2'd2,
    PH_DRAIN = 2'd3
  } phase_e;

  if (NA != NCORE) begin : g_bad_build
    $error("lat_alloc_ivr needs one allocation domain per core");
  end

  if (QUANT_LANES < 1 || QUANT_LANES > GROUP * GROUP || NCORE % QUANT_LANES != 0) begin : g_bad_lanes
    $error("lat_alloc_ivr needs QUANT_LANES from 1 to 16 dividing %0d", NCORE);
  end

  if (RUN_CYCLES > ALLOC_LATENCY - 2) begin : g_bad_run_length
    $error("lat_alloc_ivr phases end %0d cycles after the start, past the publish", RUN_CYCLES);
  end

  if (NA % NV != 0 || BEATS < 3) begin : g_bad_domains
    $error("lat_alloc_ivr needs whole domains per regulator and three beats per pass");
  end

  // Run control
  phase_e                                       phase_r;
  cnt_t                                         cnt_r;
  gb_level_t                                    pass_r;
  gb_level_t     [         NA-1:0]              gb_level_r;
  mw_t                                          budget_r;
  logic          [      NCORE-1:0]              present_r;
  logic                                         start;
  logic                                         handover;
  logic                                         handover_r;
  logic                                         run_idle;
  logic          [      PTR_W-1:0]              ptr_r;
  logic          [      PTR_W-1:0]              run_ptr_r;

  // Results
  alloc_sum_t                                   floor_sum_r;
  logic                                         floor_limit_r;
  alloc_sum_t                                   effective_r;
  alloc_sum_t                                   total_r;
  pstate_t       [      NCORE-1:0]              pstate_r;
  logic          [      NCORE-1:0]              cand_r;
  domain_price_t [      NCORE-1:0]              inc_r;

  // Submodule results
  logic                                         level_done;
  logic          [      NCORE-1:0][       15:0] alloc;
  alloc_sum_t                                   level_floor_sum;
  logic                                         ptab_done;
  logic                                         ptab_rotate_r;
  gb_level_t     [  GB_LEVELS-1:0]              ptab_level;
  price_t        [    NPSTATE-1:0]              row_price;
  /* verilator lint_off UNUSEDSIGNAL */
  price_t        [  GB_LEVELS-1:0][NPSTATE-1:0] ptab_rows;
  /* verilator lint_on UNUSEDSIGNAL */
  gb_level_t                                    row_gb_level;
  domain_price_t [            0:0][NPSTATE-1:0] own_price;
  logic                                         check;
  logic          [   WINDOW_W-1:0]              window_r;
  logic                                         publish_check;
  pstate_t       [      NCORE-1:0]              check_pstate;
  logic                                         floor_limit_nxt;

  // Quantizer lanes
  logic                                         quant_fire;
  row_t                                         quant_row;
  logic          [QUANT_LANES-1:0][       15:0] quant_alloc;
  logic          [QUANT_LANES-1:0]              quant_present;
  logic          [QUANT_LANES-1:0]              quant_match;
  pstate_t       [QUANT_LANES-1:0]              quant_pstate;

  // Pricing lanes
  logic                                         price_fire;
  logic                                         price_fire_quant;
  logic                                         price_first;
  row_t                                         price_row;
  beat_t                                        check_beat_r;
  pstate_t       [QUANT_LANES-1:0]              lane_pstate;
  logic          [QUANT_LANES-1:0]              lane_present;
  logic          [QUANT_LANES-1:0]              lane_match;
  logic          [QUANT_LANES-1:0]              lane_cand;
  domain_price_t [QUANT_LANES-1:0]              lane_inc;
  domain_price_t [QUANT_LANES-1:0]              lane_price;

  // Price sum over lanes and beats
  domain_price_t [QUANT_LANES-1:0]              price_r;
  logic                                         price_valid_r;
  logic                                         price_first_r;
  alloc_sum_t    [     GROUPS-1:0]              group_r;
  logic                                         group_valid_r;
  logic                                         group_first_r;
  alloc_sum_t                                   row_sum_r;
  logic                                         row_valid_r;
  logic                                         row_first_r;
  alloc_sum_t                                   acc_r;

  assign start = i_grant_valid && run_idle;

  // Sequence the front phases up to the hand-over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PH_IDLE;
      cnt_r     <= '0;
      pass_r    <= '0;
      ptr_r     <= '0;
      run_ptr_r <= '0;
      budget_r  <= '0;
      present_r <= '0;
    end else begin
      case (phase_r)
        PH_IDLE: begin
          if (start) begin
            phase_r   <= PH_LEVEL;
            ptr_r     <= ptr_r + 1'b1;
            run_ptr_r <= ptr_r;
            budget_r  <= i_grant_mw;
            present_r <= ~i_core_pg;
          end
        end
        PH_LEVEL: begin
          if (level_done) begin
            phase_r <= PH_QUANT;
            cnt_r   <= '0;
            pass_r  <= '0;
          end
        end
        PH_QUANT: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == QUANT_BEATS) begin
            cnt_r  <= '0;
            pass_r <= pass_r + 1'b1;
            if (pass_r == LAST_PASS) begin
              phase_r <= PH_DRAIN;
            end
          end
        end
        PH_DRAIN: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == DRAIN_END) begin
            phase_r <= PH_IDLE;
            cnt_r   <= '0;
          end
        end
        default: phase_r <= PH_IDLE;
      endcase
    end
  end

  // Flag the hand-over from a flop, because the count behind it fans out to every lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handover_r <= 1'b0;
    end else begin
      handover_r <= (phase_r == PH_DRAIN) && (cnt_r == DRAIN_END - 1'b1);
    end
  end

  assign handover = handover_r;

  // Follow the check phase of the publish stage
  // The phase has a fixed length after the hand-over, so the front times it with its own counter
  // instead of taking the publish stage's flag. That flag arrives late across the partition edge
  // and would otherwise select the row and P-state of every pricing lane ahead of the candidate
  // and increment flops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
    end else if (handover) begin
      window_r <= WINDOW_W'(1);
    end else if (window_r == WINDOW_LAST) begin
      window_r <= '0;
    end else if (window_r != '0) begin
      window_r <= window_r + 1'b1;
    end
  end

  assign check = (window_r >= WINDOW_FIRST);

  // Price each domain at the higher of its decided and acknowledged levels, taken at the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gb_level_r <= '0;
    end else if (start) begin
      for (int k = 0; k < NA; k++) begin
        gb_level_t decided;
        gb_level_t acked;
        decided = i_gb_level[k/DOMAINS_PER_V];
        acked   = i_ack_level[k/DOMAINS_PER_V];
        gb_level_r[k] <= (acked > decided) ? acked : decided;
      end
    end
  end

  // Search the water level
  lat_alloc_level #(
      .N           (NCORE),
      .CYCLE_BUDGET(LEVEL_CYCLES)
  ) u_level (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (start),
      .i_budget   (budget_r),
      .i_present  (present_r),
      .i_weight   (i_cfg.weight),
      .i_floor    (i_cfg.floor_mw),
      .i_ceil     (i_cfg.ceil_mw),
      .o_done     (level_done),
      .o_alloc    (alloc),
      .o_floor_sum(level_floor_sum)
  );

  // Price the P-states at every level, one row per level in level order
  always_comb begin
    for (int r = 0; r < GB_LEVELS; r++) begin
      ptab_level[r] = gb_level_t'(r);
    end
  end

  lat_alloc_ptab u_ptab (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (start),
      .i_pcoef    (i_cfg.pcoef),
      .i_vsq      (i_cfg.vsq),
      .i_gb_vsq   (i_gb_vsq),
      .i_row_level(ptab_level),
      .i_rotate   (ptab_rotate_r),
      .o_done     (ptab_done),
      .o_price    (ptab_rows)
  );

  // Step the table to the next level after the last row of every pass
  // The table registers the request, and the request leaves a flop, so it is set two cycles
  // ahead. The quantization passes and the check passes both visit the levels in order, so the
  // table is back at level 0 when each of them ends.
  assign row_gb_level = check ? gb_level_t'(check_beat_r >> ROW_W) : pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptab_rotate_r <= 1'b0;
    end else begin
      ptab_rotate_r <= ((phase_r == PH_QUANT) && (cnt_r == QUANT_BEATS - cnt_t'(2)))
          || (check && check_beat_r < CHECK_BEATS && row_t'(check_beat_r) == row_t'(BEATS - 3));
    end
  end

  // Read the front row only, which the steps keep at the pass level
  assign row_price = ptab_rows[0];

  always_comb begin
    for (int q = 0; q < NPSTATE; q++) begin
      own_price[0][q] = domain_price_t'(row_price[q]);
    end
  end

  assign floor_limit_nxt = (level_floor_sum > alloc_sum_t'(budget_r));

  // Read one row of allocations a beat
  assign quant_fire = (phase_r == PH_QUANT) && (cnt_r < QUANT_BEATS);
  assign quant_row = row_t'(cnt_r);

  always_comb begin
    for (int i = 0; i < QUANT_LANES; i++) begin
      quant_alloc[i]   = alloc[int'(quant_row)*QUANT_LANES+i];
      quant_present[i] = present_r[int'(quant_row)*QUANT_LANES+i];
      quant_match[i]   = (gb_level_r[int'(quant_row)*QUANT_LANES+i] == pass_r);
    end
  end

  // Quantize each lane at its own voltage and level
  for (genvar i = 0; i < QUANT_LANES; i++) begin : g_lane
    lat_alloc_quant #(
        .NMAX(1)
    ) u_quant (
        .i_alloc (quant_alloc[i]),
        .i_count (quant_present[i]),
        .i_price (own_price),
        .o_pstate(quant_pstate[i])
    );
  end

  // Count the beats of the check pricing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !check) begin
      check_beat_r <= '0;
    end else if (check_beat_r != CHECK_BEATS) begin
      check_beat_r <= check_beat_r + 1'b1;
    end
  end

  // Price the row quantized a beat earlier, or a row of the promoted targets
  assign price_fire_quant = (phase_r == PH_QUANT) && (cnt_r != '0);
  assign price_fire = price_fire_quant || (check && check_beat_r < CHECK_BEATS);
  assign price_row = check ? row_t'(check_beat_r) : row_t'(cnt_r - 1'b1);

  always_comb begin
    for (int i = 0; i < QUANT_LANES; i++) begin
      int k;
      logic [15:0] ceil_eff;
      domain_price_t price_now;
      domain_price_t price_up;
      k = int'(price_row) * QUANT_LANES + i;
      lane_pstate[i] = check ? check_pstate[k] : pstate_r[k];
      lane_present[i] = present_r[k];
      lane_match[i] = (gb_level_r[k] == row_gb_level);
      ceil_eff = (i_cfg.ceil_mw[k] < i_cfg.floor_mw[k]) ? i_cfg.floor_mw[k] : i_cfg.ceil_mw[k];
      price_now = own_price[0][lane_pstate[i]];
      price_up = own_price[0][lane_pstate[i]+1'b1];
      lane_cand[i] = lane_present[i] && (lane_pstate[i] != TOP_PSTATE)
          && (price_up <= domain_price_t'(ceil_eff));
      lane_inc[i] = (price_up > price_now) ? price_up - price_now : '0;
      lane_price[i] = (lane_present[i] && lane_match[i]) ? price_now : '0;
    end
  end

  // Sum the lane prices by groups, by row, then over the beats
  // The sum restarts only at the first row of the first level pass, because each pass adds the
  // domains of its own level to the same total.
  assign price_first = check ? (check_beat_r == '0) : (pass_r == '0 && cnt_r == cnt_t'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      price_valid_r <= 1'b0;
      price_first_r <= 1'b0;
      group_valid_r <= 1'b0;
      group_first_r <= 1'b0;
      row_valid_r   <= 1'b0;
      row_first_r   <= 1'b0;
    end else begin
      price_valid_r <= price_fire;
      price_first_r <= price_fire && price_first;
      group_valid_r <= price_valid_r;
      group_first_r <= price_first_r;
      row_valid_r   <= group_valid_r;
      row_first_r   <= group_first_r;
    end
  end

  // Lane prices and sums have no reset, because each stage loads only under its fire or valid
  // term, both from reset state.
  always_ff @(posedge i_clk) begin
    if (price_fire) begin
      price_r <= lane_price;
    end
    if (price_valid_r) begin
      for (int g = 0; g < GROUPS; g++) begin
        alloc_sum_t acc;
        acc = '0;
        for (int i = g * GROUP; i < (g + 1) * GROUP && i < QUANT_LANES; i++) begin
          acc = acc + alloc_sum_t'(price_r[i]);
        end
        group_r[g] <= acc;
      end
    end
    if (group_valid_r) begin
      alloc_sum_t acc;
      acc = '0;
      for (int g = 0; g < GROUPS; g++) begin
        acc = acc + group_r[g];
      end
      row_sum_r <= acc;
    end
  end

  // Reset the accumulator although the first row of each pricing clears it, because the
  // synthesized adder can carry an unknown power-up value past the first-row select in a
  // gate-level simulation from X.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else if (row_valid_r) begin
      acc_r <= (row_first_r ? '0 : acc_r) + row_sum_r;
    end
  end

  // Write the P-states, candidates and increments one row a beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_sum_r   <= '0;
      floor_limit_r <= 1'b0;
      effective_r   <= '0;
      total_r       <= '0;
      pstate_r      <= '0;
      cand_r        <= '0;
      inc_r         <= '0;
    end else begin
      if (phase_r == PH_LEVEL && level_done) begin
        floor_sum_r   <= level_floor_sum;
        floor_limit_r <= floor_limit_nxt;
        effective_r   <= floor_limit_nxt ? level_floor_sum : alloc_sum_t'(budget_r);
      end
      for (int r = 0; r < BEATS; r++) begin
        for (int i = 0; i < QUANT_LANES; i++) begin
          if (quant_fire && quant_row == row_t'(r) && quant_match[i]) begin
            pstate_r[r*QUANT_LANES+i] <= quant_pstate[i];
          end
          if (price_fire_quant && price_row == row_t'(r) && lane_match[i]) begin
            cand_r[r*QUANT_LANES+i] <= lane_cand[i];
            inc_r[r*QUANT_LANES+i]  <= lane_inc[i];
          end
        end
      end
      if (handover) begin
        total_r <= acc_r;
      end
    end
  end

  // Promote, check and publish
  lat_alloc_publish #(
      .N              (NCORE),
      .LANES          (16),
      .INC_W          (DOMAIN_PRICE_W),
      .CHECK_READY    (SUM_READY),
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
      .i_present      (present_r),
      .i_pstate       (pstate_r),
      .i_cand         (cand_r),
      .i_inc          (inc_r),
      .i_effective    (effective_r),
      .i_total        (total_r),
      .i_floor_sum    (floor_sum_r),
      .i_floor_limit  (floor_limit_r),
      .i_manual       (i_cfg.manual),
      .i_manual_target(i_cfg.manual_target),
      .o_check        (publish_check),
      .o_check_pstate (check_pstate),
      .i_check_total  (acc_r),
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

  a_count_held_outside_quant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != PH_QUANT && phase_r != PH_DRAIN |-> cnt_r == '0);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cnt_r <= ((phase_r == PH_DRAIN) ? DRAIN_END : QUANT_BEATS));

  a_pass_held_outside_quant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_LEVEL |-> pass_r == '0);

  a_levels_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !start |=> $stable(gb_level_r));

  a_level_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_done |-> phase_r == PH_LEVEL);

  a_quant_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quant_fire |-> int'(quant_row) < BEATS);

  a_check_outside_quant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(check && price_fire_quant));

  a_check_follows_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check == publish_check);

  a_check_beat_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_beat_r <= CHECK_BEATS);

  // The publish samples the check total SUM_READY cycles into its check phase
  a_check_last_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check && check_beat_r == '0 |-> ##(SUM_READY - 1) row_valid_r ##1 check && !row_valid_r);

  // Track the domains written in the passes of each run, and expect each exactly once
  logic [NA-1:0] quant_written_r;
  logic [NA-1:0] price_written_r;
  logic [QUANT_LANES-1:0] quant_row_written;
  logic [QUANT_LANES-1:0] price_row_written;

  assign quant_row_written = quant_written_r[int'(quant_row)*QUANT_LANES+:QUANT_LANES];
  assign price_row_written = price_written_r[int'(price_row)*QUANT_LANES+:QUANT_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      quant_written_r <= '0;
      price_written_r <= '0;
    end else begin
      for (int i = 0; i < QUANT_LANES; i++) begin
        if (quant_fire && quant_match[i]) begin
          quant_written_r[int'(quant_row)*QUANT_LANES+i] <= 1'b1;
        end
        if (price_fire_quant && lane_match[i]) begin
          price_written_r[int'(price_row)*QUANT_LANES+i] <= 1'b1;
        end
      end
    end
  end

  a_quant_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quant_fire |-> (quant_row_written & quant_match) == '0);

  a_price_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      price_fire_quant |-> (price_row_written & lane_match) == '0);

  a_every_domain_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handover |-> quant_written_r == '1 && price_written_r == '1);

  // Phase table of the specification, last cycle of each phase counted from the start
  // These repeat the specified figures instead of the pipeline counts above, so that a phase
  // that ends early and one that runs as much longer both fail.
  localparam int SPEC_TABLE_END = 67;
  localparam int SPEC_QUANT_END = LEVEL_CYCLES + 40;
  localparam int SPEC_PROMOTE_END = SPEC_QUANT_END + 1 + 8;
  localparam int SPEC_CHECK_END = SPEC_PROMOTE_END + 36;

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

  logic quant_phase;
  assign quant_phase = (phase_r == PH_QUANT) || (phase_r == PH_DRAIN);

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
      quant_phase == run_within(run_cycle_r, LEVEL_CYCLES + 1, SPEC_QUANT_END));

  a_handover_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handover == (run_cycle_r == SPEC_QUANT_END));

  a_check_phase_at_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check == run_within(run_cycle_r, SPEC_PROMOTE_END + 1, SPEC_CHECK_END));
`endif

endmodule
