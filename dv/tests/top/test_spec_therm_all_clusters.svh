// Thermal codes of every cluster

// Record every thermal code that the design takes, with its sample tick
class therm_sample_log extends lat_hook;
  typedef struct {
    longint unsigned tick;
    int cluster;
    int code;
  } sample_t;

  sample_t samples[$];

  virtual function void cycle(lat_env env);
    sample_t item;
    if (env.in_reset) return;

    // Hooks run before the plant drives this tick, so these are the inputs of the last one
    for (int k = 0; k < NCLUSTER; k++)
    if (env.vif.therm_valid[k] === 1'b1) begin
      item.tick = env.tick - 1;
      item.cluster = k;
      item.code = int'(env.vif.therm_code[k]);
      samples.push_back(item);
    end
  endfunction
endclass

class test_spec_therm_all_clusters extends test_strobe_base;

  localparam int ROUNDS = 4;
  localparam int LIMIT_BASE = 300;
  localparam int LIMIT_STEP = 40;
  localparam int RESET_LIMIT = 'h3FF;

  typedef struct {
    longint unsigned from;
    int cluster;
    int value;
  } limit_t;

  therm_sample_log trace;
  limit_t limits[$];
  int limit[NCLUSTER];
  int planned[NCLUSTER];
  int over_sets_by_code;
  int over_clears_by_code;
  int over_sets_by_limit;
  int over_clears_by_limit;
  int edges_pinned;
  int reads;

  // Keep the current samples off and the thermal model running at its own period
  virtual function void configure();
    super.configure();
    trace = new();
    env.hooks.push_back(trace);
    env.therm_enable = 1;
    env.therm_period = 1024;
    env.cores.tau_cycles = 1.0e18;
    for (int k = 0; k < NCLUSTER; k++) begin
      limit[k] = RESET_LIMIT;
      planned[k] = round_code(0, k);
      env.cores.temp_c[k] = real'(planned[k]) / 4.0;
    end
  endfunction

  // Limit that the test writes for a cluster
  function int cluster_limit(int k);
    return LIMIT_BASE + LIMIT_STEP * k;
  endfunction

  // Code of a cluster in a round, on the other side of its limit from the round before
  function int round_code(int round, int k);
    int step;
    step = (k + 3 * round) % 5;
    if ((k + round) % 2 == 0) return cluster_limit(k) + step + 1;
    return cluster_limit(k) - step;
  endfunction

  // First tick from a given one in which the bench sends the code of a cluster
  function longint unsigned sample_tick(int k, longint unsigned from);
    longint unsigned t = from;
    while ((t + 64 * longint'(k)) % env.therm_period != 0) t++;
    return t;
  endfunction

  // Expected register values for a read set up in a tick
  function int latest_at(int k, longint unsigned setup);
    int value = 0;
    foreach (trace.samples[i])
    if (trace.samples[i].cluster == k && trace.samples[i].tick < setup)
      value = trace.samples[i].code;
    return value;
  endfunction

  function int limit_at(int k, longint unsigned setup);
    int value = RESET_LIMIT;
    foreach (limits[i]) if (limits[i].cluster == k && limits[i].from <= setup) value = limits[i].value;
    return value;
  endfunction

  function logic [31:0] over_at(longint unsigned setup);
    logic [31:0] mask = '0;
    for (int k = 0; k < NCLUSTER; k++) mask[k] = latest_at(k, setup) > limit_at(k, setup);
    return mask;
  endfunction

  function logic [31:0] expected_value(string name, int k, longint unsigned setup);
    if (name == "CT_THERM_OVER") return over_at(setup);
    return 32'(latest_at(k, setup));
  endfunction

  // Read a register and compare it with the rules at the tick of its setup phase
  task check_read(string name, int k);
    logic [31:0] value;
    logic [31:0] expected;
    longint unsigned setup;
    read(name, value, k);
    setup = env.apb.last_setup_tick;
    expected = expected_value(name, k, setup);
    reads++;
    if (value !== expected)
      error($sformatf("%s[%0d] read with setup in tick %0d: expected 0x%0x, seen 0x%0x", name, k,
                      setup, expected, value));
  endtask

  // Read every cluster's latest code and the over word
  task check_all(string when);
    note($sformatf("every cluster read %s", when));
    check_read("CT_THERM_OVER", 0);
    for (int k = 0; k < NCLUSTER; k++) check_read("CT_THERM_LATEST", k);
    check_read("CT_THERM_OVER", 0);
  endtask

  // Read one register in two setup ticks two apart around a sample, and require a change
  task straddle(string name, int k, longint unsigned setup);
    logic [31:0] values[$];
    longint unsigned setups[$];
    logic [31:0] earlier;
    logic [31:0] later;
    env.apb.burst_read(14'(reg_addr(name, name == "CT_THERM_OVER" ? 0 : k)), 2, setup, values,
                       setups);
    if (values.size() != 2) begin
      error($sformatf("%s around the sample of cluster %0d: %0d reads", name, k, values.size()));
      return;
    end
    earlier = expected_value(name, k, setups[0]);
    later = expected_value(name, k, setups[1]);
    reads += 2;
    if (earlier == later)
      error($sformatf("%s of cluster %0d does not change between ticks %0d and %0d", name, k,
                      setups[0], setups[1]));
    else edges_pinned++;
    if (values[0] !== earlier || values[1] !== later)
      error($sformatf("%s[%0d] read with setup in ticks %0d and %0d: expected 0x%0x, 0x%0x, seen 0x%0x, 0x%0x",
                      name, name == "CT_THERM_OVER" ? 0 : k, setups[0], setups[1], earlier, later,
                      values[0], values[1]));
  endtask

  // Write a cluster's limit and read the over word in the next cycle
  task limit_write(int k, int value);
    logic [31:0] seen;
    logic [31:0] expected;
    longint unsigned setup;
    limit_t item;
    bit was_over;
    bit now_over;
    setup = env.tick + 3;
    was_over = latest_at(k, setup + 2) > limit[k];
    item.from = setup + 2;
    item.cluster = k;
    item.value = value;
    limits.push_back(item);
    limit[k] = value;
    write_read("CT_THERM_LIMIT", k, 32'(value), 4'hF, setup, "CT_THERM_OVER", 0, seen);
    expected = over_at(setup + 2);
    now_over = expected[k];
    reads++;
    if (seen !== expected)
      error($sformatf("CT_THERM_OVER read in the cycle after CT_THERM_LIMIT[%0d] = %0d: expected 0x%0x, seen 0x%0x",
                      k, value, expected, seen));
    if (now_over && !was_over) over_sets_by_limit++;
    if (!now_over && was_over) over_clears_by_limit++;
  endtask

  // Move every cluster to its code of a round and read around each sample
  task run_round(int round, longint unsigned start);
    longint unsigned t;
    int pattern;
    env.wait_tick(start + 8);
    for (int k = 0; k < NCLUSTER; k++) begin
      planned[k] = round_code(round, k);
      env.cores.temp_c[k] = real'(planned[k]) / 4.0;
    end
    note($sformatf("round %0d: new codes in every cluster", round));
    for (int k = NCLUSTER - 1; k >= 0; k--) begin
      t = sample_tick(k, start + 9);
      pattern = (round + k) % 4;
      case (pattern)
        0: straddle("CT_THERM_LATEST", k, t);
        1: straddle("CT_THERM_LATEST", k, t - 1);
        2: straddle("CT_THERM_OVER", k, t);
        default: straddle("CT_THERM_OVER", k, t - 1);
      endcase
      if (latest_at(k, t + 1) != planned[k])
        error($sformatf("cluster %0d sent code %0d in tick %0d, the round planned %0d", k,
                        latest_at(k, t + 1), t, planned[k]));
      if (latest_at(k, t + 1) > limit[k] && latest_at(k, t) <= limit[k]) over_sets_by_code++;
      if (latest_at(k, t + 1) <= limit[k] && latest_at(k, t) > limit[k]) over_clears_by_code++;
    end
    env.wait_tick(start + 1024 + 16);
    check_all($sformatf("after round %0d", round));
  endtask

  // A code on the port with its valid low is never taken
  task run_without_valid(longint unsigned start);
    env.wait_tick(start + 5);
    for (int k = 0; k < NCLUSTER; k++) begin
      int junk;
      junk = latest_at(k, env.tick) > limit[k] ? 0 : 1023;
      env.vif.therm_code[k] = 10'(junk);
    end
    note("a code on every cluster's port with its valid low");
    check_read("CT_THERM_OVER", 0);
    for (int k = NCLUSTER - 1; k >= 0; k--) check_read("CT_THERM_LATEST", k);
    check_read("CT_THERM_OVER", 0);
    if (env.tick >= sample_tick(NCLUSTER - 1, start + 1))
      error("a sample was sent before the reads of the codes with valid low were done");
  endtask

  virtual task run();
    longint unsigned start;
    int seen[int];

    // Distinct codes in every round
    for (int round = 0; round <= ROUNDS; round++) begin
      seen.delete();
      for (int k = 0; k < NCLUSTER; k++) begin
        if (seen.exists(round_code(round, k)))
          error($sformatf("round %0d gives code %0d to two clusters", round, round_code(round, k)));
        seen[round_code(round, k)] = 1;
      end
    end

    // Reset limits, then one limit per cluster against the first codes
    env.wait_tick(sample_tick(0, 1024) + 16);
    check_all("with the reset limits");
    note("CT_THERM_LIMIT written for every cluster");
    for (int k = 0; k < NCLUSTER; k++) limit_write(k, cluster_limit(k));
    check_all("with every limit written");

    // Codes that cross the limits both ways, twice
    start = sample_tick(0, env.tick + 64);
    for (int round = 1; round <= ROUNDS; round++) begin
      run_round(round, start);
      start += 2048;
    end

    run_without_valid(start);
    env.wait_tick(start + 1024 + 16);
    check_all("once every cluster has sent its code again");

    // Limit writes that move every over bit
    note("CT_THERM_LIMIT moved to set or clear every cluster's over bit");
    for (int k = 0; k < NCLUSTER; k++) begin
      int code;
      code = latest_at(k, env.tick);
      limit_write(k, code > limit[k] ? code : code - 1);
    end
    check_all("at the end");

    note($sformatf("%0d reads, %0d load and over edges pinned to their tick", reads, edges_pinned));
    note($sformatf("over bits set %0d and cleared %0d by codes, set %0d and cleared %0d by limits",
                   over_sets_by_code, over_clears_by_code, over_sets_by_limit,
                   over_clears_by_limit));
    if (edges_pinned != ROUNDS * NCLUSTER)
      error($sformatf("%0d edges pinned, expected %0d", edges_pinned, ROUNDS * NCLUSTER));
    if (over_sets_by_code == 0 || over_clears_by_code == 0 || over_sets_by_limit == 0 ||
        over_clears_by_limit == 0)
      error("an over bit was not both set and cleared by a code and by a limit write");
  endtask

endclass
