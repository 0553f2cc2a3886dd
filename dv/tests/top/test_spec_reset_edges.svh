// Outputs at the reset edges in traffic
class test_spec_reset_edges extends test_reset_io;

  localparam int DROOP_CLUSTER = 9;
  localparam int DROOP_CODE = 20;

  // Flop-driven outputs of one cycle
  typedef struct {
    thr_level_t [NCORE-1:0] thr_level;
    logic [NCORE-1:0] thr_update;
    pstate_t [NCORE-1:0] pstate;
    logic [NCORE-1:0] pstate_update;
    logic [NCORE-1:0] epoch;
    logic [NV-1:0] vreg_req;
    vcode_t [NV-1:0] vreg_code;
    logic [NF-1:0] pll_req;
    fcode_t [NF-1:0] pll_code;
    logic irq;
  } outputs_t;

  // Which outputs the first reset cycle of the next reset can be predicted for
  typedef enum int {
    FIRST_STEADY,
    FIRST_VREG,
    FIRST_PLL
  } first_kind_e;

  class edge_hook extends lat_hook;
    localparam int WIDE = 512;
    outputs_t last;
    longint unsigned last_cycle;

    // The first rising edge, with reset low, comes before tick 1, so tick 1 is a later reset cycle
    bit last_in_reset = 1;

    // Prediction for the next first reset cycle
    first_kind_e kind = FIRST_STEADY;
    int domain;
    longint unsigned droop_tick;
    bit droop_due;
    int droop_level;

    // Counts of checked cycles and of checks that told the old value from the reset value
    int first_cycles;
    int later_cycles;
    int zero_cycles;
    int telling[string];

    // Code of each port's last start, undefined after power-up until its request first rises
    bit vreg_known[NV];
    bit pll_known[NF];
    int vreg_held[NV];
    int pll_held[NF];
    longint unsigned held_after;

    function outputs_t sample(lat_env env);
      outputs_t now;
      now.thr_level = env.vif.core_thr_level;
      now.thr_update = env.vif.core_thr_update;
      now.pstate = env.vif.core_pstate;
      now.pstate_update = env.vif.core_pstate_update;
      now.epoch = env.vif.core_epoch;
      now.vreg_req = env.vif.vreg_req;
      now.vreg_code = env.vif.vreg_code;
      now.pll_req = env.vif.pll_req;
      now.pll_code = env.vif.pll_code;
      now.irq = env.vif.irq;
      return now;
    endfunction

    function void compare(lat_env env, string when, string what, logic [WIDE-1:0] seen,
                          logic [WIDE-1:0] expected);
      if (seen !== expected)
        env.log.error(env.tick, $sformatf("%s: %s is 0x%0x, expected 0x%0x", when, what, seen,
                                          expected));
      else if (expected != '0) begin
        if (!telling.exists(what)) telling[what] = 0;
        telling[what]++;
      end
    endfunction

    function void all_reset(lat_env env, string when, outputs_t now);
      compare(env, when, "o_core_thr_level", WIDE'(now.thr_level), '0);
      compare(env, when, "o_core_thr_update", WIDE'(now.thr_update), '0);
      compare(env, when, "o_core_pstate", WIDE'(now.pstate), '0);
      compare(env, when, "o_core_pstate_update", WIDE'(now.pstate_update), '0);
      compare(env, when, "o_core_epoch", WIDE'(now.epoch), '0);
      compare(env, when, "o_vreg_req", WIDE'(now.vreg_req), '0);
      compare(env, when, "o_pll_req", WIDE'(now.pll_req), '0);
      compare(env, when, "o_irq", WIDE'(now.irq), '0);
    endfunction

    // Check one code port against the code of its last start, or take a new start
    // A rising request marks a start with the bench devices, and a later reset cycle holds none.
    function void follow_code(lat_env env, string when, string what, int domain, bit req,
                              bit last_req, int code, bit later_reset, bit reset_or_zero,
                              inout bit known, inout int held);
      if (req && !last_req && !later_reset) begin
        known = 1;
        held = code;
        return;
      end
      if (!known) return;
      if (code != held)
        env.log.error(env.tick, $sformatf("%s: %s[%0d] is 0x%02x, expected 0x%02x held since its last start",
                                          when, what, domain, code, held));
      else if (reset_or_zero && held != 0) begin
        if (!telling.exists({what, " held"})) telling[{what, " held"}] = 0;
        telling[{what, " held"}]++;
      end else if (!reset_or_zero) held_after++;
    endfunction

    // Codes hold through a reset and after it until the next start of their port
    function void follow_codes(lat_env env, bit in_reset, outputs_t now);
      string when;
      bit later_reset;
      bit reset_or_zero;
      later_reset = in_reset && last_in_reset;
      reset_or_zero = later_reset || (!in_reset && last_in_reset);
      if (!in_reset && last_in_reset) when = "cycle 0";
      else if (later_reset) when = "later reset cycle";
      else if (in_reset) when = "first reset cycle";
      else when = $sformatf("cycle %0d", env.cycle);
      for (int d = 0; d < NV; d++)
        follow_code(env, when, "o_vreg_code", d, now.vreg_req[d] === 1'b1, last.vreg_req[d] === 1'b1,
                    int'(now.vreg_code[d]), later_reset, reset_or_zero, vreg_known[d], vreg_held[d]);
      for (int f = 0; f < NF; f++)
        follow_code(env, when, "o_pll_code", f, now.pll_req[f] === 1'b1, last.pll_req[f] === 1'b1,
                    int'(now.pll_code[f]), later_reset, reset_or_zero, pll_known[f], pll_held[f]);
    endfunction

    // First reset cycle of a reset with no port change due, and a droop landing when planned
    function void first_steady(lat_env env, outputs_t now);
      outputs_t expected;
      string when;
      when = "first reset cycle";
      expected = last;
      expected.thr_update = '0;
      expected.pstate_update = '0;
      expected.epoch = ((last_cycle + 1) % EPOCH_CYCLES) == 3 ? '1 : '0;
      if (droop_due && env.tick == droop_tick) begin
        for (int c = 0; c < NCORE; c++) begin
          expected.thr_level[c] = thr_level_t'(droop_level);
          expected.thr_update[c] = expected.thr_level[c] != last.thr_level[c];
        end
      end
      compare(env, when, "o_core_thr_level", WIDE'(now.thr_level),
              WIDE'(expected.thr_level));
      compare(env, when, "o_core_thr_update", WIDE'(now.thr_update),
              WIDE'(expected.thr_update));
      compare(env, when, "o_core_pstate", WIDE'(now.pstate), WIDE'(expected.pstate));
      compare(env, when, "o_core_pstate_update", WIDE'(now.pstate_update),
              WIDE'(expected.pstate_update));
      compare(env, when, "o_core_epoch", WIDE'(now.epoch), WIDE'(expected.epoch));
      compare(env, when, "o_vreg_req", WIDE'(now.vreg_req), WIDE'(expected.vreg_req));
      compare(env, when, "o_vreg_code", WIDE'(now.vreg_code),
              WIDE'(expected.vreg_code));
      compare(env, when, "o_pll_req", WIDE'(now.pll_req), WIDE'(expected.pll_req));
      compare(env, when, "o_pll_code", WIDE'(now.pll_code), WIDE'(expected.pll_code));
      compare(env, when, "o_irq", WIDE'(now.irq), WIDE'(expected.irq));
    endfunction

    // First reset cycle a few cycles after a request rose, so that request and its code hold
    function void first_request(lat_env env, outputs_t now);
      string when;
      when = $sformatf("first reset cycle, %s %0d in flight", kind == FIRST_VREG ? "regulator" : "PLL",
                       domain);
      if (kind == FIRST_VREG) begin
        compare(env, when, "o_vreg_req", WIDE'(now.vreg_req[domain]),
                WIDE'(last.vreg_req[domain]));
        compare(env, when, "o_vreg_code", WIDE'(now.vreg_code[domain]),
                WIDE'(last.vreg_code[domain]));
      end else begin
        compare(env, when, "o_pll_req", WIDE'(now.pll_req[domain]),
                WIDE'(last.pll_req[domain]));
        compare(env, when, "o_pll_code", WIDE'(now.pll_code[domain]),
                WIDE'(last.pll_code[domain]));
      end
      compare(env, when, "o_core_pstate", WIDE'(now.pstate), WIDE'(last.pstate));
      compare(env, when, "o_core_thr_level", WIDE'(now.thr_level),
              WIDE'(last.thr_level));
      compare(env, when, "o_irq", WIDE'(now.irq), WIDE'(last.irq));
    endfunction

    virtual function void cycle(lat_env env);
      bit in_reset;
      outputs_t now;
      in_reset = env.vif.rst_n !== 1'b1;
      now = sample(env);
      if (in_reset && !last_in_reset) begin
        first_cycles++;
        if (kind == FIRST_STEADY) first_steady(env, now);
        else first_request(env, now);
        kind = FIRST_STEADY;
        droop_due = 0;
      end else if (in_reset && last_in_reset) begin
        later_cycles++;
        all_reset(env, "later reset cycle", now);
      end else if (!in_reset && last_in_reset) begin
        zero_cycles++;
        all_reset(env, "cycle 0", now);
      end
      follow_codes(env, in_reset, now);
      if (!in_reset) last_cycle = env.cycle;
      last = now;
      last_in_reset = in_reset;
    endfunction
  endclass

  edge_hook edges;

  // Outputs that must have been checked against a value other than their reset value
  string required[] = '{
      "o_core_thr_level",
      "o_core_thr_update",
      "o_core_pstate",
      "o_core_epoch",
      "o_irq",
      "o_vreg_req",
      "o_vreg_code",
      "o_pll_req",
      "o_pll_code"
  };

  // Codes that must have been checked against a held value other than 0 after a first reset cycle
  string held_codes[] = '{"o_vreg_code", "o_pll_code"};

  // Reset cycles with the APB response checked, and first reset cycles with a read access phase
  longint unsigned response_cycles;
  longint unsigned first_read_cycles;

  virtual function void configure();
    edges = new();
    env.hooks.push_back(edges);
    fork
      watch_response();
    join_none
    env.adc.enable = 0;
    env.therm_enable = 0;
    env.detector.noise_amp = 0;
  endfunction

  // Check the response in every reset cycle just before the rising edge, where the agent samples
  task watch_response();
    bit last_low;
    forever begin
      @(negedge env.vif.clk);
      #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS);
      if (env.vif.rst_n === 1'b1) begin
        last_low = 0;
        continue;
      end
      response_cycles++;
      if (!last_low && env.vif.psel === 1'b1 && env.vif.penable === 1'b1 && env.vif.pwrite === 1'b0)
        first_read_cycles++;
      if (env.vif.pready !== 1'b0 || env.vif.pslverr !== 1'b0 || env.vif.prdata !== '0)
        error($sformatf("%s reset cycle: PREADY %b PSLVERR %b PRDATA 0x%08x, expected all 0",
                        last_low ? "later" : "first", env.vif.pready, env.vif.pslverr,
                        env.vif.prdata));
      last_low = 1;
    end
  endtask

  // Read the ID register set up in a given tick, expecting the access phase to meet reset
  task read_into_reset(longint unsigned setup_tick);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr("ID")), value, slverr, -1, setup_tick);
    if (!env.apb.last_aborted)
      error($sformatf("read set up in tick %0d was not met by reset", setup_tick));
  endtask

  // Wait for a request to rise at a regulator or PLL port, and give its domain
  task wait_rise(bit pll, int limit, output int domain, output bit found);
    logic [NF-1:0] previous;
    logic [NF-1:0] now;
    found  = 0;
    domain = -1;
    previous = pll ? env.vif.pll_req : NF'(env.vif.vreg_req);
    repeat (limit) begin
      env.wait_cycles(1);
      now = pll ? env.vif.pll_req : NF'(env.vif.vreg_req);
      for (int d = 0; d < NF && !found; d++)
        if (now[d] === 1'b1 && previous[d] !== 1'b1) begin
          domain = d;
          found  = 1;
        end
      if (found) return;
      previous = now;
    end
  endtask

  // Reset a few cycles after a request rose, well inside the device's acknowledge latency
  task reset_in_request(bit pll, int pstate);
    int domain;
    bit found;
    longint unsigned from;
    dvfs_uniform(pstate);
    write("DVFS_CTRL", 1);
    wait_rise(pll, 4 * EPOCH_CYCLES, domain, found);
    if (!found) begin
      error($sformatf("no %s request rose after the move to P-state %0d", pll ? "PLL" : "regulator",
                      pstate));
      return;
    end
    from = env.tick + 3;
    edges.kind = pll ? FIRST_PLL : FIRST_VREG;
    edges.domain = domain;
    note($sformatf("%s %0d request rose in tick %0d, reset from tick %0d", pll ? "PLL" : "regulator",
                   domain, env.tick, from));
    env.reset_at(from, 5);
    read_into_reset(from - 1);
    env.wait_tick(from + 5);
  endtask

  virtual task run();
    longint unsigned crossing;
    longint unsigned from;
    logic [31:0] status;

    // Steady throttle, P-states and interrupt, then a droop that lands in the first reset cycle at epoch cycle 3
    busy_outputs();
    wait_idle(20000);
    do begin
      env.wait_cycles(16);
      read("DVFS_STATUS", status);
    end while (status[0] && env.cycle < 20000);
    while ((env.cycle % EPOCH_CYCLES) != 1000) env.wait_cycles(1);
    crossing = env.tick + 21;
    from = crossing + 6;
    edges.droop_tick = from;
    edges.droop_due = 1;
    edges.droop_level = reset_level(DROOP_CODE);
    note($sformatf("crossing on cluster %0d in tick %0d, reset from tick %0d at epoch cycle %0d",
                   DROOP_CLUSTER, crossing, from, (env.cycle + 27) % EPOCH_CYCLES));
    env.detector.force_at(crossing, DROOP_CLUSTER, DROOP_CODE);
    env.reset_at(from, 4);
    read_into_reset(from - 1);
    read_into_reset(from + 2);
    env.wait_tick(from + 4);
    env.detector.force_at(env.tick + 1, DROOP_CLUSTER, -1);
    env.wait_cycles(200);

    // A regulator request in flight, then a PLL request in flight
    reset_in_request(0, 9);
    env.wait_cycles(100);
    reset_in_request(1, 3);
    env.wait_cycles(100);

    // Summary and the cases the checks must have met
    note($sformatf("%0d first reset cycles, %0d later reset cycles and %0d cycles 0 checked",
                   edges.first_cycles, edges.later_cycles, edges.zero_cycles));
    foreach (edges.telling[what])
      note($sformatf("%0d checks of %s against a value other than its reset value", edges.telling[what],
                     what));
    note($sformatf("%0d code checks outside reset against the last start of the port", edges.held_after));
    note($sformatf("%0d reset cycles with the APB response checked, %0d first reset cycles with a read access phase",
                   response_cycles, first_read_cycles));
    if (first_read_cycles != 3) error($sformatf("%0d first reset cycles with a read access phase, 3 planned",
                                                first_read_cycles));
    if (edges.first_cycles != 3) error($sformatf("%0d first reset cycles, 3 planned",
                                                 edges.first_cycles));
    foreach (required[i])
      if (!edges.telling.exists(required[i]))
        error($sformatf("%s never held a value other than its reset value where it was checked",
                        required[i]));
    foreach (held_codes[i])
      if (!edges.telling.exists({held_codes[i], " held"}))
        error($sformatf("%s was never checked against a held code other than 0 in a later reset cycle or cycle 0",
                        held_codes[i]));
  endtask

endclass
