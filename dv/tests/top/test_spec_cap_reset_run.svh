// Capping run cut by reset

// The program holds several segments, each ended by a RESET line, and the cycles of every
// segment count from its own reset release. A READS line names the setup cycle of its
// first read, and its reads follow back to back.
class test_spec_cap_reset_run extends test_ep_alloc_reset;

  // Read a list of registers from a setup cycle and log each with its own setup cycle
  task read_list(longint unsigned first, string fields[$]);
    logic [13:0] addrs[$];
    string names[$];
    int elements[$];
    logic [31:0] values[$];
    bit errors[$];
    longint unsigned setups[$];
    int colon;
    string name;
    int element;

    // Split each NAME or NAME:ELEMENT field
    for (int i = 2; i < fields.size(); i++) begin
      name = fields[i];
      element = 0;
      colon = -1;
      for (int k = 0; k < name.len(); k++) if (name[k] == ":") colon = k;
      if (colon > 0) begin
        element = name.substr(colon + 1, name.len() - 1).atoi();
        name = name.substr(0, colon - 1);
      end
      if (reg_index(name) < 0) begin
        error($sformatf("program line %0d reads unknown register %s", line_number, name));
        return;
      end
      names.push_back(name);
      elements.push_back(element);
      addrs.push_back(14'(reg_addr(name, element)));
    end
    if (env.in_reset || env.tick + 1 > env.reset_release_tick + first) begin
      error($sformatf("reads planned from cycle %0d, but the segment is already at cycle %0d",
                      first, env.cycle));
      return;
    end

    env.apb.read_list(addrs, env.reset_release_tick + first, values, errors, setups);
    foreach (values[i])
      env.log.line($sformatf("RAT %0d %s %0d %08x %0d", setups[i] - env.reset_release_tick,
                             names[i], elements[i], values[i], errors[i]));
  endtask

  virtual task run();
    int fd;
    string text;
    string fields[$];
    int segments;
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

    // Run the lines in order, taking the reset and the placed reads here
    line_number = 0;
    segments = 1;
    while ($fgets(text, fd)) begin
      line_number++;
      if (text.len() < 2 || text[0] == "#") continue;
      split(text, fields);
      if (fields.size() == 4 && fields[1] == "RESET") begin
        reset_segment(longint'(fields[0].atoi()), fields[2].atoi(), fields[3]);
        segments++;
      end else if (fields.size() > 2 && fields[1] == "READS") begin
        read_list(longint'(fields[0].atoi()), fields);
        note($sformatf("%0d reads placed from cycle %0d of segment %0d", fields.size() - 2,
                       fields[0].atoi(), segments - 1));
      end else run_line(text);
    end
    $fclose(fd);
    env.log.line($sformatf("EPEND %0d", env.cycle));
    note($sformatf("program of %0d lines in %0d segments done at cycle %0d", line_number,
                   segments, env.cycle));
  endtask

endclass
