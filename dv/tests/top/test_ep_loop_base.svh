// Epoch-loop test base
virtual class test_ep_loop_base extends lat_test_base;

  string program_path;
  int line_number;
  longint unsigned last_epoch_read;
  int max_epochs = 200;

  // Port sampler state
  logic [NCORE-1:0] last_pg;
  logic [NV-1:0] last_vack;
  logic [NF-1:0] last_pack;
  logic [NV-1:0] last_vreq;
  vcode_t last_vcode[NV];
  logic [NF-1:0] last_preq;
  logic last_irq;
  real energy;
  fcode_t last_fcode[NF];
  bit sampler_primed;

  virtual function void configure();
    env.log_codes   = 0;
    env.log_current = 0;
    env.log_therm   = 0;
  endfunction

  // Wait for a cycle of the timebase counted from reset
  task wait_cycle(longint unsigned target);
    while (env.in_reset || env.cycle < target) @(negedge env.vif.clk);
  endtask

  // Log the inputs the design samples at each rising edge, and its outputs
  task sample_ports();
    longint unsigned cycle;
    string text;
    forever begin
      @(posedge env.vif.clk);
      if (env.in_reset || env.vif.rst_n !== 1'b1) begin
        sampler_primed = 0;
        energy = 0.0;
        continue;
      end
      cycle = env.cycle;

      // Sum the bench's core power over each epoch
      for (int core = 0; core < NCORE; core++) energy += env.cores.power_mw[core];
      if (cycle % EPOCH_CYCLES == EPOCH_CYCLES - 1) begin
        env.log.line($sformatf("S_PWR %0d %0.1f", cycle / EPOCH_CYCLES, energy / real'(EPOCH_CYCLES)
                     ));
        energy = 0.0;
      end
      if (!sampler_primed || env.vif.core_pg != last_pg)
        env.log.line($sformatf("S_PG %0d %016x", cycle, env.vif.core_pg));
      last_pg = env.vif.core_pg;
      for (int c = 0; c < NCORE; c++)
      if (env.vif.tlm_valid[c] === 1'b1)
        env.log.line($sformatf("S_BEAT %0d %0d %08x", cycle, c, env.vif.tlm_data[c]));
      for (int k = 0; k < NCLUSTER; k++)
      if (env.vif.therm_valid[k] === 1'b1)
        env.log.line($sformatf("S_THM %0d %0d %0d", cycle, k, env.vif.therm_code[k]));
      for (int r = 0; r < NRAIL; r++)
      if (env.vif.cur_valid[r] === 1'b1)
        env.log.line($sformatf("S_CUR %0d %0d %0d", cycle, r, env.vif.cur_sample[r]));
      for (int d = 0; d < NV; d++) begin
        if (!sampler_primed || env.vif.vreg_ack[d] !== last_vack[d])
          env.log.line($sformatf("S_VACK %0d %0d %0d", cycle, d, env.vif.vreg_ack[d]));
        if (!sampler_primed || env.vif.vreg_req[d] !== last_vreq[d] ||
            env.vif.vreg_code[d] !== last_vcode[d])
          env.log.line($sformatf(
                       "S_VREQ %0d %0d %0d %0d", cycle, d, env.vif.vreg_req[d], env.vif.vreg_code[d]
                       ));
        last_vack[d]  = env.vif.vreg_ack[d];
        last_vreq[d]  = env.vif.vreg_req[d];
        last_vcode[d] = env.vif.vreg_code[d];
      end
      for (int f = 0; f < NF; f++) begin
        if (!sampler_primed || env.vif.pll_ack[f] !== last_pack[f])
          env.log.line($sformatf("S_PACK %0d %0d %0d", cycle, f, env.vif.pll_ack[f]));
        if (!sampler_primed || env.vif.pll_req[f] !== last_preq[f] ||
            env.vif.pll_code[f] !== last_fcode[f])
          env.log.line($sformatf(
                       "S_PREQ %0d %0d %0d %0d", cycle, f, env.vif.pll_req[f], env.vif.pll_code[f]
                       ));
        last_pack[f]  = env.vif.pll_ack[f];
        last_preq[f]  = env.vif.pll_req[f];
        last_fcode[f] = env.vif.pll_code[f];
      end
      if (env.vif.core_pstate_update != '0) begin
        text = "";
        for (int c = 0; c < NCORE; c++) text = {text, $sformatf("%1x", env.vif.core_pstate[c])};
        env.log.line($sformatf("S_PS %0d %016x %s", cycle, env.vif.core_pstate_update, text));
      end
      if (!sampler_primed || env.vif.irq !== last_irq)
        env.log.line($sformatf("S_IRQ %0d %0d", cycle, env.vif.irq));
      last_irq = env.vif.irq;
      if (env.vif.core_epoch != '0)
        env.log.line($sformatf("S_EP %0d %016x", cycle, env.vif.core_epoch));
      sampler_primed = 1;
    end
  endtask

  // Read one register and log it against an epoch
  task read_log(string reg_name, int element = 0, longint epoch = -1);
    logic [31:0] value;
    longint unsigned cycle;
    cycle = env.cycle;
    read(reg_name, value, element);
    if (epoch < 0) epoch = longint'(cycle / EPOCH_CYCLES);
    env.log.line($sformatf("RES %0d %0d %s %0d %08x", epoch, cycle, reg_name, element, value));
  endtask

  // Read one address with its setup phase in a given cycle and log the cycle it had
  task read_at(logic [13:0] addr, longint unsigned setup_cycle);
    logic [31:0] value;
    bit slverr;
    env.apb.read(addr, value, slverr, -1, env.reset_release_tick + setup_cycle);
    if (slverr) error($sformatf("read of 0x%03x set up in cycle %0d: PSLVERR", addr, setup_cycle));
    env.log.line($sformatf("RDAT %0d %03x %08x", env.apb.last_setup_tick - env.reset_release_tick,
                           addr, value));
  endtask

  // Read every result of an epoch before the estimator of the next one updates
  task read_results(longint epoch);
    longint unsigned start;
    longint unsigned deadline;
    start = longint'(epoch) * EPOCH_CYCLES + ALLOC_READY_CYCLE;
    deadline = longint'(epoch + 1) * EPOCH_CYCLES + EST_READY_CYCLE - 10;
    wait_cycle(start);
    read_log("EST_TOTAL_MW", 0, epoch);
    read_log("EST_DYN_MW", 0, epoch);
    read_log("EST_LEAK_MW", 0, epoch);
    read_log("AVG_FAST_MW", 0, epoch);
    read_log("AVG_SHORT_MW", 0, epoch);
    read_log("AVG_LONG_MW", 0, epoch);
    read_log("CAP_GRANT_MW", 0, epoch);
    read_log("CAP_INTEG_LO", 0, epoch);
    read_log("CAP_INTEG_HI", 0, epoch);
    read_log("CAP_HEADROOM", 0, epoch);
    read_log("CAP_STATUS", 0, epoch);
    read_log("ALLOC_FLOOR_SUM_MW", 0, epoch);
    read_log("ALLOC_STATUS", 0, epoch);
    read_log("RESULT_STATUS", 0, epoch);
    for (int k = 0; k < NA; k++) read_log("ALLOC_TARGET", k, epoch);
    note($sformatf("epoch %0d results read", epoch));
    if (env.cycle >= deadline)
      error($sformatf(
            "results of epoch %0d read until cycle %0d, past the next update", epoch, env.cycle));
  endtask

  // Read every result and status word before the first result arrives
  task read_probe();
    read_log("RESULT_STATUS");
    read_log("EST_TOTAL_MW");
    read_log("EST_DYN_MW");
    read_log("EST_LEAK_MW");
    read_log("AVG_FAST_MW");
    read_log("AVG_SHORT_MW");
    read_log("AVG_LONG_MW");
    read_log("CAP_GRANT_MW");
    read_log("CAP_INTEG_LO");
    read_log("CAP_INTEG_HI");
    read_log("CAP_HEADROOM");
    read_log("CAP_STATUS");
    read_log("ALLOC_FLOOR_SUM_MW");
    read_log("ALLOC_STATUS");
    read_status();
  endtask

  // Read the status words of the telemetry checks
  task read_status();
    read_log("IRQ_STATUS");
    read_log("TLM_MISSING_LO");
    read_log("TLM_MISSING_HI");
    read_log("TLM_OOS_LO");
    read_log("TLM_OOS_HI");
  endtask

  // Read the window registers, low word first
  task read_windows();
    read_log("WIN_SHORT_LAST_LO");
    read_log("WIN_SHORT_LAST_HI");
    read_log("WIN_SHORT_NEXT_LO");
    read_log("WIN_SHORT_NEXT_HI");
    read_log("WIN_LONG_LAST_LO");
    read_log("WIN_LONG_LAST_HI");
    read_log("WIN_LONG_NEXT_LO");
    read_log("WIN_LONG_NEXT_HI");
    read_log("LIM_PENDING");
  endtask

  // Tick to give the bench so that a scheduled beat is seen in a timebase cycle
  function longint unsigned tick_of_cycle(longint unsigned cycle);
    return env.tick + (cycle - env.cycle) + 1;
  endfunction

  // Split a line into its fields
  function void split(string text, ref string fields[$]);
    string word;
    fields.delete();
    word = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == "\r") begin
        if (word.len() > 0) fields.push_back(word);
        word = "";
      end else word = {word, string'(text[i])};
    end
    if (word.len() > 0) fields.push_back(word);
  endfunction

  // Start a droop of one code a cycle on the clusters of a mask from the next tick
  function void add_droop(int mask, int depth, int hold);
    droop_t droop;
    droop.start = env.tick + 1;
    droop.clusters = NCLUSTER'(mask);
    droop.depth = depth;
    droop.slope = 1;
    droop.hold = hold;
    droop.recover = 8;
    droop.ring_amp = 0;
    droop.ring_period = 2;
    droop.ring_count = 0;
    env.detector.add_droop(droop);
  endfunction

  // Run one program line: "<cycle> <command> <arguments>"
  task run_line(string text);
    string fields[$];
    longint unsigned at;
    string command;
    int a;
    int b;
    int c;
    bit slverr;
    logic [31:0] value;
    split(text, fields);
    if (fields.size() < 2) begin
      error($sformatf("program line %0d cannot be parsed: %s", line_number, text));
      return;
    end
    at = longint'(fields[0].atoi());
    command = fields[1];
    a = fields.size() > 2 ? fields[2].atoi() : 0;
    b = fields.size() > 3 ? fields[3].atoi() : 0;
    c = fields.size() > 4 ? fields[4].atoi() : 0;
    wait_cycle(at);
    env.log.line($sformatf("EPCMD %0d %s", env.cycle, text.substr(0, text.len() - 2)));
    case (command)
      "W", "WERR": begin
        a = fields[2].atohex();
        value = 32'(fields[3].atohex());
        env.apb.write(14'(a), value, slverr);
        if (command == "W" && slverr)
          error($sformatf("program write 0x%03x = 0x%08x answered PSLVERR", a, value));
        if (command == "WERR" && !slverr)
          error($sformatf("program write 0x%03x = 0x%08x expected PSLVERR, seen none", a, value));
      end
      "ACT": begin
        if (a < 0) foreach (env.cores.activity[core]) env.cores.activity[core] = b;
        else env.cores.activity[a] = b;
      end
      "GATE": env.cores.gated[a] = b[0];
      "SKIP": env.cores.skip_beat[a][b] = 1;
      "OOS": env.schedule_oos_beat(a, tick_of_cycle(longint'(b)));
      "VFAULT": begin
        env.vreg.fault[a] = fault_e'(b);
        env.vreg.fault_extra[a] = c;
      end
      "PFAULT": begin
        env.pll.fault[a] = fault_e'(b);
        env.pll.fault_extra[a] = c;
      end
      "READ_AT": read_at(14'(fields[2].atohex()), longint'(fields[3].atoi()));
      "LOG": read_log(fields[2], b);
      "VGAIN": env.detector.volt_gain = real'(a) / 1000.0;
      "DROOP": add_droop(fields[2].atohex(), b, c);
      "RESULTS": read_results(longint'(a));
      "STATUS": read_status();
      "PROBE": read_probe();
      "WINDOWS": read_windows();
      "END": ;
      default: error($sformatf("program line %0d has unknown command %s", line_number, command));
    endcase
  endtask

  virtual task run();
    int fd;
    string text;
    if (!$value$plusargs("CASE_DIR=%s", program_path)) program_path = ".";
    program_path = {program_path, "/program.txt"};
    fd = $fopen(program_path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", program_path));
      return;
    end
    env.max_ticks = 1024 * longint'(max_epochs) + 20000;
    fork
      sample_ports();
    join_none
    line_number = 0;
    while ($fgets(
        text, fd
    )) begin
      line_number++;
      if (text.len() < 2 || text[0] == "#") continue;
      run_line(text);
    end
    $fclose(fd);
    env.log.line($sformatf("EPEND %0d", env.cycle));
    note($sformatf("program of %0d lines done at cycle %0d", line_number, env.cycle));
  endtask

endclass
