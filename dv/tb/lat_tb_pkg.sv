// Bench classes
package lat_tb_pkg;

  import lat_cfg_pkg::*;
  import lat_pkg::*;
  import lat_regs_pkg::*;

  // Cores behind one PLL
  localparam int CORES_PER_PLL = NCORE / NF;

  localparam int CLOCK_PERIOD_PS = 2500;
  localparam int HALF_PERIOD_PS = CLOCK_PERIOD_PS / 2;
  localparam int SAMPLE_BEFORE_EDGE_PS = 100;

  // Bench plant units: 4 mV per voltage code from 0.3 V, 20 MHz per frequency code
  localparam real VOLT_BASE = 0.3;
  localparam real VOLT_STEP = 0.004;
  localparam real MHZ_STEP = 20.0;

  // Fault kinds of a regulator or PLL
  typedef enum int {
    FAULT_NONE,
    FAULT_LATE,
    FAULT_MISSING,
    FAULT_STUCK_HIGH,
    FAULT_HELD_THROUGH_RESET,
    FAULT_ACK_AFTER_WITHDRAW
  } fault_e;

  // Plant reaction to a request withdrawn before its acknowledge
  typedef enum int {
    ABORT_HOLD,
    ABORT_COMPLETE
  } abort_e;

  // Seeded generator (xorshift64*)
  class lat_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E3779B97F4A7C15 + 64'h2545F4914F6CDD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    // Uniform integer in [low, high]
    function int range(int low, int high);
      longint unsigned span;
      if (high <= low) return low;
      span = longint'(high) - longint'(low) + 1;
      return low + int'((next() >> 11) % span);
    endfunction

    // True with the given probability in permille
    function bit chance(int permille);
      return range(0, 999) < permille;
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction
  endclass

  // Event log in the case folder
  class lat_log;
    int fd;
    string path;
    int errors;
    int error_limit = 20;

    function new(string case_dir, string file_name);
      path = {case_dir, "/", file_name};
      fd   = $fopen(path, "w");
      if (fd == 0) begin
        $display("%%Error: cannot open %s", path);
        $display("TEST FAILED");
        $finish;
      end
    endfunction

    function void line(string text);
      $fdisplay(fd, "%s", text);
    endfunction

    function void note(longint unsigned tick, string text);
      $fdisplay(fd, "MARK %0d %s", tick, text);
      $display("[%0d] %s", tick, text);
      $fflush();
    endfunction

    function void error(longint unsigned tick, string text);
      errors++;
      $fdisplay(fd, "ERROR %0d %s", tick, text);
      if (errors <= error_limit) $display("ERROR [%0d] %s", tick, text);
      if (errors == error_limit) $display("ERROR further errors are only counted");
    endfunction

    function void close();
      $fflush(fd);
      $fclose(fd);
    endfunction
  endclass

  // Clock and reset
  class lat_clock_reset;
    virtual lat_pmc_if vif;
    longint unsigned   reset_from [$];
    longint unsigned   reset_until[$];

    function new(virtual lat_pmc_if vif);
      this.vif = vif;
    endfunction

    task start();
      vif.clk   = 1'b0;
      vif.rst_n = 1'b0;
      fork
        forever begin
          #(HALF_PERIOD_PS) vif.clk = ~vif.clk;
        end
      join_none
    endtask

    // Hold reset low in ticks [from, from + cycles)
    function void schedule(longint unsigned from, int cycles);
      reset_from.push_back(from);
      reset_until.push_back(from + longint'(cycles));
    endfunction

    // Reset level wanted in a tick
    function bit level(longint unsigned tick);
      for (int i = reset_from.size() - 1; i >= 0; i--) begin
        if (tick >= reset_from[i] && tick < reset_until[i]) return 1'b0;
        if (tick >= reset_until[i]) begin
          reset_from.delete(i);
          reset_until.delete(i);
        end
      end
      return 1'b1;
    endfunction
  endclass

  // Completed APB transfer
  typedef struct {
    longint unsigned tick;
    bit write;
    logic [13:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [2:0] prot;
    bit slverr;
  } apb_xfer_t;

  typedef class lat_env;

  // APB4 master
  class lat_apb_agent;
    virtual lat_pmc_if vif;
    lat_env env;
    bit busy;
    int timeout_cycles = 64;
    logic [2:0] default_prot = 3'b001;
    apb_xfer_t history[$];
    bit keep_history;
    longint unsigned last_tick;
    longint unsigned last_setup_tick;
    bit last_aborted;

    // Keep PSEL and PENABLE high through reset instead of dropping the transfer
    bit hold_through_reset;
    int last_held_cycles;

    function new(virtual lat_pmc_if vif, lat_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Run one transfer, setup phase from the next falling edge
    task transfer(bit write, logic [13:0] addr, logic [31:0] wdata, logic [3:0] strb,
                  logic [2:0] prot, output logic [31:0] rdata, output bit slverr,
                  input longint unsigned setup_tick = 0);
      int waited;
      apb_xfer_t xfer;
      while (busy) @(negedge vif.clk);
      busy = 1;

      // Start just after the cycle loop so that the tick count is settled
      do begin
        @(negedge vif.clk);
        #1;
      end while (setup_tick != 0 && env.tick < setup_tick);
      if (setup_tick != 0 && env.tick != setup_tick)
        env.log.error(env.tick, $sformatf("APB transfer meant for tick %0d started late", setup_tick
                      ));
      last_setup_tick = env.tick;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = prot;
      @(negedge vif.clk);
      #1;
      vif.penable = 1'b1;
      waited = 0;
      last_aborted = 0;
      last_held_cycles = 0;
      forever begin
        #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS - 1);
        if (vif.pready === 1'b1 && vif.rst_n === 1'b1) break;

        // Hold the access phase through reset when asked, as a master outside the block's reset would
        if (vif.rst_n !== 1'b1 && hold_through_reset) begin
          if (vif.pready !== 1'b0) env.log.error(env.tick, "o_pready is not low in a reset cycle");
          env.log.line($sformatf("HELD %0d %03x", env.tick, addr));
          last_held_cycles++;
          @(negedge vif.clk);
          #1;
          continue;
        end

        // A reset ends the transfer, as a master would drop it
        if (vif.rst_n !== 1'b1) begin
          if (vif.pready !== 1'b0) env.log.error(env.tick, "o_pready is not low in a reset cycle");
          env.log.line($sformatf("ABORT %0d %03x", env.tick, addr));
          last_aborted = 1;
          break;
        end
        waited++;
        if (waited > timeout_cycles) begin
          env.log.error(env.tick, $sformatf(
                        "APB %s 0x%03x got no PREADY in %0d cycles",
                        write ? "write" : "read",
                        addr,
                        timeout_cycles
                        ));
          break;
        end
        @(negedge vif.clk);
        #1;
      end
      if (last_aborted) begin
        rdata  = '0;
        slverr = 0;
        @(negedge vif.clk);
        #1;
        idle();
        busy = 0;
        return;
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr === 1'b1;
      if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata)))
        env.log.error(env.tick, $sformatf(
                      "APB %s 0x%03x response has X", write ? "write" : "read", addr));
      xfer.tick   = env.tick;
      last_tick   = env.tick;
      xfer.write  = write;
      xfer.addr   = addr;
      xfer.data   = write ? wdata : rdata;
      xfer.strb   = strb;
      xfer.prot   = prot;
      xfer.slverr = slverr;
      env.apb_done(xfer);
      if (keep_history) history.push_back(xfer);
      @(negedge vif.clk);
      #1;
      idle();
      busy = 0;
    endtask

    // Back-to-back reads of one address, setup phases in setup_tick, +2, +4 and so on
    task burst_read(logic [13:0] addr, int count, longint unsigned setup_tick,
                    output logic [31:0] values[$], output longint unsigned setups[$]);
      logic [13:0] addrs[$];
      bit errors[$];
      repeat (count) addrs.push_back(addr);
      read_list(addrs, setup_tick, values, errors, setups);

      // Fail a burst read that answers PSLVERR
      foreach (errors[i])
        if (errors[i])
          env.log.error(env.tick, $sformatf("burst read of 0x%03x set up in tick %0d: PSLVERR 1",
                                            addr, setups[i]));
    endtask

    // Back-to-back reads of a list of addresses, setup phases in setup_tick, +2, +4 and so on
    task read_list(logic [13:0] addrs[$], longint unsigned setup_tick,
                   output logic [31:0] values[$], output bit errors[$],
                   output longint unsigned setups[$]);
      values = {};
      errors = {};
      setups = {};
      while (busy) @(negedge vif.clk);
      busy = 1;
      do begin
        @(negedge vif.clk);
        #1;
      end while (env.tick < setup_tick);
      if (env.tick != setup_tick)
        env.log.error(env.tick, $sformatf("read list meant for tick %0d started late", setup_tick));
      foreach (addrs[i]) begin
        vif.psel = 1'b1;
        vif.penable = 1'b0;
        vif.pwrite = 1'b0;
        vif.paddr = addrs[i];
        vif.pwdata = '0;
        vif.pstrb = '0;
        vif.pprot = default_prot;
        setups.push_back(env.tick);
        @(negedge vif.clk);
        #1;
        vif.penable = 1'b1;
        #(HALF_PERIOD_PS - SAMPLE_BEFORE_EDGE_PS - 1);
        if (vif.pready !== 1'b1)
          env.log.error(env.tick, $sformatf("read of 0x%03x in a list: PREADY %b", addrs[i],
                                            vif.pready));
        values.push_back(vif.prdata);
        errors.push_back(vif.pslverr === 1'b1);
        env.log.line($sformatf("RD %0d %03x %08x %0d %0d", env.tick, addrs[i], vif.prdata,
                               default_prot, vif.pslverr));
        env.log_event_read(setups[i], addrs[i], vif.prdata, vif.pslverr === 1'b1);
        @(negedge vif.clk);
        #1;
      end
      idle();
      busy = 0;
    endtask

    // Write, with the setup phase in setup_tick when it is not 0
    task write(logic [13:0] addr, logic [31:0] data, output bit slverr,
               input logic [3:0] strb = 4'hf, input int prot = -1,
               input longint unsigned setup_tick = 0);
      logic [31:0] unused;
      transfer(1'b1, addr, data, strb, prot < 0 ? default_prot : 3'(prot), unused, slverr,
               setup_tick);
    endtask

    task read(logic [13:0] addr, output logic [31:0] data, output bit slverr, input int prot = -1,
              input longint unsigned setup_tick = 0);
      transfer(1'b0, addr, 32'h0, 4'h0, prot < 0 ? default_prot : 3'(prot), data, slverr,
               setup_tick);
    endtask
  endclass

  // Droop event on the detector waveform
  typedef struct {
    longint unsigned start;
    logic [NCLUSTER-1:0] clusters;
    int depth;
    int slope;
    int hold;
    int recover;
    int ring_amp;
    int ring_period;
    int ring_count;
  } droop_t;

  // Values for given ticks, kept in tick order
  class lat_schedule;
    longint unsigned tick[$];
    int index[$];
    int value[$];

    // Queue a value after those already queued for the same tick
    function void add(longint unsigned at_tick, int at_index, int at_value);
      int position;
      position = tick.size();
      while (position > 0 && tick[position-1] > at_tick) position--;
      tick.insert(position, at_tick);
      index.insert(position, at_index);
      value.insert(position, at_value);
    endfunction

    function bit due(longint unsigned now);
      return tick.size() > 0 && tick[0] <= now;
    endfunction

    function void pop();
      void'(tick.pop_front());
      void'(index.pop_front());
      void'(value.pop_front());
    endfunction
  endclass

  // Detector codes from a seeded supply-noise waveform
  class lat_detector_model;
    lat_rng rng;
    int nominal[NCLUSTER];
    int noise_amp = 1;
    int noise_hold = 16;
    bit noise_common = 0;
    int noise[NCLUSTER];
    int noise_timer[NCLUSTER];
    bit forced[NCLUSTER];
    int forced_code[NCLUSTER];
    droop_t pending[$];
    droop_t active[$];
    drp_code_t code[NCLUSTER];
    drp_code_t last_logged[NCLUSTER];
    longint unsigned events_started;

    // Droop that follows the rise of each cluster's current
    int current_gain = 0;
    real current_fast_tau = 16.0;
    real current_slow_tau = 128.0;
    real current_fast[NCLUSTER];
    real current_slow[NCLUSTER];
    bit current_primed;
    int current_depth[NCLUSTER];

    // Voltage margin above the table code of the acknowledged P-state
    real volt_gain = 0.0;
    int volt_term[NCLUSTER];

    function new(longint unsigned seed);
      rng = new(seed ^ 64'hD7);
      forces = new();
      foreach (nominal[k]) begin
        nominal[k] = 48;
        noise[k] = 0;
        noise_timer[k] = 0;
        forced[k] = 0;
        volt_term[k] = 0;
        code[k] = 6'd48;
        last_logged[k] = 6'h3f;
      end
    endfunction

    // Queue a droop, kept in start order
    function void add_droop(droop_t droop);
      int position;
      position = pending.size();
      while (position > 0 && pending[position-1].start > droop.start) position--;
      pending.insert(position, droop);
    endfunction

    // Queue a droop with random shape
    function droop_t random_droop(longint unsigned start, logic [NCLUSTER-1:0] clusters,
                                  int max_depth);
      droop_t droop;
      droop.start = start;
      droop.clusters = clusters;
      droop.depth = rng.range(4, max_depth);
      droop.slope = rng.range(0, 3);
      droop.hold = rng.range(0, 24);
      droop.recover = rng.range(2, 30);
      droop.ring_amp = rng.range(0, droop.depth);
      droop.ring_period = 2 * rng.range(1, 4);
      droop.ring_count = rng.range(0, 3);
      return droop;
    endfunction

    lat_schedule forces;

    // Force a code from a given tick on, or release it with a value of -1
    function void force_at(longint unsigned at_tick, int cluster, int value);
      forces.add(at_tick, cluster, value);
    endfunction

    // Droop depth of one event at an age in cycles
    function int shape(droop_t droop, longint unsigned age);
      longint unsigned fall;
      longint unsigned t;
      int amp;
      int half;
      fall = longint'(droop.depth) * longint'(droop.slope);
      if (age < fall) return int'((age + 1) / (droop.slope == 0 ? 1 : droop.slope));
      t = age - fall;
      if (t < longint'(droop.hold)) return droop.depth;
      t -= longint'(droop.hold);
      if (t < longint'(droop.recover))
        return droop.depth - int'((t + 1) * longint'(droop.depth) / longint'(droop.recover));
      t -= longint'(droop.recover);
      half = droop.ring_period / 2;
      if (half < 1) half = 1;
      amp = droop.ring_amp;
      for (int i = 0; i < droop.ring_count; i++) begin
        if (t < longint'(half)) return amp;
        t -= longint'(half);
        if (t < longint'(half)) return -amp / 2;
        t -= longint'(half);
        amp = amp / 2;
      end
      return 0;
    endfunction

    function longint unsigned length(droop_t droop);
      return longint'(droop.depth) * longint'(droop.slope) + longint'(droop.hold) +
          longint'(droop.recover) + longint'(droop.ring_period) * longint'(droop.ring_count) + 2;
    endfunction

    // Advance the current averages by one cycle, both loaded with the current after a reset
    function void follow_current(const ref int current[NCLUSTER], input bit in_reset);
      real rise;
      if (in_reset || current_gain == 0) begin
        current_primed = 0;
        foreach (current_depth[k]) current_depth[k] = 0;
        return;
      end
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!current_primed) begin
          current_fast[k] = real'(current[k]);
          current_slow[k] = real'(current[k]);
        end else begin
          current_fast[k] += (real'(current[k]) - current_fast[k]) / current_fast_tau;
          current_slow[k] += (real'(current[k]) - current_slow[k]) / current_slow_tau;
        end
        rise = current_fast[k] - current_slow[k];
        current_depth[k] = rise > 0.0 ? int'($floor(real'(current_gain) * rise / 60.0)) : 0;
      end
      current_primed = 1;
    endfunction

    // Compute the codes of one cycle
    function void step(longint unsigned tick);
      int sum[NCLUSTER];
      int common_noise;
      int value;
      while (forces.due(tick)) begin
        if (forces.value[0] < 0) forced[forces.index[0]] = 0;
        else begin
          forced[forces.index[0]] = 1;
          forced_code[forces.index[0]] = forces.value[0];
        end
        forces.pop();
      end
      while (pending.size() > 0 && pending[0].start <= tick) begin
        active.push_back(pending.pop_front());
        events_started++;
      end
      foreach (sum[k]) sum[k] = 0;
      for (int i = active.size() - 1; i >= 0; i--) begin
        if (tick - active[i].start >= length(active[i])) begin
          active.delete(i);
          continue;
        end
        value = shape(active[i], tick - active[i].start);
        for (int k = 0; k < NCLUSTER; k++) if (active[i].clusters[k]) sum[k] += value;
      end
      foreach (sum[k]) sum[k] += current_depth[k] - volt_term[k];
      common_noise = 0;
      if (noise_common) begin
        if (noise_timer[0] == 0) begin
          noise[0] = rng.range(-noise_amp, noise_amp);
          noise_timer[0] = noise_hold;
        end else noise_timer[0]--;
        common_noise = noise[0];
      end
      for (int k = 0; k < NCLUSTER; k++) begin
        if (!noise_common) begin
          if (noise_timer[k] == 0) begin
            noise[k] = rng.range(-noise_amp, noise_amp);
            noise_timer[k] = rng.range(1, 2 * noise_hold);
          end else noise_timer[k]--;
          value = nominal[k] + noise[k] - sum[k];
        end else value = nominal[k] + common_noise - sum[k];
        if (forced[k]) value = forced_code[k];
        if (value < 0) value = 0;
        if (value > 63) value = 63;
        code[k] = 6'(value);
      end
    endfunction
  endclass

  // Acknowledge side of a regulator or PLL plant
  class lat_ack_plant #(
      int SIZE = NV
  );
    int count;
    int drop_latency;
    int drop_timer[SIZE];
    int late_timer[SIZE];
    bit ack[SIZE];
    bit req_seen[SIZE];
    fault_e fault[SIZE];
    int fault_extra[SIZE];
    int held_cycles[SIZE];

    // Request through the device's own two-flop synchronizer, and the code sampled under it
    lat_env env;
    string kind;
    bit req_sync[SIZE][2];
    bit sampling[SIZE];
    int sampled_code[SIZE];
    longint unsigned code_samples;
    longint unsigned late_samples;

    function new(int count, int drop_latency);
      this.count = count;
      this.drop_latency = drop_latency;
      foreach (fault[i]) begin
        fault[i] = FAULT_NONE;
        drop_timer[i] = -1;
        late_timer[i] = -1;
      end
    endfunction

    // Count a timer down, true in the cycle it runs out
    function bit expires(inout int timer);
      if (timer < 0) return 0;
      timer--;
      return timer < 0;
    endfunction

    // Sample the code in every cycle the synchronized request is high
    // The response still follows the request at the port, so no latency that a test counts from
    // the port moves. The synchronized view adds only this sampling and its check.
    function void sample_code(int domain, bit req, int code);
      bit seen;
      seen = req_sync[domain][1];
      req_sync[domain][1] = req_sync[domain][0];
      req_sync[domain][0] = req;
      if (!seen) begin
        sampling[domain] = 0;
        return;
      end
      code_samples++;
      if (!req) late_samples++;
      if (!sampling[domain]) begin
        sampling[domain] = 1;
        sampled_code[domain] = code;
        return;
      end
      if (code != sampled_code[domain])
        env.log.error(env.tick, $sformatf(
                      "%s %0d sampled code 0x%02x in %s with its synchronized request high, expected 0x%02x from its first sample",
                      kind, domain, code,
                      env.in_reset ? "a reset cycle" : $sformatf("cycle %0d", env.cycle),
                      sampled_code[domain]));
    endfunction

    // Give up the request that reset withdrew
    virtual function void abandon(int domain);
      late_timer[domain] = -1;
      drop_timer[domain] = -1;
    endfunction

    // Hold the acknowledge through reset when the fault asks for it
    // The device still takes the fall of its request at reset as an abandon, because a timer
    // left running would raise an acknowledge that no request explains once the hold ends.
    function bit held_through_reset(int domain, bit req, bit in_reset);
      if (fault[domain] != FAULT_HELD_THROUGH_RESET || !(in_reset || held_cycles[domain] > 0))
        return 0;
      ack[domain] = 1;
      if (!in_reset) held_cycles[domain]--;
      else begin
        held_cycles[domain] = fault_extra[domain];
        abandon(domain);
      end
      req_seen[domain] = req;
      return 1;
    endfunction

    // Count the drop down, and start one once the request is gone
    function void drop_step(int domain, bit req);
      if (expires(drop_timer[domain])) ack[domain] = 0;
      if (ack[domain] && !req && late_timer[domain] < 0 && drop_timer[domain] < 0 &&
          fault[domain] != FAULT_STUCK_HIGH)
        drop_timer[domain] = drop_latency;
    endfunction
  endclass

  // Regulator plant, one per voltage domain
  class lat_vreg_model extends lat_ack_plant #(NV);
    localparam int COUNT_MAX = NV;
    lat_rng rng;
    real volt_code[COUNT_MAX];
    int target[COUNT_MAX];
    int slew_cycles = 4;
    int move_slew[COUNT_MAX];
    int ack_latency = 8;
    int ack_timer[COUNT_MAX];
    int boot_vcode;
    abort_e abort_rule = ABORT_HOLD;
    int transitions[COUNT_MAX];

    function new(int count, longint unsigned seed, int start_code);
      super.new(count, 3);
      kind = "regulator";
      boot_vcode = 0;
      rng = new(seed ^ 64'hA5);
      foreach (volt_code[d]) begin
        volt_code[d] = real'(start_code);
        target[d] = start_code;
        move_slew[d] = slew_cycles;
        ack_timer[d] = -1;
      end
    endfunction

    // Lowest voltage code the domain may be at in this cycle
    function int volt_low(int domain);
      return int'($floor(volt_code[domain]));
    endfunction

    virtual function void abandon(int domain);
      super.abandon(domain);
      ack_timer[domain] = -1;
      target[domain] = volt_low(domain);
    endfunction

    // Come out of reset at the boot voltage or above
    function void hold_boot_voltage(int domain);
      if (target[domain] < boot_vcode) target[domain] = boot_vcode;
      if (volt_code[domain] < real'(boot_vcode)) volt_code[domain] = real'(boot_vcode);
    endfunction

    // Move the output toward the target at the slew of the move
    function void slew(int domain);
      real rate;
      rate = 1.0 / real'(move_slew[domain]);
      if (volt_code[domain] < real'(target[domain])) begin
        volt_code[domain] += rate;
        if (volt_code[domain] > real'(target[domain])) volt_code[domain] = real'(target[domain]);
      end else if (volt_code[domain] > real'(target[domain])) begin
        volt_code[domain] -= rate;
        if (volt_code[domain] < real'(target[domain])) volt_code[domain] = real'(target[domain]);
      end
    endfunction

    // Answer the request of one domain
    function void respond(int d, bit req, vcode_t code);
      int distance;

      // Late acknowledge of a withdrawn request
      if (expires(late_timer[d])) begin
        ack[d] = 1;
        drop_timer[d] = -1;
      end

      if (req && !req_seen[d]) begin
        // New request, at the slew set when it rises
        target[d] = int'(code);
        transitions[d]++;
        move_slew[d] = slew_cycles;
        distance = int'(code) > volt_low(d) ? int'(code) - volt_low(d) : volt_low(d) - int'(code);
        ack_timer[d] = ack_latency + move_slew[d] * distance;
        if (fault[d] == FAULT_LATE) ack_timer[d] += fault_extra[d];
        if (fault[d] == FAULT_MISSING) ack_timer[d] = -1;
        if (fault[d] == FAULT_ACK_AFTER_WITHDRAW) ack_timer[d] = -1;
        drop_timer[d] = -1;
      end else if (!req && req_seen[d]) begin
        // Withdrawal or the third phase
        if (!ack[d]) begin
          // An abandoned move stops where it is, unless the fault completes it late
          if (fault[d] != FAULT_ACK_AFTER_WITHDRAW && abort_rule == ABORT_HOLD)
            target[d] = volt_low(d);
          ack_timer[d] = -1;
          if (fault[d] == FAULT_ACK_AFTER_WITHDRAW) late_timer[d] = fault_extra[d];
        end else if (fault[d] != FAULT_STUCK_HIGH) begin
          drop_timer[d] = drop_latency;
        end
      end
      req_seen[d] = req;
      if (expires(ack_timer[d])) ack[d] = 1;
      drop_step(d, req);
    endfunction

    function void step(logic [NV-1:0] req, vcode_t code[NV], bit in_reset);
      for (int d = 0; d < count; d++) begin
        sample_code(d, req[d], int'(code[d]));
        slew(d);
        if (!held_through_reset(d, req[d], in_reset)) respond(d, req[d], code[d]);
        if (in_reset) hold_boot_voltage(d);
      end
    endfunction
  endclass

  // PLL plant, one per frequency domain
  class lat_pll_model extends lat_ack_plant #(NF);
    localparam int COUNT_MAX = NF;
    int freq_code[COUNT_MAX];
    int freq_pending[COUNT_MAX];
    bit relocking[COUNT_MAX];
    bit unlocked[COUNT_MAX];
    bit asked[COUNT_MAX];
    int lock_cycles = 20;
    int lock_timer[COUNT_MAX];

    function new(int count, int start_code);
      super.new(count, 2);
      kind = "PLL";
      foreach (freq_code[f]) begin
        freq_code[f] = start_code;
        freq_pending[f] = start_code;
        unlocked[f] = 1;
        lock_timer[f] = -1;
      end
    endfunction

    // Highest frequency code the output may run at in this cycle
    function int freq_high(int domain);
      if (relocking[domain] && freq_pending[domain] > freq_code[domain])
        return freq_pending[domain];
      return freq_code[domain];
    endfunction

    // Highest frequency code that the sequencer answers for
    // From reset to its first lock a PLL may run at any frequency, so only the code of a
    // request raised since the reset counts there.
    function int freq_bound(int domain);
      if (!unlocked[domain]) return freq_high(domain);
      return relocking[domain] && asked[domain] ? freq_pending[domain] : -1;
    endfunction

    virtual function void abandon(int domain);
      super.abandon(domain);
      lock_timer[domain] = -1;
    endfunction

    // Settle at the requested frequency and raise the acknowledge
    function void lock(int f);
      ack[f] = 1;
      freq_code[f] = freq_pending[f];
      relocking[f] = 0;
      if (asked[f]) unlocked[f] = 0;
    endfunction

    // Answer the request of one domain
    function void respond(int f, bit req, fcode_t code);
      if (expires(late_timer[f])) lock(f);
      if (req && !req_seen[f]) begin
        asked[f] = 1;
        freq_pending[f] = int'(code);
        relocking[f] = 1;
        lock_timer[f] = lock_cycles;
        if (fault[f] == FAULT_LATE) lock_timer[f] += fault_extra[f];
        if (fault[f] == FAULT_MISSING || fault[f] == FAULT_ACK_AFTER_WITHDRAW) lock_timer[f] = -1;
        drop_timer[f] = -1;
      end else if (!req && req_seen[f]) begin
        if (!ack[f]) begin
          lock_timer[f] = -1;
          if (fault[f] == FAULT_ACK_AFTER_WITHDRAW) late_timer[f] = fault_extra[f];
        end else if (fault[f] != FAULT_STUCK_HIGH) drop_timer[f] = drop_latency;
      end
      req_seen[f] = req;
      if (expires(lock_timer[f])) lock(f);
      drop_step(f, req);
    endfunction

    function void step(logic [NF-1:0] req, fcode_t code[NF], bit in_reset);
      for (int f = 0; f < count; f++) begin
        sample_code(f, req[f], int'(code[f]));
        if (!held_through_reset(f, req[f], in_reset)) respond(f, req[f], code[f]);
        if (in_reset) begin
          unlocked[f] = 1;
          asked[f] = 0;
        end
      end
    endfunction
  endclass

  // Cores: event counts, power, thermal model, gating
  class lat_core_model;
    lat_rng rng;
    int activity[NCORE];
    bit gated[NCORE];
    bit skip_beat[NCORE][TLM_BEATS];
    evt_count_t counts[NCORE][NEVENT];
    longint activity_sum[NCORE];
    bit emit_enable = 1;
    bit log_beats = 0;
    longint unsigned oos_tick[$];
    int oos_core[$];
    real power_mw[NCORE];
    real temp_c[NCLUSTER];
    real ambient_c = 45.0;
    real rth_c_per_w = 2.5;
    real tau_cycles = 200000.0;
    real dyn_mw_at_full = 3000.0;
    real leak_mw = 300.0;

    // Issue rate
    bit rate_enable = 1;
    int rate_forced[NCORE];
    int rate_lag = 2;
    issue_rate_t rate[NCORE];
    thr_level_t [NCORE-1:0] level_history[$];

    function new(longint unsigned seed);
      rng = new(seed ^ 64'h3C);
      foreach (activity[c]) begin
        activity[c] = 500;
        gated[c] = 0;
        foreach (counts[c][e]) counts[c][e] = '0;
        foreach (skip_beat[c][b]) skip_beat[c][b] = 0;
        rate_forced[c] = -1;
        rate[c] = '0;
      end
      foreach (temp_c[k]) temp_c[k] = ambient_c;
    endfunction

    function void set_cluster_activity(int k, int value);
      for (int c = 4 * k; c < 4 * k + 4; c++) activity[c] = value;
    endfunction

    // Drive a rate on every core of a cluster, or release them with a value of -1
    function void force_cluster_rate(int k, int value);
      for (int c = 4 * k; c < 4 * k + 4; c++) rate_forced[c] = value;
    endfunction

    // Issue rate of one core from its activity at a throttle level
    function issue_rate_t model_rate(int core, int level);
      int value;
      value = (15 * activity[core] * (8 - level)) / 8000;
      if (value > 15) value = 15;
      if (value < 0) value = 0;
      return 4'(value);
    endfunction

    // Rates of one cycle from the levels seen at the ports rate_lag cycles earlier
    // Levels of reset cycles count as 0, so the first rate_lag cycles after a reset run
    // unthrottled.
    function void rate_step(thr_level_t [NCORE-1:0] levels, bit in_reset);
      thr_level_t [NCORE-1:0] lagged;
      if (in_reset) begin
        level_history = {};
        foreach (rate[c]) rate[c] = '0;
        return;
      end
      if ($isunknown(levels)) levels = '0;
      level_history.push_back(levels);
      while (level_history.size() > rate_lag + 1) void'(level_history.pop_front());
      lagged = level_history.size() == rate_lag + 1 ? level_history[0] : '0;
      for (int c = 0; c < NCORE; c++) begin
        if (rate_forced[c] >= 0) rate[c] = 4'(rate_forced[c]);
        else if (rate_enable) rate[c] = model_rate(c, int'(lagged[c]));
        else rate[c] = '0;
      end
    endfunction

    // Add one cycle of activity times frequency to every core
    function void accumulate(const ref int fcodes[NF]);
      for (int c = 0; c < NCORE; c++)
      activity_sum[c] += longint'(activity[c]) * longint'(fcodes[c/CORES_PER_PLL]);
    endfunction

    // Count the events of the cycles since the last strobe, then start again
    function void count_epoch(int core);
      longint value;
      for (int e = 0; e < NEVENT; e++) begin
        value = activity_sum[core] * longint'(e + 1) / (64 * EPOCH_CYCLES);
        value += rng.range(0, 7);
        if (value > 65535) value = 65535;
        counts[core][e] = 16'(value);
      end
      activity_sum[core] = 0;
    endfunction

    // Power of one core in milliwatts
    function real core_power(int core, real volts, real mhz);
      real vnorm;
      if (gated[core]) return 0.0;
      vnorm = volts / 1.0;
      return dyn_mw_at_full * (real'(activity[core]) / 1000.0) * vnorm * vnorm * (mhz / 3000.0) +
          leak_mw * vnorm * (1.0 + (temp_c[core / 4] - 45.0) / 50.0);
    endfunction

    // Advance the thermal model by some cycles
    function void thermal_step(real cycles);
      real cluster_w;
      for (int k = 0; k < NCLUSTER; k++) begin
        cluster_w = 0.0;
        for (int c = 4 * k; c < 4 * k + 4; c++) cluster_w += power_mw[c] / 1000.0;
        temp_c[k] += (ambient_c + rth_c_per_w * cluster_w - temp_c[k]) * cycles / tau_cycles;
      end
    endfunction

  endclass

  // Rail-current sampler
  class lat_cur_adc;
    int period = 400;
    int phase[NRAIL];
    bit forced[NRAIL];
    int forced_value[NRAIL];
    real amps_per_lsb = 0.05;
    int timer[NRAIL];
    bit enable = 1;
    lat_schedule samples;

    // Send one sample on a rail in a given tick, besides the periodic ones
    function void sample_at(longint unsigned at_tick, int rail, int value);
      samples.add(at_tick, rail, value);
    endfunction

    function new();
      samples = new();
      foreach (phase[r]) begin
        phase[r]  = 37 + 13 * r;
        timer[r]  = phase[r];
        forced[r] = 0;
      end
    endfunction
  endclass

  // Port monitor counters
  class lat_port_monitor;
    longint unsigned thr_changes;
    longint unsigned ps_landings;
    longint unsigned epochs;
  endclass

  // DVFS safety monitor
  class lat_dvfs_monitor;
    vf_entry_t vf[NPSTATE];
    bit dirty = 1;
    longint unsigned checks;
    longint unsigned violations;
    longint unsigned unlocked_cycles;
    bit enable = 1;

    // Highest frequency code the table allows at a voltage code
    function int fmax_at(int vcode);
      int best;
      best = -1;
      for (int p = 0; p < NPSTATE; p++)
      if (int'(vf[p].vcode) <= vcode && int'(vf[p].fcode) > best) best = int'(vf[p].fcode);
      return best;
    endfunction
  endclass

  // Per-cycle callback of a test, run after the port monitor
  virtual class lat_hook;
    pure virtual function void cycle(lat_env env);
  endclass

  // Throttle level expected at a group's ports in one tick
  typedef struct {
    longint unsigned tick;
    int group;
    int level;
    bit must_change;
  } thr_expect_t;

  // Bench environment
  class lat_env;
    virtual lat_pmc_if vif;
    lat_log log;
    lat_rng rng;
    lat_clock_reset clock;
    lat_apb_agent apb;
    lat_detector_model detector;
    lat_core_model cores;
    lat_vreg_model vreg;
    lat_pll_model pll;
    lat_cur_adc adc;
    lat_port_monitor ports;
    lat_dvfs_monitor safety;
    string case_dir;
    longint unsigned seed;

    // Cycle counting: tick counts every cycle since the start, cycle counts from reset release
    longint unsigned tick;
    longint unsigned cycle;
    longint unsigned reset_release_tick;
    bit in_reset;
    bit rst_logged;
    bit first_cycle;
    logic [NV-1:0] last_vreq;
    logic [NF-1:0] last_freq;
    thr_level_t [NCORE-1:0] last_levels;
    bit ports_primed;
    bit tlm_armed;
    longint unsigned tlm_first;
    int safety_volt[NV];
    int safety_fmax[NV];
    longint unsigned max_ticks = 2000000;

    // Logging switches
    bit log_codes = 1;
    bit log_ports = 1;
    bit log_plant = 1;
    bit log_current = 1;
    bit log_therm = 0;
    bit log_rates = 1;
    issue_rate_t [NCORE-1:0] last_rates;
    logic [NCORE-1:0] last_pg;
    int therm_period = 1024;
    bit therm_enable = 1;
    bit check_epoch = 1;

    // Acknowledged regulator codes and their P-states, for the detector margin
    int gb_step;
    int vack_code[NV];
    int vack_index[NV];
    bit vack_known[NV];
    longint unsigned margin_acks;
    longint unsigned margin_ambiguous;
    longint unsigned margin_unresolved;

    // Test hooks and throttle expectations
    lat_hook hooks[$];
    thr_expect_t thr_expect[$];
    longint unsigned thr_checked;

    function new(virtual lat_pmc_if vif);
      string dir;
      this.vif = vif;
      if (!$value$plusargs("CASE_DIR=%s", dir)) dir = ".";
      case_dir = dir;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      log = new(case_dir, "bench.log");
      rng = new(seed);
      clock = new(vif);
      apb = new(vif, this);
      detector = new(seed);
      cores = new(seed);
      vreg = new(NV, seed, 200);
      pll = new(NF, 100);
      vreg.env = this;
      pll.env = this;
      adc = new();
      ports = new();
      safety = new();
      void'($value$plusargs("MAX_TICKS=%d", max_ticks));
      load_vf_reset();

      // Regulators come out of reset at the lowest voltage of the reset table or above
      vreg.boot_vcode = int'(safety.vf[0].vcode);
    endfunction

    // Take the VF table reset contents from the header
    function void load_vf_reset();
      int index;
      reg_info_t info;
      logic [31:0] value;
      safety.dirty = 1;
      index = reg_index("DVFS_VF");
      if (index < 0) begin
        for (int p = 0; p < NPSTATE; p++) begin
          safety.vf[p].vcode = 8'(100 + 8 * p);
          safety.vf[p].fcode = 8'(40 + 10 * p);
        end
        return;
      end
      info = reg_info(index);
      for (int p = 0; p < NPSTATE && p < int'(info.count); p++) begin
        value = reg_reset(index, p);
        safety.vf[p] = vf_from_word(value);
      end
    endfunction

    // Decode a VF table word, voltage code in bits 15:8 and frequency code in bits 7:0
    virtual function vf_entry_t vf_from_word(logic [31:0] value);
      vf_entry_t entry;
      entry.vcode = value[15:8];
      entry.fcode = value[7:0];
      return entry;
    endfunction

    // Called by the APB agent for every completed transfer
    function void apb_done(apb_xfer_t xfer);
      int index;
      reg_info_t info;
      int element;
      if (xfer.write)
        log.line($sformatf(
                 "WR %0d %03x %08x %1x %0d %0d",
                 xfer.tick,
                 xfer.addr,
                 xfer.data,
                 xfer.strb,
                 xfer.prot,
                 xfer.slverr
                 ));
      else begin
        log.line($sformatf(
                 "RD %0d %03x %08x %0d %0d", xfer.tick, xfer.addr, xfer.data, xfer.prot, xfer.slverr
                 ));
        log_event_read(apb.last_setup_tick, xfer.addr, xfer.data, xfer.slverr);
      end
      if (!xfer.write || xfer.slverr) return;
      index = reg_index("GB_STEP");
      if (index >= 0 && xfer.addr == reg_info(index).addr && xfer.strb[0])
        gb_step = int'(xfer.data[4:0]);
      if (xfer.strb != 4'hf) return;
      index = reg_index("DVFS_VF");
      if (index < 0) return;
      info = reg_info(index);
      if (xfer.addr >= info.addr && xfer.addr < info.addr + info.count * info.stride &&
          (xfer.addr - info.addr) % info.stride == 0) begin
        element = (xfer.addr - info.addr) / info.stride;
        safety.vf[element] = vf_from_word(xfer.data);
        safety.dirty = 1;
      end
    endfunction

    // Log event-log and IRQ_STATUS reads with the tick of their setup phase
    function void log_event_read(longint unsigned setup_tick, logic [13:0] addr,
                                 logic [31:0] data, bit slverr);
      string names[6] = '{
          "DRP_EVENT_LOG",
          "DRP_EVENT_TS_LO",
          "DRP_EVENT_TS_HI",
          "DRP_EVENT_DROPPED",
          "DRP_EVENT_COUNT",
          "IRQ_STATUS"
      };
      int index;
      foreach (names[i]) begin
        index = reg_index(names[i]);
        if (index >= 0 && int'(addr) == int'(reg_info(index).addr)) begin
          log.line($sformatf("EVR %0d %03x %08x %0d", setup_tick, addr, data, slverr));
          return;
        end
      end
    endfunction

    // Start the clock, the plant and the cycle loop, then leave reset
    task start(int reset_cycles = 8);
      apb.idle();
      drive_inputs();
      clock.schedule(0, reset_cycles + 1);
      clock.start();
      fork
        cycle_loop();
      join_none
      wait_tick(longint'(reset_cycles) + 1);
    endtask

    // Waits return just after the cycle loop has processed the tick
    task wait_cycles(int n);
      repeat (n) begin
        @(negedge vif.clk);
        #1;
      end
    endtask

    task wait_tick(longint unsigned target);
      while (tick < target) begin
        @(negedge vif.clk);
        #1;
      end
    endtask

    // Wait for epoch cycle e of the timebase
    task wait_epoch_cycle(int e);
      wait_cycles(1);
      while (in_reset || (cycle % EPOCH_CYCLES) != longint'(e)) wait_cycles(1);
    endtask

    // Hold reset for some cycles from the next tick and wait for cycle 0
    task reset(int cycles);
      longint unsigned from;
      from = tick + 1;
      clock.schedule(from, cycles);
      wait_tick(from + longint'(cycles));
    endtask

    // Hold reset for some cycles from a given tick, without waiting
    function void reset_at(longint unsigned from, int cycles);
      clock.schedule(from, cycles);
    endfunction

    function void drive_inputs();
      for (int k = 0; k < NCLUSTER; k++) vif.drp_code[k] = detector.code[k];
      vif.tlm_valid = '0;
      vif.tlm_data = '0;
      vif.core_pg = '0;
      vif.issue_rate = '0;
      vif.vreg_ack = '0;
      vif.pll_ack = '0;
      vif.cur_valid = '0;
      vif.cur_sample = '0;
      vif.therm_valid = '0;
      vif.therm_code = '0;
    endfunction

    // One cycle of the plant and monitors, run at each falling edge
    task cycle_loop();
      forever begin
        @(negedge vif.clk);
        tick++;
        vif.rst_n = clock.level(tick);
        if (vif.rst_n !== 1'b1) begin
          // The register block holds its reset table from the first reset cycle
          if (!in_reset) begin
            log.line($sformatf("RST %0d 0", tick));
            load_vf_reset();
            forget_acks();
          end
          in_reset = 1;
        end else begin
          if (in_reset) begin
            log.line($sformatf("RST %0d 1", tick));
            reset_release_tick = tick;
            cycle = 0;
            first_cycle = 1;
          end else begin
            cycle++;
            first_cycle = 0;
          end
          in_reset = 0;
        end
        if (tick > max_ticks) begin
          log.error(tick, $sformatf("watchdog: %0d cycles reached", max_ticks));
          $display("TEST FAILED (watchdog)");
          log.close();
          $finish;
        end
        monitor_ports();
        check_thr_expect();
        foreach (hooks[i]) hooks[i].cycle(this);
        plant_step();
      end
    endtask

    // Expect a group's ports at a level in a tick, and with must_change not in the tick before
    function void expect_thr(longint unsigned at_tick, int group, int level, bit must_change = 1);
      thr_expect_t item;
      item.tick = at_tick;
      item.group = group;
      item.level = level;
      item.must_change = must_change;
      thr_expect.push_back(item);
    endfunction

    function void check_thr_expect();
      for (int i = thr_expect.size() - 1; i >= 0; i--) begin
        if (thr_expect[i].tick > tick) continue;
        if (thr_expect[i].tick < tick || in_reset) begin
          log.error(tick, $sformatf(
                    "throttle expectation of tick %0d was not checked", thr_expect[i].tick));
          thr_expect.delete(i);
          continue;
        end
        thr_checked++;
        for (int c = 16 * thr_expect[i].group; c < 16 * thr_expect[i].group + 16; c++) begin
          if (int'(vif.core_thr_level[c]) != thr_expect[i].level ||
              (thr_expect[i].must_change && vif.core_thr_update[c] !== 1'b1)) begin
            log.error(tick, $sformatf(
                      "core %0d of group %0d: expected level %0d%s, seen %0d (update %0b)",
                      c,
                      thr_expect[i].group,
                      thr_expect[i].level,
                      thr_expect[i].must_change ? " changing in this cycle" : "",
                      vif.core_thr_level[c],
                      vif.core_thr_update[c]
                      ));
            break;
          end
        end
        thr_expect.delete(i);
      end
    endfunction

    // Sample the core ports and the DVFS ports
    function void monitor_ports();
      thr_level_t [NCORE-1:0] levels;
      logic [NCORE-1:0] updates;
      logic [NCORE-1:0] epoch_mask;
      string text;
      bit any_change;
      if (in_reset) begin
        ports_primed = 0;
        return;
      end
      levels = vif.core_thr_level;
      updates = vif.core_thr_update;
      any_change = !ports_primed;

      // Compare per core only when the vector moved or an update bit is up
      if (!ports_primed) begin
        if (levels != '0) log.error(tick, "throttle level not 0 in the first cycle after reset");
        if (updates != '0) log.error(tick, "throttle update high in the first cycle after reset");
      end else if (levels != last_levels || updates != '0) begin
        any_change = levels != last_levels;
        for (int c = 0; c < NCORE; c++)
        if ((levels[c] != last_levels[c]) !== updates[c])
          log.error(tick, $sformatf(
                    "core %0d throttle update %0b does not match a level change", c, updates[c]));
      end
      if (any_change) begin
        ports.thr_changes++;
        if (log_ports) begin
          text = "";
          for (int c = 0; c < NCORE; c++) text = {text, $sformatf("%0d", levels[c])};
          log.line($sformatf("THR %0d %s", tick, text));
        end
      end
      last_levels = levels;

      // P-state landings
      if (vif.core_pstate_update != '0) begin
        ports.ps_landings++;
        if (log_ports) begin
          text = "";
          for (int c = 0; c < NCORE; c++) text = {text, $sformatf("%1x", vif.core_pstate[c])};
          log.line($sformatf("PS %0d %016x %s", tick, vif.core_pstate_update, text));
        end
      end

      // Epoch strobes
      epoch_mask = vif.core_epoch;
      if (epoch_mask != '0) begin
        ports.epochs++;
        if (log_ports) log.line($sformatf("EP %0d %016x", tick, epoch_mask));
        if (check_epoch && (epoch_mask != '1 || (cycle % EPOCH_CYCLES) != 3))
          log.error(tick, $sformatf(
                    "epoch strobe %016x at epoch cycle %0d", epoch_mask, cycle % EPOCH_CYCLES));
      end else if (check_epoch && (cycle % EPOCH_CYCLES) == 3 && cycle >= 3 && !first_cycle)
        log.error(tick, $sformatf("no epoch strobe at epoch cycle 3 (cycle %0d)", cycle));
      ports_primed = 1;
    endfunction

    // Advance every plant model by one cycle and drive the inputs of the next
    function void plant_step();
      vcode_t vcodes[NV];
      fcode_t fcodes[NF];
      logic [NV-1:0] vreq;
      logic [NF-1:0] freq;
      logic [NV-1:0] vack_before;
      logic [NF-1:0] fack_before;
      logic [NCORE-1:0] valid;
      logic [NCORE-1:0][31:0] data;
      int core;
      int slot_offset;
      int current[NCLUSTER];
      string text;

      // Detector codes, with the droop of the cluster currents driven in the last tick
      if (detector.current_gain != 0 || detector.current_primed) begin
        for (int k = 0; k < NCLUSTER; k++) begin
          current[k] = 0;
          for (int c = 4 * k; c < 4 * k + 4; c++)
          if (!cores.gated[c]) current[k] += int'(cores.rate[c]);
        end
        detector.follow_current(current, in_reset);
      end
      update_margin();
      detector.step(tick);
      text = "";
      for (int k = 0; k < NCLUSTER; k++) begin
        vif.drp_code[k] = detector.code[k];
        if (detector.code[k] != detector.last_logged[k]) begin
          text = {text, $sformatf(" %0d:%0d", k, detector.code[k])};
          detector.last_logged[k] = detector.code[k];
        end
      end
      if (log_codes && text != "") log.line($sformatf("DRP %0d%s", tick, text));

      // Regulators and PLLs
      for (int d = 0; d < NV; d++) begin
        vcodes[d] = vif.vreg_code[d];
        vreq[d] = vif.vreg_req[d] === 1'b1;
        vack_before[d] = vreg.ack[d];
      end
      for (int f = 0; f < NF; f++) begin
        fcodes[f] = vif.pll_code[f];
        freq[f] = vif.pll_req[f] === 1'b1;
        fack_before[f] = pll.ack[f];
      end
      vreg.step(vreq, vcodes, in_reset);
      pll.step(freq, fcodes, in_reset);
      for (int d = 0; d < NV; d++)
      if (!in_reset && vreq[d] && vreg.ack[d] && !vack_before[d]) note_ack(d, int'(vcodes[d]));
      for (int d = 0; d < NV; d++) vif.vreg_ack[d] = vreg.ack[d];
      for (int f = 0; f < NF; f++) vif.pll_ack[f] = pll.ack[f];
      log_plant_changes(vreq, vcodes, vack_before, freq, fcodes, fack_before);
      check_dvfs_ports(vreq, vcodes, freq, fcodes);
      check_safety();

      // Core power and thermal model, refreshed every 64 cycles
      if (tick % 64 == 0) begin
        for (int c = 0; c < NCORE; c++)
        cores.power_mw[c] = cores.core_power(c, volts_of_core(c), mhz_of_core(c));
        cores.thermal_step(64.0);
      end

      // Count the finished epoch at the strobe, then send one beat a cycle in the slots
      valid = '0;
      data  = '0;
      if (in_reset) begin
        tlm_armed = 0;
        for (int c = 0; c < NCORE; c++) cores.activity_sum[c] = 0;
      end else begin
        cores.accumulate(pll.freq_code);
        if (vif.core_epoch != '0) begin
          tlm_armed = 1;
          tlm_first = tick - 3 + longint'(TLM_SLOT_BASE);
          for (int c = 0; c < NCORE; c++) cores.count_epoch(c);
        end
      end
      if (tlm_armed && cores.emit_enable && tick >= tlm_first && tick < tlm_first + NSLOT) begin
        core = int'((tick - tlm_first) / TLM_BEATS);
        slot_offset = int'((tick - tlm_first) % TLM_BEATS);
        if (!cores.gated[core]) begin
          if (!cores.skip_beat[core][slot_offset]) begin
            valid[core] = 1;
            data[core]  = {cores.counts[core][2*slot_offset+1], cores.counts[core][2*slot_offset]};
            if (cores.log_beats)
              log.line($sformatf("TLM %0d %0d %0d %08x", tick, core, slot_offset, data[core]));
          end else cores.skip_beat[core][slot_offset] = 0;
        end
      end
      while (cores.oos_tick.size() > 0 && cores.oos_tick[0] <= tick) begin
        valid[cores.oos_core[0]] = 1;
        data[cores.oos_core[0]]  = 32'hBAD0_0000 | 32'(cores.oos_core[0]);
        if (cores.log_beats)
          log.line($sformatf("TLM %0d %0d 9 %08x", tick, cores.oos_core[0], data[cores.oos_core[0]]
                   ));
        void'(cores.oos_tick.pop_front());
        void'(cores.oos_core.pop_front());
      end
      vif.tlm_valid = valid;
      vif.tlm_data  = data;
      for (int c = 0; c < NCORE; c++) vif.core_pg[c] = cores.gated[c];
      drive_rates();

      // Rail current every sampling period
      vif.cur_valid = '0;
      for (int r = 0; r < NRAIL; r++) begin
        if (!adc.enable) continue;
        if (adc.timer[r] == 0) begin
          adc.timer[r] = adc.period - 1;
          vif.cur_valid[r] = 1'b1;
          vif.cur_sample[r] = adc.forced[r] ? 12'(adc.forced_value[r]) : rail_current_code(r);
          if (log_current) log.line($sformatf("CUR %0d %0d %0d", tick, r, vif.cur_sample[r]));
        end else adc.timer[r]--;
      end
      while (adc.samples.due(tick)) begin
        if (adc.samples.tick[0] == tick) begin
          vif.cur_valid[adc.samples.index[0]]  = 1'b1;
          vif.cur_sample[adc.samples.index[0]] = 12'(adc.samples.value[0]);
          if (log_current)
            log.line($sformatf("CUR %0d %0d %0d", tick, adc.samples.index[0], adc.samples.value[0]));
        end
        adc.samples.pop();
      end

      // Thermal sensors
      vif.therm_valid = '0;
      if (therm_enable) begin
        for (int k = 0; k < NCLUSTER; k++) begin
          if (((tick + 64 * k) % therm_period) == 0) begin
            vif.therm_valid[k] = 1'b1;
            vif.therm_code[k]  = therm_code_of(k);
            if (log_therm) log.line($sformatf("THM %0d %0d %0d", tick, k, vif.therm_code[k]));
          end
        end
      end
    endfunction

    // Issue rates and gating of this cycle, logged at a change and in cycle 0
    function void drive_rates();
      issue_rate_t [NCORE-1:0] rates;
      logic [NCORE-1:0] pg;
      string text;
      cores.rate_step(vif.core_thr_level, in_reset);
      for (int c = 0; c < NCORE; c++) rates[c] = cores.rate[c];
      vif.issue_rate = rates;
      pg = vif.core_pg;
      if (in_reset) return;
      if (log_rates && (first_cycle || rates != last_rates)) begin
        text = "";
        for (int c = 0; c < NCORE; c++) text = {text, $sformatf("%1x", rates[c])};
        log.line($sformatf("IR %0d %s", tick, text));
      end
      if (log_rates && (first_cycle || pg != last_pg))
        log.line($sformatf("PG %0d %016x", tick, pg));
      last_rates = rates;
      last_pg = pg;
    endfunction

    // Log every change of a regulator or PLL port
    function void log_plant_changes(logic [NV-1:0] vreq, vcode_t vcodes[NV],
                                    logic [NV-1:0] vack_before, logic [NF-1:0] freq,
                                    fcode_t fcodes[NF], logic [NF-1:0] fack_before);
      if (!log_plant) return;
      for (int d = 0; d < NV; d++)
      if (vreg.ack[d] != vack_before[d] || vreq[d] != last_vreq[d])
        log.line($sformatf(
                 "VREG %0d %0d %0d %02x %0d %0d",
                 tick,
                 d,
                 vreq[d],
                 vcodes[d],
                 vreg.ack[d],
                 vreg.volt_low(
                     d
                 )
                 ));
      for (int f = 0; f < NF; f++)
      if (pll.ack[f] != fack_before[f] || freq[f] != last_freq[f])
        log.line($sformatf(
                 "PLL %0d %0d %0d %02x %0d %0d",
                 tick,
                 f,
                 freq[f],
                 fcodes[f],
                 pll.ack[f],
                 pll.freq_high(
                     f
                 )
                 ));
    endfunction

    // Handshake rules seen at the regulator and PLL ports
    logic [NV-1:0] vack_history[3];
    logic [NF-1:0] fack_history[3];
    int vcode_held[NV];
    int fcode_held[NF];
    int vdone_code[NV];
    longint unsigned vchange_epoch[NV];
    int vchanges_in_epoch[NV];
    bit vdone_valid[NV];
    longint unsigned vchanges;
    longint unsigned handshake_checks;

    // Shift the acknowledge histories and keep the requests of this cycle
    function void remember_ports(logic [NV-1:0] vreq, logic [NF-1:0] freq);
      vack_history[2] = vack_history[1];
      vack_history[1] = vack_history[0];
      for (int d = 0; d < NV; d++) vack_history[0][d] = vreg.ack[d];
      fack_history[2] = fack_history[1];
      fack_history[1] = fack_history[0];
      for (int f = 0; f < NF; f++) fack_history[0][f] = pll.ack[f];
      last_vreq = vreq;
      last_freq = freq;
    endfunction

    // Check that a request rises after a low acknowledge and holds its code, and give the code held
    function int check_request(string kind, int domain, bit req, bit last, bit ack_before, int code,
                               int held);
      if (req && !last) begin
        handshake_checks++;
        if (ack_before)
          log.error(tick, $sformatf("%s %0d request rose with its acknowledge high 3 cycles before",
                                    kind, domain));
        return code;
      end
      if (req && last && code != held)
        log.error(tick, $sformatf("%s %0d code changed while requested", kind, domain));
      return held;
    endfunction

    function void check_dvfs_ports(logic [NV-1:0] vreq, vcode_t vcodes[NV], logic [NF-1:0] freq,
                                   fcode_t fcodes[NF]);
      longint unsigned epoch;
      if (in_reset) begin
        remember_ports(vreq, freq);

        // Forget the voltage changes before reset, because the timebase and its epochs restart
        for (int d = 0; d < NV; d++) vdone_valid[d] = 0;
        return;
      end
      for (int d = 0; d < NV; d++) begin
        vcode_held[d] = check_request("regulator", d, vreq[d], last_vreq[d], vack_history[2][d],
                                      int'(vcodes[d]), vcode_held[d]);

        // Count voltage changes by the epoch in which the sequencer takes the acknowledge
        if (vreq[d] && vreg.ack[d] && !vack_history[0][d]) begin
          epoch = (cycle + 3) / EPOCH_CYCLES;
          if (!vdone_valid[d] || vdone_code[d] != int'(vcodes[d])) begin
            vchanges++;
            if (vdone_valid[d] && vchange_epoch[d] == epoch) begin
              vchanges_in_epoch[d]++;
              log.error(tick, $sformatf("regulator %0d changed voltage twice in epoch %0d", d, epoch
                        ));
            end
            vchange_epoch[d] = epoch;
          end
          vdone_valid[d] = 1;
          vdone_code[d]  = int'(vcodes[d]);
        end
      end
      for (int f = 0; f < NF; f++)
        fcode_held[f] = check_request("PLL", f, freq[f], last_freq[f], fack_history[2][f],
                                      int'(fcodes[f]), fcode_held[f]);
      remember_ports(vreq, freq);
    endfunction

    // Check every PLL against the table frequency of its regulator voltage
    // A PLL between reset and its first lock is checked only on the code it relocks to.
    function void check_safety();
      int v;
      int fmax;
      int freq;
      if (!safety.enable) return;

      // Refresh the ceiling of a regulator only when its voltage or the table moved
      for (int d = 0; d < NV; d++) begin
        v = vreg.volt_low(d);
        if (safety.dirty || v != safety_volt[d]) begin
          safety_volt[d] = v;
          safety_fmax[d] = safety.fmax_at(v);
        end
      end
      safety.dirty = 0;
      for (int f = 0; f < NF; f++) begin
        fmax = safety_fmax[f/F_PER_V];
        freq = pll.freq_bound(f);
        safety.checks++;
        if (pll.unlocked[f]) safety.unlocked_cycles++;
        if (freq > fmax) begin
          safety.violations++;
          log.error(tick, $sformatf(
                    "DVFS safety: PLL %0d may run at code %0d above %0d allowed at voltage code %0d",
                    f, freq, fmax, safety_volt[f/F_PER_V]));
        end
      end
    endfunction

    // Drop the acknowledged codes at reset, because the register block restarts at GB_STEP 0
    function void forget_acks();
      gb_step = 0;
      foreach (vack_known[d]) vack_known[d] = 0;
    endfunction

    // Take the P-state of an acknowledged code from the table and GB_STEP in force
    // The code is min(255, vcode + L * GB_STEP) for a level L of 0 to 3. When several P-states
    // give the code, the one acknowledged before is kept if it is among them, else the one
    // with the smallest margin, and the choice is counted.
    function void note_ack(int d, int code);
      int found;
      int best;
      bit keep;
      found = 0;
      best = -1;
      keep = 0;
      for (int q = 0; q < NPSTATE; q++) begin
        bit hit;
        hit = 0;
        for (int level = 0; level < 4; level++) begin
          int value;
          value = int'(safety.vf[q].vcode) + level * gb_step;
          if (value > 255) value = 255;
          if (value == code) hit = 1;
        end
        if (!hit) continue;
        found++;
        if (vack_known[d] && vack_index[d] == q) keep = 1;
        if (best < 0 || safety.vf[q].vcode > safety.vf[best].vcode) best = q;
      end
      margin_acks++;
      if (found == 0) begin
        margin_unresolved++;
        if (detector.volt_gain != 0.0)
          log.error(tick, $sformatf(
                    "regulator %0d acknowledged code 0x%02x, which no P-state gives at GB_STEP %0d",
                    d, code, gb_step));
        vack_known[d] = 0;
        return;
      end
      if (found > 1) margin_ambiguous++;
      vack_code[d] = code;
      vack_index[d] = keep ? vack_index[d] : best;
      vack_known[d] = 1;
    endfunction

    // Margin of a voltage domain in codes above its acknowledged P-state's table code
    function int margin_of(int d);
      if (!vack_known[d]) return 0;
      return vack_code[d] - int'(safety.vf[vack_index[d]].vcode);
    endfunction

    // Detector term of every cluster, from its rail or the smallest margin of its cores
    function void update_margin();
      int margin;
      for (int k = 0; k < NCLUSTER; k++) begin
        if (in_reset || detector.volt_gain == 0.0) begin
          detector.volt_term[k] = 0;
          continue;
        end
        if (NV == NRAIL) margin = margin_of(k / 4);
        else begin
          margin = margin_of(4 * k);
          for (int d = 4 * k + 1; d < 4 * k + 4; d++) if (margin_of(d) < margin) margin = margin_of(d);
        end
        detector.volt_term[k] = int'($floor(detector.volt_gain * real'(margin)));
      end
    endfunction

    function int domain_of_core_v(int c);
      return c / CORES_PER_V;
    endfunction

    function real volts_of_core(int c);
      return VOLT_BASE + VOLT_STEP * vreg.volt_code[c/CORES_PER_V];
    endfunction

    function real mhz_of_core(int c);
      return MHZ_STEP * real'(pll.freq_code[c/CORES_PER_PLL]);
    endfunction

    // Rail current code from the power of the cores of the rail
    function cur_code_t rail_current_code(int r);
      real amps;
      int  value;
      amps = 0.0;
      for (int c = 16 * r; c < 16 * r + 16; c++)
      amps += cores.power_mw[c] / 1000.0 / volts_of_core(c);
      value = int'(amps / adc.amps_per_lsb);
      if (value > 4095) value = 4095;
      if (value < 0) value = 0;
      return 12'(value);
    endfunction

    // Thermal code at 0.25 degrees per step
    function therm_code_t therm_code_of(int k);
      int value;
      value = int'(cores.temp_c[k] * 4.0);
      if (value > 1023) value = 1023;
      if (value < 0) value = 0;
      return 10'(value);
    endfunction

    function void schedule_oos_beat(int core, longint unsigned at_tick);
      int position;
      position = cores.oos_tick.size();
      while (position > 0 && cores.oos_tick[position-1] > at_tick) position--;
      cores.oos_tick.insert(position, at_tick);
      cores.oos_core.insert(position, core);
    endfunction
  endclass

  // Log o_irq when it changes, and in cycle 0
  class lat_irq_logger extends lat_hook;
    logic last;

    virtual function void cycle(lat_env env);
      if (env.in_reset) return;
      if ($isunknown(env.vif.irq)) env.log.error(env.tick, "o_irq is X");
      if (env.first_cycle || env.vif.irq !== last)
        env.log.line($sformatf("IRQ %0d %0d", env.tick, env.vif.irq));
      last = env.vif.irq;
    endfunction
  endclass

  // Base of every top-level test
  class lat_test_base;
    lat_env env;
    string  name;

    // Set up the plant before the clock starts
    virtual function void configure();
    endfunction

    virtual task run();
      env.log.error(env.tick, "test has no run task");
    endtask

    // Record a failed check
    function void error(string text);
      env.log.error(env.tick, text);
    endfunction

    function void note(string text);
      env.log.note(env.tick, text);
    endfunction

    function void check_eq(string what, longint unsigned seen, longint unsigned expected);
      if (seen != expected)
        error($sformatf("%s: expected 0x%0x, seen 0x%0x", what, expected, seen));
    endfunction

    // Register access shortcuts
    task write(string reg_name, logic [31:0] data, int element = 0, bit expect_error = 0,
               longint unsigned setup_tick = 0);
      bit slverr;
      env.apb.write(14'(reg_addr(reg_name, element)), data, slverr, 4'hf, -1, setup_tick);
      if (slverr != expect_error)
        error($sformatf(
              "write %s[%0d] = 0x%08x: PSLVERR %0d, expected %0d",
              reg_name,
              element,
              data,
              slverr,
              expect_error
              ));
    endtask

    task read(string reg_name, output logic [31:0] data, input int element = 0);
      bit slverr;
      env.apb.read(14'(reg_addr(reg_name, element)), data, slverr);
      if (slverr) error($sformatf("read %s[%0d]: PSLVERR", reg_name, element));
    endtask

    function logic [31:0] reset_value(string reg_name, int element = 0);
      return reg_reset(reg_index(reg_name), element);
    endfunction

    // Finish with the verdict
    function void finish();
      env.log.line($sformatf("END %0d", env.tick));
      if (env.log.errors == 0) begin
        $display("%s: 0 errors", name);
        $display("TEST PASSED");
      end else begin
        $display("%s: %0d errors", name, env.log.errors);
        $display("TEST FAILED");
      end
      env.log.close();
    endfunction
  endclass

  `include "lat_tests_inc.svh"

endpackage
