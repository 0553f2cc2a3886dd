// Epoch-loop programs with set counts, currents and thermal codes and a placed regulator acknowledge
virtual class test_spec_loop_base extends test_ep_loop_base;

  // Counts and acknowledge placed by the program
  class spec_hook extends lat_hook;
    int count_value[NCORE][NEVENT];
    bit count_set[NCORE][NEVENT];
    int ack_domain = -1;
    int ack_epoch_cycle;
    bit ack_armed;
    bit ack_waiting;
    bit last_req;
    longint unsigned ack_cycle;
    int acks_placed;

    virtual function void cycle(lat_env env);
      bit req;
      if (env.in_reset) return;

      // Replace the counts after the cores counted the epoch at their strobe
      if (env.cycle % EPOCH_CYCLES == 8)
        for (int c = 0; c < NCORE; c++)
          for (int e = 0; e < NEVENT; e++)
            if (count_set[c][e]) env.cores.counts[c][e] = 16'(count_value[c][e]);

      // Hold the next acknowledge of the regulator back to a cycle of the following epoch
      if (ack_domain < 0) return;
      req = env.vif.vreg_req[ack_domain] === 1'b1;
      if (ack_armed && req && !last_req) begin
        ack_cycle = (env.cycle / EPOCH_CYCLES + 1) * EPOCH_CYCLES + longint'(ack_epoch_cycle);
        env.vreg.fault[ack_domain] = FAULT_MISSING;
        ack_armed = 0;
        ack_waiting = 1;
        env.log.line($sformatf("MARK %0d regulator %0d request at cycle %0d, acknowledge at %0d",
                               env.tick, ack_domain, env.cycle, ack_cycle));
      end
      if (ack_waiting && env.cycle == ack_cycle) begin
        if (!req)
          env.log.error(env.tick, $sformatf(
                        "regulator %0d request fell before its placed acknowledge", ack_domain));
        env.vreg.fault[ack_domain] = FAULT_NONE;
        env.vreg.ack_timer[ack_domain] = 0;
        ack_waiting = 0;
        acks_placed++;
      end
      last_req = req;
    endfunction
  endclass

  spec_hook hook;

  virtual function void configure();
    super.configure();
    hook = new();
    env.hooks.push_back(hook);
  endfunction

  // Run the commands of this class, and pass every other line to the epoch-loop base
  task run_spec_line(string text);
    string fields[$];
    int a;
    int b;
    int c;
    split(text, fields);
    if (fields.size() < 2 || !(fields[1] inside {"COUNT", "CUR", "THERM", "VACKAT"})) begin
      run_line(text);
      return;
    end
    a = fields.size() > 2 ? fields[2].atoi() : 0;
    b = fields.size() > 3 ? fields[3].atoi() : 0;
    c = fields.size() > 4 ? fields[4].atoi() : 0;
    wait_cycle(longint'(fields[0].atoi()));
    env.log.line($sformatf("EPCMD %0d %s", env.cycle, text.substr(0, text.len() - 2)));
    case (fields[1])
      "COUNT": begin
        for (int core = 0; core < NCORE; core++)
          for (int e = 0; e < NEVENT; e++)
            if ((a < 0 || a == core) && (b < 0 || b == e)) begin
              hook.count_set[core][e] = 1;
              hook.count_value[core][e] = c;
            end
      end
      "CUR": begin
        env.adc.forced[a] = b >= 0;
        env.adc.forced_value[a] = b;
      end
      "THERM": begin
        // Hold the cluster temperature still, so that every later code is the one given
        env.cores.tau_cycles = 1.0e18;
        for (int k = 0; k < NCLUSTER; k++)
          if (a < 0 || a == k) env.cores.temp_c[k] = real'(b) / 4.0;
      end
      "VACKAT": begin
        hook.ack_domain = a;
        hook.ack_epoch_cycle = b;
        hook.ack_armed = 1;
        hook.last_req = env.vif.vreg_req[a] === 1'b1;
      end
      default: ;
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
    while ($fgets(text, fd)) begin
      line_number++;
      if (text.len() < 2 || text[0] == "#") continue;
      run_spec_line(text);
    end
    $fclose(fd);
    if (hook.ack_armed || hook.ack_waiting)
      error($sformatf("the placed acknowledge of regulator %0d was not given", hook.ack_domain));
    env.log.line($sformatf("EPEND %0d", env.cycle));
    note($sformatf("program of %0d lines done at cycle %0d, %0d acknowledges placed", line_number,
                   env.cycle, hook.acks_placed));
  endtask

endclass
