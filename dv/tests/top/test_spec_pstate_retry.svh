// PLL retry while its P-state command waits

// The program sets the PLL lock and drop latencies and picks one PLL whose device keeps its
// acknowledge up for some cycles after its first request falls, so that the Fall phase
// times out and the request is retried.
class test_spec_pstate_retry extends test_spec_loop_base;

  // Acknowledge held after the first fall of one PLL request
  class hold_hook extends lat_hook;
    int domain = -1;
    int hold_cycles;
    int left;
    bit armed;
    bit last_req;
    int holds;

    virtual function void cycle(lat_env env);
      bit req;
      if (env.in_reset || domain < 0) return;
      req = env.vif.pll_req[domain] === 1'b1;

      // Keep the acknowledge up while the hold runs, then let the device drop it
      if (left > 0) begin
        left--;
        if (left == 0) begin
          env.pll.fault[domain] = FAULT_NONE;
          env.log.line($sformatf("MARK %0d PLL %0d hold ends at cycle %0d", env.tick, domain,
                                 env.cycle));
        end
      end
      if (armed && last_req && !req && env.pll.ack[domain]) begin
        env.pll.fault[domain] = FAULT_STUCK_HIGH;
        left = hold_cycles;
        armed = 0;
        holds++;
        env.log.line($sformatf("MARK %0d PLL %0d request fell at cycle %0d, acknowledge held %0d cycles",
                               env.tick, domain, env.cycle, hold_cycles));
      end
      last_req = req;
    endfunction
  endclass

  hold_hook holder;

  virtual function void configure();
    super.configure();
    holder = new();
    env.hooks.push_back(holder);
  endfunction

  virtual task run();
    int fd;
    string text;
    string fields[$];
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

    // Take the latency and hold lines here, every other line as in the base
    line_number = 0;
    while ($fgets(text, fd)) begin
      line_number++;
      if (text.len() < 2 || text[0] == "#") continue;
      split(text, fields);
      if (fields.size() == 4 && fields[1] == "PLLTIME") begin
        wait_cycle(longint'(fields[0].atoi()));
        env.pll.lock_cycles = fields[2].atoi();
        env.pll.drop_latency = fields[3].atoi();
        env.log.line($sformatf("EPCMD %0d %s", env.cycle, text.substr(0, text.len() - 2)));
      end else if (fields.size() == 4 && fields[1] == "PHOLD") begin
        wait_cycle(longint'(fields[0].atoi()));
        holder.domain = fields[2].atoi();
        holder.hold_cycles = fields[3].atoi();
        holder.armed = 1;
        holder.last_req = env.vif.pll_req[holder.domain] === 1'b1;
        env.log.line($sformatf("EPCMD %0d %s", env.cycle, text.substr(0, text.len() - 2)));
      end else run_spec_line(text);
    end
    $fclose(fd);
    if (holder.domain >= 0 && holder.holds != 1)
      error($sformatf("the acknowledge of PLL %0d was held %0d times, the program asks for one",
                      holder.domain, holder.holds));
    env.log.line($sformatf("EPEND %0d", env.cycle));
    note($sformatf("program of %0d lines done at cycle %0d", line_number, env.cycle));
  endtask

endclass
