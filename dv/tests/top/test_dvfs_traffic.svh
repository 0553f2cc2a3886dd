// Sustained DVFS traffic
class test_dvfs_traffic extends test_ep_loop_base;

  virtual function void configure();
    super.configure();
    max_epochs = 120;
  endfunction

  // Log a DVFS register read with the timebase cycle of its setup phase
  task read_setup(string reg_name, int element = 0);
    logic [31:0] value;
    longint unsigned setup;
    read(reg_name, value, element);
    setup = env.apb.last_setup_tick - env.reset_release_tick;
    env.log.line($sformatf("DV_RD %0d %s %0d %08x", setup, reg_name, element, value));
  endtask

  bit idle_reached;

  // Wait until DVFS_STATUS reads idle, with a bound in cycles
  task wait_idle(int limit, bit must_reach);
    logic [31:0] value;
    longint unsigned start;
    start = env.cycle;
    idle_reached = 0;
    forever begin
      read("DVFS_STATUS", value);
      if (!value[0]) begin
        idle_reached = 1;
        return;
      end
      if (env.cycle - start > longint'(limit)) break;
      env.wait_cycles(8);
    end
    if (must_reach)
      error($sformatf("DVFS_STATUS still busy %0d cycles after the sequencer was stopped", limit));
    else note($sformatf("DVFS_STATUS still busy after %0d cycles, table write left out", limit));
  endtask

  // Write the table entry it already holds, so that a write that is wrongly served changes nothing
  task write_vf_same(int entry, string why);
    bit slverr;
    logic [31:0] word;
    word = {16'h0, env.safety.vf[entry].vcode, env.safety.vf[entry].fcode};
    env.apb.write(14'(reg_addr("DVFS_VF", entry)), word, slverr);
    env.log.line($sformatf(
                 "DV_VF %0d %s %0d", env.apb.last_tick - env.reset_release_tick, why, slverr));
  endtask

  // Stop the sequencer while a handshake is in flight and try a table write
  task vf_write_busy(int entry, int limit);
    bit slverr;
    int waited;
    while (env.vif.vreg_req == '0 && env.vif.pll_req == '0 && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.vif.vreg_req == '0 && env.vif.pll_req == '0) begin
      note("no handshake in flight for the busy table write");
      env.log.line($sformatf("DV_VF %0d none 0", env.cycle));
      return;
    end
    env.apb.write(14'(reg_addr("DVFS_CTRL")), 32'h0, slverr);
    write_vf_same(entry, "busy");
    env.apb.write(14'(reg_addr("DVFS_CTRL")), 32'h1, slverr);
  endtask

  // Run the commands of this test, and hand the others to the base
  virtual task run_dvfs_line(string text);
    string fields[$];
    split(text, fields);
    if (fields.size() < 2) begin
      run_line(text);
      return;
    end
    case (fields[1])
      "IDLE", "TRY_IDLE", "ERRS", "IDX", "REPAIR", "DOMAIN_ERROR_VF", "VF_BUSY": ;
      default: begin
        run_line(text);
        return;
      end
    endcase
    wait_cycle(longint'(fields[0].atoi()));
    env.log.line($sformatf("EPCMD %0d %s", env.cycle, text.substr(0, text.len() - 2)));
    case (fields[1])
      "IDLE": wait_idle(fields[2].atoi(), 1);
      "TRY_IDLE": wait_idle(fields[2].atoi(), 0);
      "ERRS": begin
        read_setup("DVFS_VREG_ERR_LO");
        read_setup("DVFS_VREG_ERR_HI");
        read_setup("DVFS_PLL_ERR_LO");
        read_setup("DVFS_PLL_ERR_HI");
        read_setup("IRQ_STATUS");
      end
      "IDX": begin
        for (int d = 0; d < NV; d++) read_setup("DVFS_VIDX", d);
        for (int f = 0; f < NF; f++) read_setup("DVFS_FIDX", f);
      end
      "REPAIR": begin
        for (int d = 0; d < NV; d++) env.vreg.fault[d] = FAULT_NONE;
        for (int f = 0; f < NF; f++) env.pll.fault[f] = FAULT_NONE;
      end
      "DOMAIN_ERROR_VF": if (idle_reached) write_vf_same(fields[2].atoi(), "error");
      "VF_BUSY": vf_write_busy(fields[2].atoi(), fields[3].atoi());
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
    while ($fgets(
        text, fd
    )) begin
      line_number++;
      if (text.len() < 2 || text[0] == "#") continue;
      run_dvfs_line(text);
    end
    $fclose(fd);
    env.log.line($sformatf("EPEND %0d", env.cycle));
    note($sformatf(
         "program of %0d lines done at cycle %0d, %0d P-state landings at the ports, %0d handshakes",
         line_number,
         env.cycle,
         env.ports.ps_landings,
         env.handshake_checks
         ));
  endtask

endclass
