// Long run of seeded droops with window boundary checks
class test_long_run extends test_drp_base;

  longint unsigned cycles = 10000000;
  int events = 10000;
  lat_rng pick;
  lat_rng drain_pick;
  longint unsigned short_next;
  longint unsigned long_next;
  int short_len;
  int long_len;
  int short_pending_len;
  int long_pending_len;
  bit commit_pending;
  longint unsigned boundaries_checked;
  longint unsigned events_seen;
  longint unsigned entries_drained;
  longint unsigned drains;

  virtual function void configure();
    droop_t droop;
    longint unsigned start;
    longint unsigned spacing;
    int kind;
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("EVENTS=%d", events));
    pick = new(env.seed ^ 64'h10);
    drain_pick = new(env.seed ^ 64'h20);
    env.max_ticks = cycles + 100000;
    env.detector.noise_amp = 0;
    env.adc.enable = 0;
    env.therm_enable = 0;

    // Spread the droops evenly with random jitter, some package-wide
    spacing = (cycles - 20000) / longint'(events);
    for (int i = 0; i < events; i++) begin
      start = 10000 + longint'(i) * spacing + longint'(pick.range(0, int'(spacing / 2)));
      kind  = pick.range(0, 19);
      if (kind < 12) droop = env.detector.random_droop(start, 16'(1) << pick.range(0, 15), 30);
      else if (kind < 17)
        droop = env.detector.random_droop(start, 16'hF << (4 * pick.range(0, 3)), 30);
      else droop = env.detector.random_droop(start, 16'hFFFF, 30);
      env.detector.add_droop(droop);
    end
  endfunction

  function longint unsigned tick_of(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  task read64(string name, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    string word;
    word = {name, "_LO"};
    read(word, low);
    word = {name, "_HI"};
    read(word, high);
    value = {high, low};
  endtask

  // Check one window after its boundary and compute the next one
  task check_boundary(string window, longint unsigned boundary, int length);
    longint unsigned last;
    longint unsigned next;
    string word;
    word = {"WIN_", window, "_LAST"};
    read64(word, last);
    word = {"WIN_", window, "_NEXT"};
    read64(word, next);
    boundaries_checked++;
    if (last != boundary || next != boundary + 1024 * longint'(length))
      error($sformatf(
            "%s window: last %0d next %0d, expected %0d and %0d",
            window,
            last,
            next,
            boundary,
            boundary + 1024 * longint'(length)
            ));
  endtask

  // Change the window lengths now and then through a commit
  task maybe_commit();
    logic [31:0] pending;
    if (commit_pending || !pick.chance(3)) return;
    read("LIM_PENDING", pending);
    if (pending[2:0] != 0) return;
    short_pending_len = pick.range(1, 6);
    long_pending_len  = pick.range(short_pending_len, 20);
    write("WIN_SHORT_LEN", 32'(short_pending_len));
    write("WIN_LONG_LEN", 32'(long_pending_len));
    write("LIM_COMMIT", 1);
    commit_pending = 1;
    note($sformatf("committed window lengths %0d and %0d", short_pending_len, long_pending_len));
  endtask

  // Read the event log until VALID is low, then the drop count and the overflow bit
  task drain_log();
    logic [31:0] value;
    logic [31:0] stamp;
    int entries;
    entries = 0;
    do begin
      read("DRP_EVENT_LOG", value);
      if (value[31]) begin
        entries++;
        read("DRP_EVENT_TS_LO", stamp);
        read("DRP_EVENT_TS_HI", stamp);
      end
    end while (value[31] && entries <= 40);
    if (entries > 32) error($sformatf("drained %0d entries from a 32-entry log", entries));
    entries_drained += longint'(entries);
    drains++;
    read("DRP_EVENT_DROPPED", value);
    if (value != 0 && drain_pick.chance(200)) write("DRP_EVENT_DROPPED", 0);
    read("IRQ_STATUS", value);
    if (value[10]) write("IRQ_STATUS", 32'h400);
  endtask

  // Settings writes and DVFS targets in the background
  task traffic();
    write("DVFS_CTRL", 1);
    forever begin
      env.wait_cycles(pick.range(20000, 60000));
      case (pick.range(
          0, 3
      ))
        0: thresh(pick.range(0, 15), pick.range(28, 36), pick.range(0, 44));
        1: write("DRP_RELEASE_DWELL", 32'(pick.range(1, 12)));
        2: write("DRP_SCOPE", 32'(pick.range(0, 1)));
        default: write("DRP_FILTER", 32'(pick.range(0, 1)));
      endcase
    end
  endtask

  virtual task run();
    longint unsigned next_report;
    longint unsigned boundary;
    bit short_first;
    real started;
    short_len  = int'(reset_value("WIN_SHORT_LEN"));
    long_len   = int'(reset_value("WIN_LONG_LEN"));
    short_next = 1024 * longint'(short_len);
    long_next  = 1024 * longint'(long_len);
    write("DRP_RELEASE_DWELL", 6);
    note($sformatf("%0d droops over %0d cycles", events, cycles));
    fork
      traffic();
    join_none
    next_report = 1000000;
    while (env.cycle < cycles) begin
      // Visit the nearer boundary a few cycles after it
      short_first = short_next <= long_next;
      boundary = short_first ? short_next : long_next;
      if (boundary + 8 >= cycles) break;
      env.wait_tick(tick_of(boundary + 4));

      // A pending commit applies at each window's boundary
      if (short_first) begin
        if (commit_pending && short_pending_len != 0) begin
          short_len = short_pending_len;
          short_pending_len = 0;
        end
        check_boundary("SHORT", boundary, short_len);
        short_next = boundary + 1024 * longint'(short_len);
      end
      if (long_next == boundary) begin
        if (commit_pending && long_pending_len != 0) begin
          long_len = long_pending_len;
          long_pending_len = 0;
        end
        check_boundary("LONG", boundary, long_len);
        long_next = boundary + 1024 * longint'(long_len);
      end
      if (commit_pending && short_pending_len == 0 && long_pending_len == 0) commit_pending = 0;
      if (drain_pick.chance(500)) drain_log();
      if (env.cycle + 3000 < short_next && env.cycle + 3000 < long_next) maybe_commit();

      if (env.cycle >= next_report) begin
        note($sformatf(
             "cycle %0d: %0d droops started, %0d throttle changes, %0d boundaries checked, %0d safety checks, %0d log entries drained",
             env.cycle,
             env.detector.events_started,
             env.ports.thr_changes,
             boundaries_checked,
             env.safety.checks,
             entries_drained
             ));
        next_report += 1000000;
      end
    end
    env.wait_tick(tick_of(cycles));
    drain_log();
    note($sformatf(
         "done: %0d droops, %0d throttle changes, %0d window boundaries on their cycles, %0d log entries in %0d drains",
         env.detector.events_started,
         env.ports.thr_changes,
         boundaries_checked,
         entries_drained,
         drains
         ));
    if (env.detector.events_started < longint'(events)) error("not every planned droop ran");
  endtask

endclass
