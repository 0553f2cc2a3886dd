// Voltage-guardband test helpers

// o_irq by tick outside reset
class lat_gb_irq_trace extends lat_hook;
  bit irq_at[longint unsigned];

  virtual function void cycle(lat_env env);
    if (env.in_reset) return;
    irq_at[env.tick] = env.vif.irq === 1'b1;
  endfunction
endclass

// Detector codes of clusters that cross on every other sample of a span, nominal first
class lat_gb_stimulus extends lat_hook;
  int cluster[$];
  longint unsigned from[$];
  longint unsigned stop[$];
  int code[$];
  int nominal = 48;

  virtual function void cycle(lat_env env);
    for (int i = cluster.size() - 1; i >= 0; i--) begin
      if (env.tick < from[i]) continue;
      if (env.tick >= stop[i]) begin
        env.detector.force_at(env.tick, cluster[i], nominal);
        cluster.delete(i);
        from.delete(i);
        stop.delete(i);
        code.delete(i);
        continue;
      end
      env.detector.force_at(env.tick, cluster[i], (env.tick - from[i]) % 2 == 1 ? code[i] : nominal);
    end
  endfunction
endclass

virtual class test_gb_base extends test_drp_base;

  localparam int EPOCH = 1024;

  // Cycles from a detector sample to the unit's count
  localparam int FRONT_DELAY = 2;

  // IRQ_STATUS bit of a raise requested at GB_MAX
  localparam int GB_MAX_RAISE = 12;

  // Severity 4 on the reset trip code and depths
  localparam int DEEP_CODE = 20;

  localparam int NOMINAL_CODE = 48;

  lat_gb_irq_trace irq_trace;
  lat_irq_logger irq_logger;
  lat_gb_stimulus stim;

  // Expected level of every cluster
  int expected_level[NCLUSTER];

  virtual function void configure();
    irq_trace = new();
    irq_logger = new();
    stim = new();
    env.hooks.push_back(stim);
    env.hooks.push_back(irq_trace);
    env.hooks.push_back(irq_logger);
    env.adc.enable = 0;
    env.therm_enable = 0;
    env.detector.noise_amp = 0;
  endfunction

  // Tick of a timebase cycle after the last reset
  function longint unsigned tick_of(longint unsigned c);
    return env.tick - env.cycle + c;
  endfunction

  // Tick of epoch boundary n after the last reset
  function longint unsigned boundary(int n);
    return tick_of(longint'(n) * EPOCH);
  endfunction

  // First boundary at least some cycles ahead
  function int next_epoch(int ahead = 64);
    return int'((env.cycle + longint'(ahead) + EPOCH - 1) / EPOCH);
  endfunction

  // Settings
  task write_settings(int period, int high, int low, int calm, int severe, int min_level,
               int max_level);
    write("GB_PERIOD", 32'(period));
    write("GB_HIGH", 32'(high));
    write("GB_LOW", 32'(low));
    write("GB_CALM", 32'(calm));
    write("GB_SEVERE", 32'(severe));
    write("GB_MIN", 32'(min_level));
    write("GB_MAX", 32'(max_level));
  endtask

  // Write a register with its access phase in a given tick
  task write_in(string reg_name, int value, longint unsigned access_tick, int element = 0,
                bit expect_error = 0);
    write(reg_name, 32'(value), element, expect_error, access_tick - 1);
    if (env.apb.last_tick != access_tick)
      error($sformatf("%s write completed in tick %0d, planned for %0d", reg_name,
                      env.apb.last_tick, access_tick));
  endtask

  // Crossings of a cluster that the unit counts in cycles first, first + 2 and so on
  function void crossings_at(longint unsigned first, int cluster, int n, int code = DEEP_CODE);
    longint unsigned start;
    if (n <= 0) return;
    start = first - FRONT_DELAY - 1;
    stim.cluster.push_back(cluster);
    stim.from.push_back(start);
    stim.stop.push_back(start + 2 * longint'(n));
    stim.code.push_back(code);
  endfunction

  // One crossing counted in a given cycle, re-armed on the next sample
  function void crossing_in(longint unsigned counted, int cluster, int code = DEEP_CODE);
    env.detector.force_at(counted - FRONT_DELAY, cluster, code);
    env.detector.force_at(counted - FRONT_DELAY + 1, cluster, NOMINAL_CODE);
  endfunction

  // Read with the setup phase in an exact tick and compare
  task expect_read_at(string what, string reg_name, int element, longint unsigned setup_tick,
                      logic [31:0] expected);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr(reg_name, element)), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("%s: %s[%0d] read answered PSLVERR", what, reg_name, element));
    check_eq($sformatf("%s: %s[%0d] set up in tick %0d", what, reg_name, element, setup_tick),
             value, expected);
  endtask

  // Two reads of one register set up two cycles apart
  task expect_pair_at(string what, string reg_name, int element, longint unsigned setup_tick,
                      logic [31:0] first, logic [31:0] second);
    logic [31:0] values[$];
    longint unsigned setups[$];
    env.apb.burst_read(14'(reg_addr(reg_name, element)), 2, setup_tick, values, setups);
    check_eq($sformatf("%s: %s[%0d] set up in tick %0d", what, reg_name, element, setups[0]),
             values[0], first);
    check_eq($sformatf("%s: %s[%0d] set up in tick %0d", what, reg_name, element, setups[1]),
             values[1], second);
  endtask

  // Reads of a list of registers set up two cycles apart from a tick, each compared
  task expect_at(string what, longint unsigned setup_tick, string names[$], int elements[$],
                 logic [31:0] expected[$]);
    logic [13:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    longint unsigned setups[$];
    foreach (names[i]) addrs.push_back(14'(reg_addr(names[i], elements[i])));
    env.apb.read_list(addrs, setup_tick, values, errors, setups);
    foreach (values[i]) begin
      if (errors[i]) error($sformatf("%s: %s[%0d] read answered PSLVERR", what, names[i], elements[i]));
      check_eq($sformatf("%s: %s[%0d] set up in tick %0d", what, names[i], elements[i], setups[i]),
               values[i], expected[i]);
    end
  endtask

  task expect_reg(string what, string reg_name, int element, logic [31:0] expected);
    logic [31:0] value;
    read(reg_name, value, element);
    check_eq($sformatf("%s: %s[%0d]", what, reg_name, element), value, expected);
  endtask

  // GB_LEVELS word of the expected levels
  function logic [31:0] levels_word();
    logic [31:0] word;
    word = 0;
    for (int k = 0; k < NCLUSTER; k++) word |= 32'(expected_level[k] & 3) << (2 * k);
    return word;
  endfunction

  function void set_all(int value);
    for (int k = 0; k < NCLUSTER; k++) expected_level[k] = value;
  endfunction

  // GB_LEVELS before and after a boundary: set up in b and b + 2, or in b - 1 and b + 1 when odd
  task expect_levels(string what, longint unsigned b, logic [31:0] old_levels, bit odd = 0);
    expect_pair_at(what, "GB_LEVELS", 0, odd ? b - 1 : b, old_levels, levels_word());
  endtask

  // IRQ_STATUS.GB_MAX_RAISE set up in a tick
  task expect_max_bit(string what, longint unsigned setup_tick, bit expected);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr("IRQ_STATUS")), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("%s: IRQ_STATUS read answered PSLVERR", what));
    if (value[GB_MAX_RAISE] != expected)
      error($sformatf("%s: IRQ_STATUS.GB_MAX_RAISE set up in tick %0d reads %0d, expected %0d",
                      what, setup_tick, value[GB_MAX_RAISE], expected));
  endtask

  function void expect_irq(string what, longint unsigned at_tick, bit expected);
    if (!irq_trace.irq_at.exists(at_tick))
      error($sformatf("%s: o_irq not sampled in tick %0d", what, at_tick));
    else if (irq_trace.irq_at[at_tick] != expected)
      error($sformatf("%s: o_irq %0d in tick %0d, expected %0d", what, irq_trace.irq_at[at_tick],
                      at_tick, expected));
  endfunction

  virtual task run();
    error("test_gb_base is a helper class and has no test of its own");
  endtask

endclass
