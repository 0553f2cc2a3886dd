// Allocator run cut by reset

// The program holds several segments, each ended by a RESET line, and the cycles of every
// segment count from its own reset release
class test_ep_alloc_reset extends test_ep_loop_base;

  // Grant and publish cycles, planned from the schedule and seen at o_irq
  int planned_grant = -1;
  int planned_publish = -1;
  int seen_grant = -1;
  int seen_publish = -1;
  string watching = "";

  virtual function void configure();
    super.configure();
    max_epochs = 400;
  endfunction

  // Read every allocator target and log it against epoch 0
  task read_targets();
    for (int k = 0; k < NA; k++) read_log("ALLOC_TARGET", k, 0);
  endtask

  // Watch o_irq for the grant or the publish from this cycle on
  function void watch(string name, int planned);
    case (name)
      "GRANT": planned_grant = planned;
      "PUBLISH": planned_publish = planned;
      default: begin
        error($sformatf("program line %0d watches for unknown %s", line_number, name));
        return;
      end
    endcase
    watching = name;
  endfunction

  // Take the epoch cycle of the watched event from the next rise of o_irq
  // The rise is sampled one cycle after the event, the same rule the post script applies to
  // the log.
  task watch_irq();
    logic last_irq;
    int seen;
    last_irq = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      if (env.in_reset || env.vif.rst_n !== 1'b1 || env.cycle == 0) begin
        last_irq = 1'b0;
        continue;
      end
      if (env.vif.irq === 1'b1 && last_irq === 1'b0 && watching != "") begin
        seen = int'((env.cycle - 1) % EPOCH_CYCLES);
        if (watching == "GRANT") seen_grant = seen;
        else seen_publish = seen;
        note($sformatf("%s seen at epoch cycle %0d, planned at %0d", watching.tolower(), seen,
                       (watching == "GRANT") ? planned_grant : planned_publish));
        watching = "";
      end
      last_irq = env.vif.irq;
    end
  endtask

  // Cycles by which the schedule moves a reset placed from the grant or the publish
  function int schedule_shift(string name, int planned, int seen);
    if (planned < 0 || seen < 0) begin
      error($sformatf("a reset is placed from the %s, but its cycle %s", name,
                      planned < 0 ? "was not planned" : "was not seen at o_irq"));
      return 0;
    end
    return seen - planned;
  endfunction

  // Hold reset from a cycle of this segment for some cycles, then wait for cycle 0
  task reset_segment(longint unsigned at, int cycles, string placed);
    longint unsigned reset_tick;
    case (placed)
      "GRANT": at = longint'(longint'(at) + schedule_shift("grant", planned_grant, seen_grant));
      "PUBLISH":
      at = longint'(longint'(at) + schedule_shift("publish", planned_publish, seen_publish));
      "FIXED": ;
      default: error($sformatf("reset placed from unknown %s", placed));
    endcase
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
      watch_irq();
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
      end else if (fields.size() == 4 && fields[1] == "WATCH") begin
        wait_cycle(longint'(fields[0].atoi()));
        watch(fields[2], fields[3].atoi());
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
