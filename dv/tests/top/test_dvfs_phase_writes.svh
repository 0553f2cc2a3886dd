// DVFS timeouts and request gap written inside a phase

// Record the request edges of two ports, and hold the acknowledge of one PLL after its request
// falls
class dvfs_edge_watch extends lat_hook;
  int vreg_port;
  int pll_port;
  int hold = 150;
  bit late_drop;
  int low_cycles;
  bit vreg_last;
  bit pll_last;
  longint unsigned vreg_rises[$];
  longint unsigned vreg_falls[$];
  longint unsigned pll_rises[$];
  longint unsigned pll_falls[$];

  virtual function void cycle(lat_env env);
    bit vreg_now;
    bit pll_now;
    if (env.in_reset) begin
      vreg_last = 0;
      pll_last = 0;
      return;
    end
    vreg_now = env.vif.vreg_req[vreg_port] === 1'b1;
    pll_now = env.vif.pll_req[pll_port] === 1'b1;
    if (vreg_now && !vreg_last) vreg_rises.push_back(env.tick);
    if (!vreg_now && vreg_last) vreg_falls.push_back(env.tick);
    if (pll_now && !pll_last) pll_rises.push_back(env.tick);
    if (!pll_now && pll_last) pll_falls.push_back(env.tick);
    vreg_last = vreg_now;
    pll_last = pll_now;

    // Keep the acknowledge up for hold cycles after the request falls, then let it drop
    if (!late_drop) return;
    if (pll_now) begin
      env.pll.fault[pll_port] = FAULT_STUCK_HIGH;
      low_cycles = 0;
    end else if (++low_cycles >= hold) env.pll.fault[pll_port] = FAULT_NONE;
  endfunction
endclass

