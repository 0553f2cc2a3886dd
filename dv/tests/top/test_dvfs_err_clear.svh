// Domain error clears against the second timeout of the same cycle

// Count the request rises of every port, and hold the acknowledge of chosen ports for a while
// after their request falls
class dvfs_late_drop extends lat_hook;
  int hold = 150;
  int vreg_ports[$];
  int pll_ports[$];
  int vreg_low[NV];
  int pll_low[NF];
  int vreg_rises[NV];
  int pll_rises[NF];
  logic [NV-1:0] vreg_last;
  logic [NF-1:0] pll_last;

  virtual function void cycle(lat_env env);
    for (int d = 0; d < NV; d++) if (env.vif.vreg_req[d] === 1'b1 && !vreg_last[d]) vreg_rises[d]++;
    for (int f = 0; f < NF; f++) if (env.vif.pll_req[f] === 1'b1 && !pll_last[f]) pll_rises[f]++;
    vreg_last = env.vif.vreg_req;
    pll_last = env.vif.pll_req;
    foreach (vreg_ports[i]) begin
      if (env.vif.vreg_req[vreg_ports[i]] === 1'b1) begin
        env.vreg.fault[vreg_ports[i]] = FAULT_STUCK_HIGH;
        vreg_low[vreg_ports[i]] = 0;
      end else if (++vreg_low[vreg_ports[i]] >= hold) env.vreg.fault[vreg_ports[i]] = FAULT_NONE;
    end
    foreach (pll_ports[i]) begin
      if (env.vif.pll_req[pll_ports[i]] === 1'b1) begin
        env.pll.fault[pll_ports[i]] = FAULT_STUCK_HIGH;
        pll_low[pll_ports[i]] = 0;
      end else if (++pll_low[pll_ports[i]] >= hold) env.pll.fault[pll_ports[i]] = FAULT_NONE;
    end
  endfunction
endclass

class test_dvfs_err_clear extends test_strobe_base;

  localparam int CLEAR_BEFORE = 0;
  localparam int CLEAR_ON_ENTRY = 1;
  localparam int CLEAR_FIRST = 2;
  localparam int IRQ_ON_SET = 3;
  localparam int IRQ_AFTER_SET = 4;
  localparam int CLEAR_LANE_OFF = 5;
  localparam int CLEAR_ZERO = 6;
  localparam int CLEAR_OTHER = 7;

  localparam int RAISED = 2;

  int vreg_timeout = 96;
  int pll_timeout = 40;
  int gap;
  int vreg_a;
  int vreg_b;
  int vreg_d;
  int vreg_f;
  int pll_c;
  int pll_f;
  int rounds;
  bit pll_f_stuck;
  dvfs_late_drop late;

  virtual function void configure();
    super.configure();
    pick = new(env.seed ^ 64'hE22C);
    gap = int'(reset_value("DVFS_REQ_GAP"));
    vreg_a = 1 % NV;
    vreg_b = 2 % NV;
    vreg_d = 0;
    vreg_f = 3 % NV;
    pll_c = NF - 1;
    pll_f = vreg_f * F_PER_V;
    env.max_ticks = 200 * 1024;
    late = new();
    env.hooks.push_back(late);

    // Two regulators never acknowledge, so each fails after two timeouts in Rise
    env.vreg.fault[vreg_a] = FAULT_MISSING;
    env.vreg.fault[vreg_b] = FAULT_MISSING;

    // One regulator holds its acknowledge, so after a clear it fails after two timeouts in Low
    env.vreg.fault[vreg_d] = FAULT_STUCK_HIGH;

    // Start every device at P-state 0, so that each boot handshake ends well inside the timeout
    for (int d = 0; d < NV; d++) begin
      env.vreg.volt_code[d] = real'(reset_value("DVFS_VF", 0) >> 8 & 32'hFF);
      env.vreg.target[d] = int'(reset_value("DVFS_VF", 0) >> 8 & 32'hFF);
    end
    for (int f = 0; f < NF; f++) begin
      env.pll.freq_code[f] = int'(reset_value("DVFS_VF", 0) & 32'hFF);
      env.pll.freq_pending[f] = env.pll.freq_code[f];
    end
  endfunction

  function string kind_name(bit pll);
    return pll ? "PLL" : "regulator";
  endfunction

  function string word_name(bit pll, int index);
    string word;
    word = pll ? "DVFS_PLL_ERR" : "DVFS_VREG_ERR";
    word = {word, index < 32 ? "_LO" : "_HI"};
    return word;
  endfunction

  function bit failing(bit pll, int index);
    if (pll) return index == pll_c || index == pll_f;
    return index == vreg_a || index == vreg_b || index == vreg_d || index == vreg_f;
  endfunction

  // Phase of the second timeout of a failing engine
  function string phase_of(bit pll, int index);
    if (pll ? index == pll_c : index != vreg_d && index != vreg_f) return "Rise";
    if (pll ? !pll_f_stuck : index == vreg_f) return "Fall";
    return "Low";
  endfunction

  function bit request(bit pll, int index);
    return pll ? env.vif.pll_req[index] === 1'b1 : env.vif.vreg_req[index] === 1'b1;
  endfunction

  task read_flag(bit pll, int index, output bit flag);
    logic [31:0] value;
    string word;
    word = word_name(pll, index);
    read(word, value);
    flag = value[index%32];
  endtask

  task clear_flag(bit pll, int index);
    string word;
    word = word_name(pll, index);
    write(word, 32'h1 << (index % 32));
  endtask

  // Return the first tick of the next request of a port, after it has been seen low
  task wait_rise(bit pll, int index, output longint unsigned at);
    longint unsigned deadline;
    bit was_low;
    deadline = env.tick + 4 * longint'(gap + vreg_timeout + pll_timeout) + 4096;
    was_low = !request(pll, index);
    at = 0;
    while (env.tick < deadline) begin
      env.wait_cycles(1);
      if (was_low && request(pll, index)) begin
        at = env.tick;
        return;
      end
      was_low = !request(pll, index);
    end
    error($sformatf("%s %0d raised no request", kind_name(pll), index));
  endtask

  // Wait for a start and its retry and return the cycle of the second timeout
  task second_timeout(bit pll, int index, output longint unsigned at);
    longint unsigned first;
    longint unsigned second;
    int timeout;
    timeout = pll ? pll_timeout : vreg_timeout;
    wait_rise(pll, index, first);
    wait_rise(pll, index, second);
    if (second != first + longint'(timeout + gap + 1))
      error($sformatf("%s %0d rose at ticks %0d and %0d, a retry %0d cycles after the start expected",
                      kind_name(pll), index, first, second, timeout + gap + 1));
    at = second + longint'(timeout) - 1;
  endtask

  // Wait for a start, its retry and the fall of the retry, and return the cycle of the second
  // timeout in Fall
  task fall_timeout(bit pll, int index, output longint unsigned at);
    longint unsigned first;
    longint unsigned second;
    int timeout;
    timeout = pll ? pll_timeout : vreg_timeout;
    wait_rise(pll, index, first);
    wait_rise(pll, index, second);
    while (request(pll, index) && env.tick < second + longint'(timeout)) env.wait_cycles(1);
    if (request(pll, index))
      error($sformatf("%s %0d retry of tick %0d was not acknowledged", kind_name(pll), index,
                      second));
    at = env.tick + longint'(timeout) - 1;
  endtask

  // Clear a held engine in a known cycle and return the cycle of its second timeout in Low
  task held_error(bit pll, int index, output longint unsigned at);
    longint unsigned setup;
    bit flag;
    string word;
    for (int i = 0; i < 64 && !flag; i++) begin
      read_flag(pll, index, flag);
      if (!flag) env.wait_cycles(64);
    end
    if (!flag) error($sformatf("%s %0d did not fail", kind_name(pll), index));
    word = word_name(pll, index);
    setup = env.tick + 2;
    write_strobed(word, 0, 32'h1 << (index % 32), 4'hF, setup);
    at = setup + 1 + 2 * longint'(gap + (pll ? pll_timeout : vreg_timeout));
  endtask

  // Check that only the failing engines are in error
  task check_other_flags();
    logic [63:0] allowed;
    logic [63:0] flags;
    logic [31:0] value;
    for (int pll = 0; pll <= 1; pll++) begin
      allowed = '0;
      for (int i = 0; i < (pll ? NF : NV); i++) if (failing(pll, i)) allowed[i] = 1'b1;
      flags = '0;
      for (int half = 0; half < ((pll ? NF : NV) > 32 ? 2 : 1); half++) begin
        read(word_name(pll, 32 * half), value);
        flags[32*half+:32] = value;
      end
      if ((flags & ~allowed) != '0)
        error($sformatf("%s error flags 0x%016h, only 0x%016h may be set", kind_name(pll), flags,
                        allowed));
    end
  endtask

  // Wait until every failing engine but one is in error, so that no other flag rises
  task wait_quiet(bit pll, int index, int tries = 64);
    bit flag;
    bit quiet;
    for (int i = 0; i < tries; i++) begin
      quiet = 1;
      for (int kind = 0; kind <= 1 && quiet; kind++)
      for (int other = 0; other < (kind ? NF : NV) && quiet; other++) begin
        if (!failing(kind, other) || (kind == pll && other == index)) continue;
        read_flag(kind, other, flag);
        quiet &= flag;
      end
      if (quiet) return;
      env.wait_cycles(64);
    end
    error("the failing engines did not all reach their error state");
  endtask

  // Place a clear or an interrupt write against one error of an engine
  task error_round(bit pll, int index, int action, bit other_pll = 0, int other = -1);
    longint unsigned at;
    logic [31:0] value;
    logic [31:0] bit_mask;
    logic [31:0] data;
    logic [3:0] strb;
    bit flag;
    string word;
    string other_word;
    wait_quiet(pll, index);
    if (phase_of(pll, index) == "Low") held_error(pll, index, at);
    else begin
      read_flag(pll, index, flag);
      if (flag) clear_flag(pll, index);
    end
    write("IRQ_STATUS", 32'h20);
    if (phase_of(pll, index) == "Rise") second_timeout(pll, index, at);
    if (phase_of(pll, index) == "Fall") fall_timeout(pll, index, at);
    word = word_name(pll, index);
    bit_mask = 32'h1 << (index % 32);
    rounds++;
    note($sformatf("%s %0d: second timeout in %s expected at tick %0d", kind_name(pll), index,
                   phase_of(pll, index), at));
    case (action)

      // A clear one cycle before the second timeout is lost
      CLEAR_BEFORE: begin
        note($sformatf("%s %0d: clear one cycle before its second timeout at tick %0d",
                       kind_name(pll), index, at));
        write_strobed(word, 0, bit_mask, 4'hF, at - 2);
        read_element_at(word, 0, at + 1, value);
        check_eq("flag after a clear one cycle before the error", value[index%32], 1);
      end

      // A clear in the cycle of the second timeout is lost, although the engine enters Error then
      CLEAR_ON_ENTRY: begin
        note($sformatf("%s %0d: clear in the cycle of its second timeout, tick %0d",
                       kind_name(pll), index, at));
        write_read(word, 0, bit_mask, strobe_with((index % 32) / 8, 1), at - 1, word, 0, value);
        check_eq("flag after a clear in the timeout cycle", value[index%32], 1);
      end

      // A clear in the first cycle of the error clears it, and the rise still sets DVFS_ERR
      CLEAR_FIRST: begin
        note($sformatf("%s %0d: clear in the first error cycle, tick %0d", kind_name(pll), index,
                       at + 1));
        write_read(word, 0, bit_mask, strobe_with((index % 32) / 8, 1), at, word, 0, value);
        check_eq("flag after a clear in the first error cycle", value[index%32], 0);
        read("IRQ_STATUS", value);
        check_eq("DVFS_ERR after an error of one cycle", value[5], 1);
      end

      // DVFS_ERR cleared in the cycle of its set stays set
      IRQ_ON_SET: begin
        note($sformatf("%s %0d: DVFS_ERR cleared in the cycle of the rise, tick %0d",
                       kind_name(pll), index, at + 1));
        write_read("IRQ_STATUS", 0, 32'h20, 4'h1, at, "IRQ_STATUS", 0, value);
        check_eq("DVFS_ERR cleared in its set cycle", value[5], 1);
      end

      // DVFS_ERR cleared one cycle after its set stays clear while the flag is high
      IRQ_AFTER_SET: begin
        note($sformatf("%s %0d: DVFS_ERR cleared one cycle after the rise, tick %0d",
                       kind_name(pll), index, at + 2));
        write_read("IRQ_STATUS", 0, 32'h20, 4'h1, at + 1, "IRQ_STATUS", 0, value);
        check_eq("DVFS_ERR cleared after its set cycle", value[5], 0);
        read_flag(pll, index, flag);
        check_eq("flag with DVFS_ERR cleared", flag, 1);
      end

      // A one in a lane without strobe, or a zero, clears nothing
      CLEAR_LANE_OFF, CLEAR_ZERO: begin
        data = action == CLEAR_ZERO ? 32'h0 : 32'hFFFF_FFFF;
        strb = action == CLEAR_ZERO ? 4'hF : strobe_with((index % 32) / 8, 0);
        note($sformatf("%s %0d: write of 0x%08x strobe %b in the first error cycle, tick %0d",
                       kind_name(pll), index, data, strb, at + 1));
        write_read(word, 0, data, strb, at, word, 0, value);
        check_eq("flag after a write that clears nothing", value[index%32], 1);
      end

      // Another engine's flag falls in the cycle in which this one rises
      CLEAR_OTHER: begin
        other_word = word_name(other_pll, other);
        note($sformatf("%s %0d cleared in the second timeout cycle of %s %0d, tick %0d",
                       kind_name(other_pll), other, kind_name(pll), index, at));
        data = 32'h1 << (other % 32);
        if (other_word == word) data |= bit_mask;
        write_read(other_word, 0, data, 4'hF, at - 1, word, 0, value);
        check_eq("flag rising in the other clear's cycle", value[index%32], 1);
        if (other_word == word) check_eq("flag cleared in the same write", value[other%32], 0);
        read_flag(other_pll, other, flag);
        check_eq("flag of the other engine", flag, 0);
        read("IRQ_STATUS", value);
        check_eq("DVFS_ERR with one flag falling and one rising", value[5], 1);
      end

      default: error($sformatf("no action %0d", action));
    endcase
  endtask

  // Wait for the boot handshake of a port to end with its acknowledge low
  task wait_boot(bit pll, int index);
    for (int i = 0; i < 8 * 1024; i++) begin
      if ((pll ? late.pll_rises[index] : late.vreg_rises[index]) > 0 && !request(pll, index) &&
          (pll ? env.vif.pll_ack[index] : env.vif.vreg_ack[index]) === 1'b0)
        return;
      env.wait_cycles(1);
    end
    error($sformatf("%s %0d did not finish its boot handshake", kind_name(pll), index));
  endtask

  // Commit P-state 2 for the PLLs of the late regulator and for the missing PLL, 0 elsewhere
  task commit_targets();
    logic [31:0] pending;
    do begin
      read("LIM_PENDING", pending);
      if (pending[0]) env.wait_cycles(64);
    end while (pending[0]);
    for (int d = 0; d < NA; d++)
      write("ALLOC_MANUAL_TARGET", (d / F_PER_V == vreg_f || d == pll_c) ? RAISED : 0, d);
    write("ALLOC_MANUAL", 1);
    write("LIM_COMMIT", 1);
  endtask

  virtual task run();
    note($sformatf("regulators %0d and %0d fail in Rise, regulator %0d in Low and %0d in Fall, PLL %0d in Rise, PLL %0d in Fall and then in Low, timeouts %0d and %0d, gap %0d",
                   vreg_a, vreg_b, vreg_d, vreg_f, pll_c, pll_f, vreg_timeout, pll_timeout, gap));
    write("IRQ_ENABLE", 32'h20);
    write("DVFS_VREG_TIMEOUT", vreg_timeout);
    write("DVFS_PLL_TIMEOUT", pll_timeout);
    commit_targets();
    write("DVFS_CTRL", 1);

    // Let the boot handshakes end, then break the devices that are to fail above P-state 0
    wait_boot(1, pll_c);
    wait_boot(1, pll_f);
    wait_boot(0, vreg_f);
    env.pll.fault[pll_c] = FAULT_MISSING;
    late.vreg_ports.push_back(vreg_f);
    late.pll_ports.push_back(pll_f);
    note($sformatf("boot handshakes done, PLL %0d missing, regulator %0d and PLL %0d drop late",
                   pll_c, vreg_f, pll_f));
    wait_quiet(0, -1, 256);

    error_round(0, vreg_a, CLEAR_ON_ENTRY);
    error_round(1, pll_c, CLEAR_ON_ENTRY);
    error_round(0, vreg_a, CLEAR_BEFORE);
    error_round(0, vreg_a, CLEAR_FIRST);
    error_round(0, vreg_a, IRQ_ON_SET);
    error_round(0, vreg_a, IRQ_AFTER_SET);
    error_round(0, vreg_a, CLEAR_LANE_OFF);
    error_round(0, vreg_a, CLEAR_ZERO);
    error_round(1, pll_c, CLEAR_FIRST);
    error_round(1, pll_c, IRQ_ON_SET);
    error_round(1, pll_c, CLEAR_LANE_OFF);
    error_round(1, pll_c, CLEAR_BEFORE);
    error_round(0, vreg_b, CLEAR_OTHER, 0, vreg_a);
    error_round(1, pll_c, CLEAR_OTHER, 0, vreg_b);
    error_round(0, vreg_a, CLEAR_OTHER, 1, pll_c);
    error_round(0, vreg_d, CLEAR_ON_ENTRY);
    error_round(0, vreg_d, CLEAR_FIRST);
    error_round(0, vreg_d, CLEAR_BEFORE);
    error_round(0, vreg_f, CLEAR_ON_ENTRY);
    error_round(0, vreg_f, CLEAR_FIRST);
    error_round(0, vreg_f, CLEAR_BEFORE);
    error_round(1, pll_f, CLEAR_FIRST);
    error_round(1, pll_f, CLEAR_BEFORE);
    error_round(1, pll_f, CLEAR_ON_ENTRY);

    // Keep the acknowledge of the failed PLL high from here, so its next errors come in Low
    late.pll_ports.delete();
    env.pll.fault[pll_f] = FAULT_STUCK_HIGH;
    pll_f_stuck = 1;
    if (env.vif.pll_ack[pll_f] !== 1'b1)
      error($sformatf("PLL %0d dropped its acknowledge before it was held", pll_f));
    error_round(1, pll_f, CLEAR_ON_ENTRY);
    error_round(1, pll_f, CLEAR_FIRST);
    error_round(1, pll_f, CLEAR_BEFORE);
    check_other_flags();
    note($sformatf("%0d error rounds, %0d handshakes checked", rounds, env.handshake_checks));
  endtask

endclass
