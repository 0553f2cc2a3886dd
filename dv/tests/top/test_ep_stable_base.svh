// Epoch-loop test base that also watches the registered outputs inside every cycle
virtual class test_ep_stable_base extends test_ep_loop_base;

  longint unsigned watched_cycles;
  longint unsigned edge_changes;
  longint unsigned input_changes;

  // Outputs of one sample
  typedef struct packed {
    logic [NV-1:0] vreg_req;
    vcode_t [NV-1:0] vreg_code;
    logic [NF-1:0] pll_req;
    fcode_t [NF-1:0] pll_code;
    logic irq;
    pstate_t [NCORE-1:0] core_pstate;
    logic [NCORE-1:0] core_pstate_update;
    thr_level_t [NCORE-1:0] core_thr_level;
    logic [NCORE-1:0] core_thr_update;
    logic [NCORE-1:0] core_epoch;
  } outputs_t;

  // Inputs that the bench drives at the falling edge
  typedef struct packed {
    logic rst_n;
    logic psel;
    logic penable;
    logic [NV-1:0] vreg_ack;
    logic [NF-1:0] pll_ack;
    logic [NCORE-1:0] core_pg;
    logic [NCORE-1:0] tlm_valid;
  } inputs_t;

  function outputs_t take_outputs();
    outputs_t o;
    o.vreg_req = env.vif.vreg_req;
    o.vreg_code = env.vif.vreg_code;
    o.pll_req = env.vif.pll_req;
    o.pll_code = env.vif.pll_code;
    o.irq = env.vif.irq;
    o.core_pstate = env.vif.core_pstate;
    o.core_pstate_update = env.vif.core_pstate_update;
    o.core_thr_level = env.vif.core_thr_level;
    o.core_thr_update = env.vif.core_thr_update;
    o.core_epoch = env.vif.core_epoch;
    return o;
  endfunction

  function inputs_t take_inputs();
    inputs_t i;
    i.rst_n = env.vif.rst_n;
    i.psel = env.vif.psel;
    i.penable = env.vif.penable;
    i.vreg_ack = env.vif.vreg_ack;
    i.pll_ack = env.vif.pll_ack;
    i.core_pg = env.vif.core_pg;
    i.tlm_valid = env.vif.tlm_valid;
    return i;
  endfunction

  // Compare the outputs just after each rising edge with those just before the next one
  // The inputs change only at the falling edge in between, so a difference is an output
  // that follows an input in the same cycle.
  task watch_outputs();
    outputs_t after_edge;
    outputs_t before_edge;
    outputs_t last_before;
    inputs_t early;
    inputs_t late;
    bit primed;
    forever begin
      @(posedge env.vif.clk);
      #1;
      after_edge = take_outputs();
      early = take_inputs();
      if (primed && after_edge !== last_before) edge_changes++;
      @(negedge env.vif.clk);
      #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS);
      before_edge = take_outputs();
      late = take_inputs();
      watched_cycles++;
      if (late !== early) input_changes++;
      if (before_edge.vreg_req !== after_edge.vreg_req ||
          before_edge.vreg_code !== after_edge.vreg_code)
        error("a regulator output changed between two rising edges");
      if (before_edge.pll_req !== after_edge.pll_req ||
          before_edge.pll_code !== after_edge.pll_code)
        error("a PLL output changed between two rising edges");
      if (before_edge.irq !== after_edge.irq) error("o_irq changed between two rising edges");
      if (before_edge.core_pstate !== after_edge.core_pstate ||
          before_edge.core_pstate_update !== after_edge.core_pstate_update ||
          before_edge.core_thr_level !== after_edge.core_thr_level ||
          before_edge.core_thr_update !== after_edge.core_thr_update ||
          before_edge.core_epoch !== after_edge.core_epoch)
        error("a core port output changed between two rising edges");
      last_before = before_edge;
      primed = 1;
    end
  endtask

  virtual task run();
    fork
      watch_outputs();
    join_none
    super.run();
    note($sformatf("outputs watched in %0d cycles, moving at %0d rising edges", watched_cycles,
                   edge_changes));
    note($sformatf("inputs changed inside %0d of those cycles", input_changes));
    if (edge_changes == 0 || input_changes == 0) error("the output watch saw no activity");
  endtask

endclass
