// Telemetry tree unit testbench
`include "lat_unit_tb.svh"

module tb_tlm_tree;

  import lat_pkg::*;

  // Schedule of the specification, kept apart from the package on purpose
  localparam int SLOT_FIRST = 16;
  localparam int SLOTS = 256;
  localparam int SLOT_END = SLOT_FIRST + SLOTS - 1;
  localparam int BEATS = 4;
  localparam int LATENCY = 6;
  localparam int EPOCH = 1024;
  localparam int HIST = 8;
  localparam int CLUSTERS = 16;

  // Inputs of one cycle as the model sees them
  typedef struct {
    bit                     known;
    logic                   rst_n;
    epoch_cycle_t           epoch_cycle;
    logic [NCORE-1:0]       valid;
    logic [NCORE-1:0][31:0] data;
    logic [NCORE-1:0]       pg;
  } record_t;

  // Beat held in a tree register, in the field order of the tree's nodes
  typedef struct packed {
    logic        live;
    logic        absent;
    logic [31:0] data;
  } node_t;

  typedef node_t [CLUSTERS-1:0] level_t;

  // Orders of a test plan, run one tick at a time
  typedef enum int {
    HOLD_RESET,
    RUN,
    RUN_TO,
    NOTE
  } action_t;

  typedef struct {
    action_t action;
    int      count;
    string   note;
  } order_t;

  logic                           clk;
  logic                           rst_n;
  epoch_cycle_t                   epoch_cycle;
  logic         [NCORE-1:0]       tlm_valid;
  logic         [NCORE-1:0][31:0] tlm_data_bus;
  logic         [NCORE-1:0]       core_pg;
  tlm_beat_t                      beat;
  logic         [NCORE-1:0]       missing;
  logic         [NCORE-1:0]       oos;
  longint                         cycle;

  lat_unit_clock #(.HALF_PERIOD_PS(5)) u_clock (.o_clk(clk));

  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(5000000),
      .o_cycle(cycle)
  );

  lat_tlm_tree u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_epoch_cycle(epoch_cycle),
      .i_tlm_valid  (tlm_valid),
      .i_tlm_data   (tlm_data_bus),
      .i_core_pg    (core_pg),
      .o_beat       (beat),
      .o_missing    (missing),
      .o_oos        (oos)
  );

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // Tree registers, read by hierarchical name because no port shows them
  level_t seen_level[LATENCY];

  always_comb begin
    for (int level = 0; level < LATENCY; level++) seen_level[level] = '0;
    seen_level[0] = u_dut.s1a_r;
    seen_level[1] = u_dut.s1b_r;
    seen_level[2][NGROUP-1:0] = u_dut.s2a_r;
    seen_level[3][NGROUP-1:0] = u_dut.s2b_r;
    seen_level[4][0] = u_dut.root_a_r;
    seen_level[5][0] = u_dut.root_b_r;
  end

  // Model state
  record_t         hist          [HIST];
  longint          tick;
  bit              tally_open;
  longint          due_tick      [SLOTS];
  logic   [31:0]   due_data      [SLOTS];
  logic            due_absent    [SLOTS];
  int              got_count     [SLOTS];
  logic   [31:0]   got_data      [SLOTS];
  logic            got_absent    [SLOTS];
  int              last_slot;
  longint          reset_ticks   [$];

  // Stimulus state
  string           test;
  int              seed;
  int              epochs;
  int              epoch_index;
  int              pg_mode       [NCORE];
  int              own_pct       [NCORE];
  int              other_permille[NCORE];
  logic            pg_state      [NCORE];
  order_t          plan          [$];

  // Stimulus of each epoch and the plan of the test, each from its own keyed stream
  lat_unit_pkg::keyed_stream stimulus = new();
  lat_unit_pkg::keyed_stream planner = new();

  // Results
  int              errors;
  int              port_errors;
  int              level_errors  [LATENCY];
  int              closed_epochs;
  int              full_epochs;
  int              beats_seen;
  int              absent_seen;
  int              ignored_valid;
  int              missing_seen;
  int              oos_seen;
  int              oos_gated;
  int              oos_outside;
  int              multi_oos;
  int              lost_beats;
  int              resets;
  int              trials;
  int              level_checks;
  int              level_beats   [LATENCY];

  task automatic error(string what);
    errors++;
    if (errors <= 20) $display("ERROR [tick %0d epoch cycle %0d] %s", tick, epoch_cycle, what);
  endtask

  function automatic bit in_window(int e);
    return e >= SLOT_FIRST && e <= SLOT_END;
  endfunction

  function automatic int owner_of(int e);
    return in_window(e) ? (e - SLOT_FIRST) / BEATS : -1;
  endfunction

  // Epoch cycle of the next tick, as the timebase restarts with the tree
  function automatic epoch_cycle_t next_epoch_cycle();
    if (!hist[0].known) return epoch_cycle + 1'b1;
    return hist[0].rst_n ? hist[0].epoch_cycle + 1'b1 : '0;
  endfunction

  // Beat held in register level 0 to 5 in this tick, formed level + 1 ticks back
  // A reset in any tick from the slot cycle on clears it on its way.
  function automatic void expected_node(int level, output node_t node, output int slot,
                                        output bit sure);
    record_t r;
    int c;
    node = '0;
    slot = -1;
    sure = 1'b1;
    for (int k = 0; k <= level; k++) begin
      if (hist[k].known && !hist[k].rst_n) return;
    end
    r = hist[level];
    if (!r.known) begin
      sure = 1'b0;
      return;
    end
    if (!in_window(int'(r.epoch_cycle))) return;
    slot = int'(r.epoch_cycle) - SLOT_FIRST;
    c = slot / BEATS;
    node.live = 1'b1;
    node.absent = r.pg[c];
    node.data = (!r.pg[c] && r.valid[c]) ? r.data[c] : '0;
  endfunction

  function automatic string level_name(int level);
    case (level)
      0: return "s1a_r";
      1: return "s1b_r";
      2: return "s2a_r";
      3: return "s2b_r";
      4: return "root_a_r";
      default: return "root_b_r";
    endcase
  endfunction

  // Check every register level of the tree against the routing of the specification
  // The slot's cluster (slot / 16) holds it in stage 1, its group (slot / 64) in stage 2, and
  // every other node of a level holds zeros.
  task automatic check_levels();
    node_t  node;
    level_t want;
    int     slot;
    int     nodes;
    int     shift;
    bit     sure;

    for (int level = 0; level < LATENCY; level++) begin
      expected_node(level, node, slot, sure);
      if (!sure) continue;
      nodes = level < 2 ? CLUSTERS : level < 4 ? NGROUP : 1;
      shift = level < 2 ? 4 : level < 4 ? 6 : 8;
      want = '0;
      if (slot >= 0) begin
        want[slot>>shift] = node;
        level_beats[level]++;
      end
      level_checks++;
      if (seen_level[level] === want) continue;
      for (int k = 0; k < nodes; k++) begin
        if (seen_level[level][k] !== want[k]) begin
          level_errors[level]++;
          error($sformatf(
                "%s[%0d] live %0b absent %0b data %08h, expected live %0b absent %0b data %08h",
                level_name(level),
                k,
                seen_level[level][k].live,
                seen_level[level][k].absent,
                seen_level[level][k].data,
                want[k].live,
                want[k].absent,
                want[k].data
                ));
        end
      end
    end
  endtask

  // Compare every output of this tick with the model
  task automatic check_outputs();
    tlm_beat_t        want;
    node_t            node;
    int               slot;
    bit               sure;
    record_t          r;
    int               owner;
    logic [NCORE-1:0] want_missing;
    logic [NCORE-1:0] want_oos;

    // Root beat, from the slot cycle six ticks back
    expected_node(LATENCY - 1, node, slot, sure);
    want = '0;
    if (node.live) begin
      want.valid = 1'b1;
      want.slot = 8'(slot);
      want.absent = node.absent;
      want.data = node.data;
    end
    if (sure && beat !== want)
      error($sformatf(
            "root valid %0b slot %0d absent %0b data %08h, expected valid %0b slot %0d absent %0b data %08h",
            beat.valid,
            beat.slot,
            beat.absent,
            beat.data,
            want.valid,
            want.slot,
            want.absent,
            want.data
            ));

    // Error pulses, from the inputs of the tick before
    r = hist[0];
    if (r.known) begin
      want_missing = '0;
      want_oos = '0;
      if (r.rst_n) begin
        owner = owner_of(int'(r.epoch_cycle));
        want_oos = r.valid;
        if (owner >= 0) begin
          want_missing[owner] = !r.pg[owner] && !r.valid[owner];
          want_oos[owner] = 1'b0;
        end
      end
      if (missing !== want_missing)
        error($sformatf("missing %016h, expected %016h", missing, want_missing));
      if (oos !== want_oos) error($sformatf("out-of-slot %016h, expected %016h", oos, want_oos));

      // Count what reached the ports
      missing_seen += $countones(missing);
      oos_seen += $countones(oos);
      oos_gated += $countones(oos & r.pg);
      if (!in_window(int'(r.epoch_cycle))) oos_outside += $countones(oos);
      if ($countones(oos) > 1) multi_oos++;
    end
    if (tally_open && beat.valid === 1'b1) begin
      slot = int'(beat.slot);
      beats_seen++;
      if (beat.absent === 1'b1) absent_seen++;
      if (slot <= last_slot) error($sformatf("slot %0d after slot %0d in one epoch", slot, last_slot));
      last_slot = slot;
      got_count[slot]++;
      got_data[slot] = beat.data;
      got_absent[slot] = beat.absent;
    end
  endtask

  // Start the tally of one epoch
  task automatic open_tally();
    for (int s = 0; s < SLOTS; s++) begin
      due_tick[s] = -1;
      got_count[s] = 0;
    end
    last_slot = -1;
    reset_ticks.delete();
    tally_open = 1'b1;
  endtask

  // Check that every slot reached in the epoch left the root exactly once
  // A slot is lost when reset is low in any tick from its slot cycle to five ticks later.
  task automatic close_tally();
    int delivered;
    bit due;
    delivered = 0;
    for (int s = 0; s < SLOTS; s++) begin
      due = due_tick[s] >= 0;
      foreach (reset_ticks[i]) begin
        if (due && reset_ticks[i] >= due_tick[s] && reset_ticks[i] <= due_tick[s] + LATENCY - 1)
          due = 1'b0;
      end
      if (due_tick[s] >= 0 && !due) lost_beats++;
      if (due) begin
        delivered++;
        if (got_count[s] != 1)
          error($sformatf("epoch %0d slot %0d left the root %0d times", closed_epochs, s, got_count[s]));
        else if (got_data[s] !== due_data[s] || got_absent[s] !== due_absent[s])
          error($sformatf(
                "epoch %0d slot %0d carried absent %0b data %08h, formed absent %0b data %08h",
                closed_epochs,
                s,
                got_absent[s],
                got_data[s],
                due_absent[s],
                due_data[s]
                ));
      end else if (got_count[s] != 0) begin
        error($sformatf("epoch %0d slot %0d left the root %0d times, expected lost or not reached",
                        closed_epochs, s, got_count[s]));
      end
    end
    closed_epochs++;
    if (delivered == SLOTS) full_epochs++;
  endtask

  // Draw how each core behaves in the coming epoch
  task automatic new_profile();
    int pick;
    for (int c = 0; c < NCORE; c++) begin
      pick = stimulus.draw_range(0, 99);
      pg_mode[c] = pick < 65 ? 0 : pick < 80 ? 1 : 2;
      pick = stimulus.draw_range(0, 5);
      own_pct[c] = pick < 2 ? 100 : pick == 2 ? 95 : pick == 3 ? 75 : pick == 4 ? 50 : 0;
      pick = stimulus.draw_range(0, 5);
      other_permille[c] = pick < 3 ? 0 : pick == 3 ? 1 : pick == 4 ? 5 : 30;
      pg_state[c] = 1'(stimulus.draw_range(0, 1));
    end
  endtask

  // Random gating and valids, by profile
  task automatic random_stimulus(int e);
    int owner;
    owner = owner_of(e);
    for (int c = 0; c < NCORE; c++) begin
      case (pg_mode[c])
        0: core_pg[c] = 1'b0;
        1: core_pg[c] = 1'b1;
        default: begin
          if (stimulus.draw_range(0, 15) == 0) pg_state[c] = !pg_state[c];
          core_pg[c] = pg_state[c];
        end
      endcase
      if (c == owner) tlm_valid[c] = stimulus.draw_range(0, 99) < own_pct[c];
      else tlm_valid[c] = stimulus.draw_range(0, 999) < other_permille[c];
    end
  endtask

  // Directed gating corners, one pattern per epoch
  task automatic gating_stimulus(int e);
    int owner;
    int beat_index;
    int edge_cycle;
    logic [7:0] combo;
    owner = owner_of(e);
    beat_index = in_window(e) ? (e - SLOT_FIRST) % BEATS : 0;
    for (int c = 0; c < NCORE; c++) begin
      edge_cycle = SLOT_FIRST + BEATS * c + (c % 7) - 1;
      case (epoch_index)
        0, 1, 2, 3: begin
          // Every gating and valid pattern over the four beats, random gating elsewhere
          combo = 8'(c + NCORE * epoch_index);
          if (c == owner) begin
            core_pg[c] = combo[beat_index];
            tlm_valid[c] = combo[4+beat_index];
          end else begin
            core_pg[c] = 1'(stimulus.draw_range(0, 1));
            tlm_valid[c] = 1'b0;
          end
        end
        4, 5: begin
          // Every core valid in every cycle
          core_pg[c] = 1'(stimulus.draw_range(0, 1));
          tlm_valid[c] = 1'b1;
        end
        6, 7: begin
          // Valids only outside the own slots, half of the cores gated
          core_pg[c] = epoch_index == 6 ? 1'(c % 2) : 1'(stimulus.draw_range(0, 1));
          tlm_valid[c] = (c != owner) && (stimulus.draw_range(0, 19) == 0);
        end
        8: begin
          // Every core gated
          core_pg[c] = 1'b1;
          tlm_valid[c] = 1'(stimulus.draw_range(0, 1));
        end
        9: begin
          // Gating rises in a cycle from one before the first slot to two after the last
          core_pg[c] = e >= edge_cycle;
          tlm_valid[c] = c == owner;
        end
        default: begin
          // Gating falls in a cycle from one before the first slot to two after the last
          core_pg[c] = e < edge_cycle;
          tlm_valid[c] = c == owner;
        end
      endcase
    end
  endtask

  // Run one tick, checking the outputs before the beats are driven
  task automatic step(bit reset_low);
    record_t r;
    int e;
    int s;
    int c;

    @(negedge clk);
    epoch_cycle = next_epoch_cycle();
    rst_n = !reset_low;
    check_outputs();
    check_levels();

    // Start the epoch's own stimulus stream
    e = int'(epoch_cycle);
    if (e == 0 && !reset_low && hist[0].known) begin
      if (tally_open) close_tally();
      open_tally();
      epoch_index++;
      stimulus.start(seed, test, epoch_index);
      new_profile();
      if (closed_epochs > 0 && closed_epochs % 200 == 0)
        $display("progress: %0d epochs, %0d beats, %0d resets, %0d errors", closed_epochs,
                 beats_seen, resets, errors);
    end

    for (int k = 0; k < NCORE; k++) tlm_data_bus[k] = stimulus.draw();
    if (test == "gating") gating_stimulus(e);
    else random_stimulus(e);

    // Record the tick and what it forms
    if (reset_low) begin
      resets += (hist[0].known && hist[0].rst_n) ? 1 : 0;
      if (tally_open) reset_ticks.push_back(tick);
    end
    if (tally_open && !reset_low && in_window(e)) begin
      s = e - SLOT_FIRST;
      c = s / BEATS;
      due_tick[s] = tick;
      due_absent[s] = core_pg[c];
      due_data[s] = (!core_pg[c] && tlm_valid[c]) ? tlm_data_bus[c] : '0;
      if (core_pg[c] && tlm_valid[c]) ignored_valid++;
    end
    r.known = 1'b1;
    r.rst_n = rst_n;
    r.epoch_cycle = epoch_cycle;
    r.valid = tlm_valid;
    r.data = tlm_data_bus;
    r.pg = core_pg;
    for (int k = HIST - 1; k > 0; k--) hist[k] = hist[k-1];
    if (hist[1].known || reset_low) hist[0] = r;
    else hist[0].known = 1'b0;
    tick++;
  endtask

  // Plan orders
  function automatic void order(action_t action, int count, string note = "");
    order_t item;
    item.action = action;
    item.count = count;
    item.note = note;
    plan.push_back(item);
  endfunction

  // Run up to the last tick of the epoch, at least one tick
  function automatic void to_epoch_end();
    order(RUN, 1);
    order(RUN_TO, 0);
  endfunction

  // Take the next tick of the plan, or return 0 when the plan is done
  function automatic bit next_tick(output bit reset_low);
    reset_low = 1'b0;
    while (plan.size() > 0) begin
      case (plan[0].action)
        HOLD_RESET, RUN: begin
          if (plan[0].count > 0) begin
            reset_low = plan[0].action == HOLD_RESET;
            plan[0].count = plan[0].count - 1;
            return 1'b1;
          end
        end
        RUN_TO: begin
          if (int'(next_epoch_cycle()) != plan[0].count) return 1'b1;
        end
        default:
        $display("progress: %s, %0d epochs, %0d resets, %0d lost beats, %0d errors",
                 plan[0].note, closed_epochs, resets, lost_beats, errors);
      endcase
      void'(plan.pop_front());
    end
    return 1'b0;
  endfunction

  // Cases
  function automatic void plan_epochs(int count, int reset_permille);
    for (int n = 0; n < count; n++) begin
      if (planner.draw_range(0, 999) < reset_permille) begin
        order(RUN_TO, planner.draw_range(1, EPOCH - 1));
        order(HOLD_RESET, planner.draw_range(1, 12));
      end else begin
        to_epoch_end();
      end
      if (n % 500 == 499) order(NOTE, 0, $sformatf("epoch %0d of %0d", n + 1, count));
    end
  endfunction

  // Reset in every tick from two before a slot cycle to two after its arrival at the root
  function automatic void plan_boundary();
    for (int pass = 0; pass < 2; pass++) begin
      for (int s = 0; s < SLOTS; s += (pass == 0 ? 1 : 5)) begin
        for (int d = -2; d <= LATENCY + 2; d++) begin
          order(RUN_TO, SLOT_FIRST + s + d);
          order(HOLD_RESET, pass + 1);
          trials++;
          if (trials % 32 == 0) to_epoch_end();
        end
      end
      order(NOTE, 0, $sformatf("boundary pass %0d done, %0d trials", pass, trials));
    end
  endfunction

  // Resets of random length in the middle of the collection
  function automatic void plan_reset_mid(int count);
    for (int n = 0; n < count; n++) begin
      if (planner.draw_range(0, 99) < 70) begin
        order(RUN_TO, planner.draw_range(4, 300));
        order(HOLD_RESET, planner.draw_range(0, 3) == 0 ? planner.draw_range(2, 13) : 1);
        if (planner.draw_range(0, 3) == 0) begin
          order(RUN, planner.draw_range(1, 8));
          order(HOLD_RESET, planner.draw_range(1, 3));
        end
      end else begin
        to_epoch_end();
      end
      if (n % 100 == 99) order(NOTE, 0, $sformatf("reset round %0d of %0d", n + 1, count));
    end
  endfunction

  initial begin
    bit exercised;
    bit reset_low;
    string summary;

    errors = 0;
    closed_epochs = 0;
    full_epochs = 0;
    beats_seen = 0;
    absent_seen = 0;
    ignored_valid = 0;
    missing_seen = 0;
    oos_seen = 0;
    oos_gated = 0;
    oos_outside = 0;
    multi_oos = 0;
    lost_beats = 0;
    resets = 0;
    trials = 0;
    level_checks = 0;
    tick = 0;
    tally_open = 1'b0;
    epoch_index = -1;
    for (int k = 0; k < LATENCY; k++) begin
      level_beats[k]  = 0;
      level_errors[k] = 0;
    end
    for (int k = 0; k < HIST; k++) begin
      hist[k].known = 1'b0;
      hist[k].rst_n = 1'b1;
      hist[k].epoch_cycle = '0;
      hist[k].valid = '0;
      hist[k].data = '0;
      hist[k].pg = '0;
    end

    if (!$value$plusargs("TEST=%s", test)) test = "slots";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = 40;
    $display("tb_tlm_tree: test %s, seed %0d, build %s", test, seed,
             lat_cfg_pkg::BUILD_VARIANT == lat_cfg_pkg::VARIANT_IVR ? "ivr" : "rail");

    // Start from random inputs and a random epoch cycle, drawn from run index -1
    stimulus.start(seed, test, -1);
    rst_n = 1'b0;
    epoch_cycle = epoch_cycle_t'(stimulus.draw());
    tlm_valid = NCORE'({stimulus.draw(), stimulus.draw()});
    core_pg = NCORE'({stimulus.draw(), stimulus.draw()});
    for (int c = 0; c < NCORE; c++) tlm_data_bus[c] = stimulus.draw();
    new_profile();

    // Plan the test, then close its last epoch
    planner.start(seed, {test, " plan"}, 0);
    order(HOLD_RESET, 3);
    case (test)
      "slots":    plan_epochs(epochs, 0);
      "gating":   plan_epochs(11, 0);
      "boundary": plan_boundary();
      "reset":    plan_reset_mid(epochs);
      "random":   plan_epochs(epochs, 10);
      default:    error($sformatf("unknown +TEST=%s", test));
    endcase
    order(RUN_TO, 0);
    order(RUN, 1);
    $display("tb_tlm_tree: %0d orders planned", plan.size());

    // Run the plan, one tick at a time
    // Keep this the only call of step. Verilator inlines the task, with its loops over the 64
    // cores unrolled, at every call site, and 17 sites made 30 MB of C++.
    while (next_tick(reset_low)) step(reset_low);

    $display("summary: %0d epochs closed, %0d complete, %0d beats, %0d absent, %0d lost to reset",
             closed_epochs, full_epochs, beats_seen, absent_seen, lost_beats);
    $display("summary: %0d missing, %0d out-of-slot (%0d gated, %0d outside the window), %0d cycles with several",
             missing_seen, oos_seen, oos_gated, oos_outside, multi_oos);
    $display("summary: %0d gated valids ignored in their slots, %0d resets, %0d boundary trials",
             ignored_valid, resets, trials);
    $display("summary: %0d register levels compared, beats held per level %0d %0d %0d %0d %0d %0d",
             level_checks, level_beats[0], level_beats[1], level_beats[2], level_beats[3],
             level_beats[4], level_beats[5]);
    port_errors = errors;
    for (int k = 0; k < LATENCY; k++) port_errors -= level_errors[k];
    $display("summary: %0d errors at the ports, register level errors per level %0d %0d %0d %0d %0d %0d",
             port_errors, level_errors[0], level_errors[1], level_errors[2], level_errors[3],
             level_errors[4], level_errors[5]);

    // Require evidence that the case reached what it was written for
    exercised = beats_seen > 0 && closed_epochs > 0;
    for (int k = 0; k < LATENCY; k++) exercised &= level_beats[k] >= beats_seen;
    case (test)
      "slots":
      exercised &= full_epochs == epochs && absent_seen > 0 && missing_seen > 0 && oos_seen > 0;
      "gating":
      exercised &= full_epochs == 11 && ignored_valid > 0 && oos_gated > 0 && oos_outside > 0
          && multi_oos > 0 && missing_seen > 0;
      "boundary":
      exercised &= trials == 11 * (SLOTS + 52) && resets == trials && lost_beats > 0
          && full_epochs > 0;
      "reset": exercised &= resets >= epochs / 2 && lost_beats > 0 && full_epochs > 0;
      "random": exercised &= full_epochs >= epochs * 9 / 10 && resets > 1 && missing_seen > 0;
      default: ;
    endcase
    summary = $sformatf("%0d epochs, %0d beats and %0d register levels checked", closed_epochs,
                        beats_seen, level_checks);
    lat_unit_pkg::finish_test(errors, summary, exercised);
  end

endmodule
