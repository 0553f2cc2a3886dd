// Allocator run cut by reset

// The program holds several segments, each ended by a RESET line, and the cycles of every
// segment count from its own reset release
class test_ep_alloc_reset extends test_ep_loop_base;

  int planned_publish = -1;
  int measured_publish = -1;

  virtual function void configure();
    super.configure();
    max_epochs = 400;
  endfunction

  // Read every allocator target and log it against epoch 0
  task read_targets();
    for (int k = 0; k < NA; k++) read_log("ALLOC_TARGET", k, 0);
  endtask

  // Take the publish cycle from the first interrupt rise after cycle 0
  // The first segment sets the floor-limit interrupt on its first result, and the rise is
  // sampled one cycle after the publish, the same rule the post script applies to the log.
  task watch_publish();
    forever begin
      @(posedge env.vif.clk);
      if (env.in_reset || env.vif.rst_n !== 1'b1 || env.cycle == 0) continue;
      if (env.vif.irq === 1'b1) begin
        measured_publish = int'((env.cycle - 1) % EPOCH_CYCLES);
        note($sformatf("publish seen at epoch cycle %0d, planned at %0d", measured_publish,
                       planned_publish));
        break;
      end
    end
  endtask

  // Hold reset from a cycle of this segment for some cycles, then wait for cycle 0
  task reset_segment(longint unsigned at, int cycles, string placed);
    longint unsigned reset_tick;
    if (placed == "GRANT") begin
      if (planned_publish < 0 || measured_publish < 0) begin
        error($sformatf("reset at cycle %0d is placed from the grant, but the publish cycle %s",
                        at, planned_publish < 0 ? "was not planned" : "was not measured"));
      end else at = longint'(longint'(at) + measured_publish - planned_publish);
    end else if (placed != "FIXED") error($sformatf("reset placed from unknown %s", placed));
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
      watch_publish();
    join_none

    // Run the lines in order, taking the three commands of this test here
    line_number = 0;
    segments = 1;
    while ($fgets(text, fd)) begin
      line_number++;
      if (text.len() < 2 || text[0] == "#") continue;
      split(text, fields);
      if (fields.size() == 4 && fields[1] == "RESET") begin
        reset_segment(longint'(fields[0].atoi()), fields[2].atoi(), fields[3]);
        segments++;
      end else if (fields.size() == 4 && fields[1] == "SCHEDULE") begin
        planned_publish = fields[3].atoi();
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