class test_dvfs_phase_writes extends test_drp_base;

  localparam int LATE = -1;
  localparam int LAST = -2;

  int vreg_port;
  int fall_port;
  int held_port;
  int gap;
  int vreg_timeout;
  int pll_timeout;
  int vreg_rounds;
  string below;
  dvfs_edge_watch watch;

  virtual function void configure();
    vreg_port = 1 % NV;
    fall_port = 3 * F_PER_V;
    held_port = 2 * F_PER_V;
    if (!$value$plusargs("BELOW=%s", below)) below = "";
    env.adc.enable = 0;
    env.max_ticks = 64 * 1024;
    watch = new();
    watch.vreg_port = vreg_port;
    watch.pll_port = fall_port;
    watch.late_drop = 1;
    env.hooks.push_back(watch);

    // One regulator never acknowledges, so it times out in Rise and waits in Gap
    env.vreg.fault[vreg_port] = FAULT_MISSING;

    // Every device starts at P-state 0
    for (int d = 0; d < NV; d++) begin
      env.vreg.volt_code[d] = real'(reset_value("DVFS_VF", 0) >> 8 & 32'hFF);
      env.vreg.target[d] = int'(reset_value("DVFS_VF", 0) >> 8 & 32'hFF);
    end
    for (int f = 0; f < NF; f++) begin
      env.pll.freq_code[f] = int'(reset_value("DVFS_VF", 0) & 32'hFF);
      env.pll.freq_pending[f] = env.pll.freq_code[f];
    end
  endfunction

  // Whether the writes below the elapsed count run in a phase (rise, fall, low, gap, reset)
  function bit below_on(string phase);
    for (int i = 0; i + phase.len() <= below.len(); i++)
      if (below.substr(i, i + phase.len() - 1) == phase) return 1;
    return 0;
  endfunction

  // Tick of a cycle after reset release
  function longint unsigned at_cycle(longint unsigned cycle);
    return env.reset_release_tick + cycle;
  endfunction

  function int current(string name);
    if (name == "DVFS_REQ_GAP") return gap;
    return name == "DVFS_VREG_TIMEOUT" ? vreg_timeout : pll_timeout;
  endfunction

  // Write a timing register so that the value is in force from a given tick
  task write_from(string name, int value, longint unsigned from, string what);
    note($sformatf("%s: %s = %0d in force from cycle %0d", what, name, value,
                   from - env.reset_release_tick));
    write(name, value, 0, 0, from - 2);
    if (name == "DVFS_REQ_GAP") gap = value;
    if (name == "DVFS_VREG_TIMEOUT") vreg_timeout = value;
    if (name == "DVFS_PLL_TIMEOUT") pll_timeout = value;
  endtask

  // Write inside a phase entered in a given tick: in force after an elapsed count, in force in
  // the last cycle of the present value (LAST), or with the access phase in that cycle (LATE).
  // A write below the elapsed count moves to half its value when that phase is left out.
  task write_in_phase(string name, int value, longint unsigned entry, int elapsed, string phase);
    int last;
    last = current(name);
    if (elapsed == LATE) write_from(name, value, entry + last, {phase, ", access in the last cycle"});
    else if (elapsed == LAST) write_from(name, value, entry + last - 1, {phase, ", last cycle"});
    else if (elapsed > value && !below_on(phase))
      write_from(name, value, entry + value / 2 - 1, {phase, ", moved above the elapsed count"});
    else write_from(name, value, entry + elapsed - 1, phase);
  endtask

  // Wait until an edge list holds more than a count, and return that edge
  task wait_edge(ref longint unsigned edges[$], input int count, input string what,
                 output longint unsigned at);
    for (int i = 0; i < 4096 && edges.size() <= count; i++) env.wait_cycles(1);
    at = edges.size() > count ? edges[count] : env.tick;
    if (edges.size() <= count) error($sformatf("no %s", what));
  endtask

  // Wait for an error flag and clear it, returning the tick of the access phase
  task clear_error(bit pll, int index, output longint unsigned access);
    logic [31:0] value;
    string word;
    word = {pll ? "DVFS_PLL_ERR" : "DVFS_VREG_ERR", index < 32 ? "_LO" : "_HI"};
    for (int i = 0; i < 128; i++) begin
      read(word, value);
      if (value[index%32]) break;
      env.wait_cycles(16);
    end
    if (!value[index%32]) error($sformatf("%s %0d did not fail", pll ? "PLL" : "regulator", index));
    write(word, 32'h1 << (index % 32));
    access = env.apb.last_tick;
  endtask

  // Reset, enable the sequencer in the reset gap and restore the reset timings
  task restart(int held_cycles);
    env.pll.fault[held_port] = FAULT_HELD_THROUGH_RESET;
    env.pll.fault_extra[held_port] = held_cycles;
    watch.vreg_rises.delete();
    watch.vreg_falls.delete();
    watch.pll_rises.delete();
    watch.pll_falls.delete();
    env.reset(8);
    write("DVFS_CTRL", 1);
    gap = int'(reset_value("DVFS_REQ_GAP"));
    vreg_timeout = int'(reset_value("DVFS_VREG_TIMEOUT"));
    pll_timeout = int'(reset_value("DVFS_PLL_TIMEOUT"));
  endtask

  // Wait for the boot request of the held PLL, which ends its Low phase
  task wait_held_boot();
    for (int i = 0; i < 4096 && env.vif.pll_req[held_port] !== 1'b1; i++) env.wait_cycles(1);
    if (env.vif.pll_req[held_port] !== 1'b1)
      error($sformatf("PLL %0d raised no boot request", held_port));
    note($sformatf("PLL %0d boot request at cycle %0d", held_port, env.cycle));
    env.wait_cycles(64);
  endtask

  // A round of the missing regulator: writes in its Rise, Gap and retry, then in the Gap
  // after the clear. A value of 0 leaves that phase alone.
  task regulator_round(int rise_value, int rise_at, int gap_value, int gap_at, int retry_value,
                       int retry_at, int clear_value, int clear_at);
    longint unsigned start;
    longint unsigned fall;
    longint unsigned retry;
    longint unsigned access;
    int count;

    // Each round of the regulator raises a start and a retry
    count = 2 * vreg_rounds++;
    wait_edge(watch.vreg_rises, count, "regulator start", start);
    if (rise_value > 0) write_in_phase("DVFS_VREG_TIMEOUT", rise_value, start, rise_at, "rise");
    wait_edge(watch.vreg_falls, count, "regulator timeout", fall);
    if (gap_value > 0) write_in_phase("DVFS_REQ_GAP", gap_value, fall, gap_at, "gap");
    wait_edge(watch.vreg_rises, count + 1, "regulator retry", retry);
    if (retry_value > 0) write_in_phase("DVFS_VREG_TIMEOUT", retry_value, retry, retry_at, "rise");
    wait_edge(watch.vreg_falls, count + 1, "regulator second timeout", fall);
    clear_error(0, vreg_port, access);
    if (clear_value > 0) write_in_phase("DVFS_REQ_GAP", clear_value, access + 1, clear_at, "gap");
  endtask

  // A round of the late PLL: a write in the Fall of its fresh handshake, which the retry after
  // the gap shows
  task fall_round(int value, int at);
    longint unsigned access;
    longint unsigned fall;
    int count;
    clear_error(1, fall_port, access);
    count = watch.pll_falls.size();
    wait_edge(watch.pll_falls, count, "PLL acknowledge", fall);
    write_in_phase("DVFS_PLL_TIMEOUT", value, fall, at, "fall");
    wait_edge(watch.pll_rises, watch.pll_rises.size(), "PLL retry", fall);
    wait_edge(watch.pll_falls, count + 1, "PLL retry acknowledge", fall);
  endtask

  virtual task run();
    longint unsigned start;
    gap = int'(reset_value("DVFS_REQ_GAP"));
    note($sformatf("regulator %0d never acknowledges, PLL %0d drops %0d cycles late, PLL %0d holds its acknowledge through reset",
                   vreg_port, fall_port, watch.hold, held_port));
    note($sformatf("writes below the elapsed count in: %s", below == "" ? "none" : below));

    // Raise the gap in the last cycle of the reset gap, and shorten the timeouts
    write("DVFS_CTRL", 1);
    write_from("DVFS_VREG_TIMEOUT", 200, at_cycle(8), "reset gap");
    write_from("DVFS_PLL_TIMEOUT", 60, at_cycle(12), "reset gap");
    write_in_phase("DVFS_REQ_GAP", 430, at_cycle(0), LAST, "reset");
    dvfs_uniform(0);

    // Regulator rounds: raised, lowered, lowered below the elapsed count, last-cycle writes
    regulator_round(320, 61, 600, 101, 150, 101, 500, 201);
    regulator_round(60, 101, 300, 401, 200, LAST, 259, 281);
    regulator_round(400, LATE, 350, LAST, 0, 0, 300, LATE);
    regulator_round(100, 51, 400, LATE, 0, 0, 450, 101);
    wait_edge(watch.vreg_rises, 2 * vreg_rounds, "regulator start after the last clear", start);

    // PLL rounds in Fall, with the PLL failed in its boot handshake
    fall_round(100, 21);
    fall_round(70, 31);
    fall_round(40, 61);
    fall_round(120, LAST);
    fall_round(60, LATE);

    // Reset gap lowered, and a Low timeout lowered
    restart(650);
    write_in_phase("DVFS_REQ_GAP", 259, at_cycle(0), 273, "reset");
    write_in_phase("DVFS_PLL_TIMEOUT", 300, at_cycle(below_on("reset") ? 273 : 259), 51, "low");
    wait_held_boot();

    // Reset gap written in its last cycle, and a Low timeout lowered below the elapsed count
    restart(900);
    write_in_phase("DVFS_REQ_GAP", 500, at_cycle(0), LATE, "reset");
    write_in_phase("DVFS_PLL_TIMEOUT", 100, at_cycle(300), 401, "low");
    wait_held_boot();

    // A Low timeout raised
    restart(900);
    write_from("DVFS_PLL_TIMEOUT", 100, at_cycle(20), "reset gap");
    write_in_phase("DVFS_PLL_TIMEOUT", 450, at_cycle(300), 51, "low");
    wait_held_boot();
    note($sformatf("%0d handshakes checked", env.handshake_checks));
  endtask

endclass
