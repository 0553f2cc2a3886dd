// Regulator and PLL codes before the first start and between requests
class test_spec_dvfs_code_hold extends test_drp_base;

  // Follow every code port against the code of its last start
  // A start with the acknowledge low raises the request in the cycle the code is loaded, which
  // the bench devices always give, so a rising request marks each start.
  class code_hook extends lat_hook;
    int vreg_started[NV];
    int pll_started[NF];
    logic [NV-1:0] last_vreg_req;
    logic [NF-1:0] last_pll_req;
    longint unsigned zero_checks;
    longint unsigned held_checks;
    longint unsigned starts;
    longint unsigned reset_checks;

    // The first rising edge, with reset low, comes before tick 1, so tick 1 is a later reset cycle
    bit last_in_reset = 1;

    function new();
      foreach (vreg_started[d]) vreg_started[d] = 0;
      foreach (pll_started[f]) pll_started[f] = 0;
    endfunction

    function bit in_table(lat_env env, int code, bit pll);
      for (int p = 0; p < NPSTATE; p++)
        if (code == int'(pll ? env.safety.vf[p].fcode : env.safety.vf[p].vcode)) return 1;
      return 0;
    endfunction

    // Check one port and give the code it must show from now on
    function int follow(lat_env env, string kind, int domain, bit pll, bit req, bit last_req,
                        int code, int started);
      if (req && !last_req) begin
        starts++;
        if (!in_table(env, code, pll))
          env.log.error(env.tick, $sformatf("%s %0d started with code 0x%0x, not in the VF table",
                                            kind, domain, code));
        return code;
      end
      if (code != started)
        env.log.error(env.tick, $sformatf("%s %0d code is 0x%0x with request %0d, its last start was 0x%0x",
                                          kind, domain, code, req, started));
      else if (!req && started == 0) zero_checks++;
      else if (!req) held_checks++;
      return started;
    endfunction

    virtual function void cycle(lat_env env);
      bit in_reset;
      in_reset = env.vif.rst_n !== 1'b1;

      // Codes go to 0 at the first reset edge and stay there until a start
      if (in_reset) begin
        if (last_in_reset) begin
          reset_checks++;
          if (env.vif.vreg_code !== '0 || env.vif.pll_code !== '0)
            env.log.error(env.tick, "a regulator or PLL code is not 0 in a reset cycle after the first");
        end
        foreach (vreg_started[d]) vreg_started[d] = 0;
        foreach (pll_started[f]) pll_started[f] = 0;
        last_vreg_req = '0;
        last_pll_req = '0;
        last_in_reset = 1;
        return;
      end
      last_in_reset = 0;
      for (int d = 0; d < NV; d++)
        vreg_started[d] = follow(env, "regulator", d, 0, env.vif.vreg_req[d] === 1'b1,
                                 last_vreg_req[d], int'(env.vif.vreg_code[d]), vreg_started[d]);
      for (int f = 0; f < NF; f++)
        pll_started[f] = follow(env, "PLL", f, 1, env.vif.pll_req[f] === 1'b1, last_pll_req[f],
                                int'(env.vif.pll_code[f]), pll_started[f]);
      last_vreg_req = env.vif.vreg_req;
      last_pll_req  = env.vif.pll_req;
    endfunction
  endclass

  code_hook codes;

  virtual function void configure();
    codes = new();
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
    longint unsigned zero_before;
    longint unsigned starts_before;

    // Codes stay 0 through the request gap and a while after it with the sequencer disabled
    env.wait_cycles(1000);
    zero_before = codes.zero_checks;
    note($sformatf("%0d zero code checks before the first enable", zero_before));
    if (zero_before < 1000 * (NV + NF) - NV - NF)
      error("too few code checks before the first enable");
    write("DVFS_CTRL", 1);
    moves(4);

    // Reset in traffic, then a second boot
    note("reset with the domains in traffic");
    dvfs_uniform(15);
    env.wait_cycles(EPOCH_CYCLES + 20);
    env.reset(4);
    env.wait_cycles(600);
    starts_before = codes.starts;
    write("DVFS_CTRL", 1);
    moves(2);

    note($sformatf("%0d starts, %0d checks at 0 before a start, %0d checks of a held code with the request low, %0d reset cycles",
                   codes.starts, codes.zero_checks, codes.held_checks, codes.reset_checks));
    if (codes.starts < 2 * (NV + NF)) error("too few starts to check the held codes");
    if (codes.starts == starts_before) error("no start after the reset");
    if (codes.held_checks < 1000) error("too few held-code checks with the request low");
    if (codes.reset_checks < 11) error("too few reset cycles checked");
  endtask

endclass
