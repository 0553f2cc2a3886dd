// Regulator and PLL codes before the first start, between requests and through a reset
class test_spec_dvfs_code_hold extends test_drp_base;

  // Follow every code port against the code of its last start
  // A start with the acknowledge low raises the request in the cycle the code is loaded, which
  // the bench devices always give, so a rising request marks each start. The code is undefined
  // after power-up, so a port is checked only from its first rise.
  class code_hook extends lat_hook;
    int vreg_started[NV];
    int pll_started[NF];
    bit vreg_known[NV];
    bit pll_known[NF];
    logic [NV-1:0] last_vreg_req;
    logic [NF-1:0] last_pll_req;
    int gap;
    longint unsigned unknown_checks;
    longint unsigned held_checks;
    longint unsigned gap_checks;
    longint unsigned starts;
    longint unsigned reset_checks;

    // The first rising edge, with reset low, comes before tick 1, so tick 1 is a later reset cycle
    bit last_in_reset = 1;

    function new();
      foreach (vreg_known[d]) vreg_known[d] = 0;
      foreach (pll_known[f]) pll_known[f] = 0;
    endfunction

    function bit in_table(lat_env env, int code, bit pll);
      for (int p = 0; p < NPSTATE; p++)
        if (code == int'(pll ? env.safety.vf[p].fcode : env.safety.vf[p].vcode)) return 1;
      return 0;
    endfunction

    // Check one port and give the code it must show from now on
    // A later reset cycle or a cycle of the request gap after reset can hold no start.
    function int follow(lat_env env, string kind, int domain, bit pll, bit req, bit last_req,
                        int code, int started, bit later_reset, inout bit known);
      bit in_gap;
      in_gap = !later_reset && !env.in_reset && env.cycle <= longint'(gap) + 1;
      if (req && !last_req && !later_reset) begin
        starts++;
        if (in_gap)
          env.log.error(env.tick, $sformatf("%s %0d request rose in cycle %0d, inside the request gap of %0d",
                                            kind, domain, env.cycle, gap));
        if (!in_table(env, code, pll))
          env.log.error(env.tick, $sformatf("%s %0d started with code 0x%0x, not in the VF table",
                                            kind, domain, code));
        known = 1;
        return code;
      end
      if (!known) begin
        unknown_checks++;
        return started;
      end
      if (code != started)
        env.log.error(env.tick, $sformatf("%s %0d code is 0x%0x with request %0d in %s, its last start was 0x%0x",
                                          kind, domain, code, req,
                                          env.in_reset ? "a reset cycle" : $sformatf("cycle %0d", env.cycle),
                                          started));
      else if (later_reset) reset_checks++;
      else if (in_gap) gap_checks++;
      else if (!req) held_checks++;
      return started;
    endfunction

    virtual function void cycle(lat_env env);
      bit in_reset;
      bit later_reset;
      bit known;
      in_reset = env.vif.rst_n !== 1'b1;
      later_reset = in_reset && last_in_reset;

      // The first reset cycle shows what operation loaded, and the codes hold from there on
      for (int d = 0; d < NV; d++) begin
        known = vreg_known[d];
        vreg_started[d] = follow(env, "regulator", d, 0, env.vif.vreg_req[d] === 1'b1,
                                 last_vreg_req[d], int'(env.vif.vreg_code[d]), vreg_started[d],
                                 later_reset, known);
        vreg_known[d] = known;
      end
      for (int f = 0; f < NF; f++) begin
        known = pll_known[f];
        pll_started[f] = follow(env, "PLL", f, 1, env.vif.pll_req[f] === 1'b1, last_pll_req[f],
                                int'(env.vif.pll_code[f]), pll_started[f], later_reset, known);
        pll_known[f] = known;
      end
      last_vreg_req = later_reset ? '0 : env.vif.vreg_req;
      last_pll_req  = later_reset ? '0 : env.vif.pll_req;
      last_in_reset = in_reset;
    endfunction

    function int known_ports();
      int count;
      count = 0;
      foreach (vreg_known[d]) count += vreg_known[d];
      foreach (pll_known[f]) count += pll_known[f];
      return count;
    endfunction
  endclass

  code_hook codes;

  virtual function void configure();
    codes = new();
    codes.gap = int'(reset_value("DVFS_REQ_GAP"));
    env.hooks.push_back(codes);
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  // Move every domain through a few P-states, one move per epoch pair
  task moves(int count);
    int pick[4] = '{9, 2, 12, 0};
    for (int i = 0; i < count; i++) begin
      dvfs_uniform(pick[i%4]);
      env.wait_cycles(3 * EPOCH_CYCLES);
    end
  endtask

  virtual task run();
    longint unsigned starts_before;
    longint unsigned reset_before;
    longint unsigned gap_before;
    longint unsigned held_before;

    // No request rises through the request gap and a while after it with the sequencer disabled
    env.wait_cycles(1000);
    note($sformatf("%0d starts and %0d unchecked code samples before the first enable", codes.starts,
                   codes.unknown_checks));
    if (codes.starts != 0) error("a request rose before the sequencer was enabled");
    write("DVFS_CTRL", 1);
    moves(4);

    // Reset in traffic, with every code held from the first reset cycle until the second boot
    note("reset with the domains in traffic");
    dvfs_uniform(15);
    env.wait_cycles(EPOCH_CYCLES + 20);
    if (codes.known_ports() != NV + NF)
      error($sformatf("%0d of %0d ports started before the reset", codes.known_ports(), NV + NF));
    reset_before = codes.reset_checks;
    gap_before = codes.gap_checks;
    held_before = codes.held_checks;
    starts_before = codes.starts;
    env.reset(4);
    env.wait_cycles(600);
    note($sformatf("after the reset: %0d code checks in later reset cycles, %0d in the request gap, %0d after it",
                   codes.reset_checks - reset_before, codes.gap_checks - gap_before,
                   codes.held_checks - held_before));
    if (starts_before != codes.starts) error("a request rose after the reset before the sequencer was enabled");
    if (codes.reset_checks - reset_before < longint'(3 * (NV + NF)))
      error("too few code checks in the later reset cycles");
    if (codes.gap_checks - gap_before < longint'((codes.gap + 2) * (NV + NF)))
      error("too few code checks in the request gap after the reset");
    write("DVFS_CTRL", 1);
    moves(2);

    note($sformatf("%0d starts, %0d checks of a held code with the request low, %0d in request gaps, %0d in later reset cycles",
                   codes.starts, codes.held_checks, codes.gap_checks, codes.reset_checks));
    if (codes.starts < 2 * (NV + NF)) error("too few starts to check the held codes");
    if (codes.starts == starts_before) error("no start after the reset");
    if (codes.known_ports() != NV + NF) error("a port was never started");
    if (codes.held_checks < 1000) error("too few held-code checks with the request low");
  endtask

endclass
