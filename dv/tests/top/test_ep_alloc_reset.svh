// Allocator run cut by reset

// The program holds several segments, each ended by a RESET line, and the cycles of every
// segment count from its own reset release
class test_ep_alloc_reset extends test_ep_loop_base;

  virtual function void configure();
    super.configure();
    max_epochs = 400;
  endfunction

  // Read every allocator target and log it against epoch 0
  task read_targets();
    for (int k = 0; k < NA; k++) read_log("ALLOC_TARGET", k, 0);
  endtask

  // Hold reset from a cycle of this segment for some cycles, then wait for cycle 0
  task reset_segment(longint unsigned at, int cycles);
    longint unsigned reset_tick;
    reset_tick = env.reset_release_tick + at;
    if (env.in_reset || env.tick + 2 > reset_tick) begin
      error($sformatf("reset planned for cycle %0d, but the segment is already at cycle %0d",
                      at, env.cycle));
      return;
    end
    env.wait_tick(reset_tick - 2);
    env.log.line($sformatf("EPEND %0d", env.cycle));
    env.reset_at(reset_tick, cycles);
    env.wait_tick(reset_tick + longint'(cycles));
    if (env.in_reset || env.cycle != 0) error("reset release not seen where planned");
    note($sformatf("reset held in cycles %0d to %0d of the segment, new segment starts", at,
                   at + longint'(cycles) - 1));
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

    // Run the lines in order, taking the two commands of this test here
    line_number = 0;
    segments = 1;
    while ($fgets(text, fd)) begin
      line_number++;
      if (text.len() < 2 || text[0] == "#") continue;
      split(text, fields);
      if (fields.size() == 3 && fields[1] == "RESET") begin
        reset_segment(longint'(fields[0].atoi()), fields[2].atoi());
        segments++;
      end else if (fields.size() == 2 && fields[1] == "TARGETS") begin
        wait_cycle(longint'(fields[0].atoi()));
        read_targets();
      end else run_line(text);
    end
    $fclose(fd);
    env.log.line($sformatf("EPEND %0d", env.cycle));
    note($sformatf("program of %0d lines in %0d segments done at cycle %0d", line_number,
                   segments, env.cycle));
  endtask

endclass
