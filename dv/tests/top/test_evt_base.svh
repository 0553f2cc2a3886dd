// Event log test helpers

// Alternate cross and re-arm codes on the clusters of a mask from one tick until another
class evt_ringer extends lat_hook;
  longint unsigned from;
  longint unsigned stop;
  logic [NCLUSTER-1:0] mask;

  virtual function void cycle(lat_env env);
    if (env.tick < from || env.tick > stop) return;
    for (int k = 0; k < NCLUSTER; k++) begin
      if (!mask[k]) continue;
      env.detector.forced[k] = env.tick < stop;
      env.detector.forced_code[k] = (env.tick - from) % 2 == 0 ? 30 : 40;
    end
  endfunction
endclass

virtual class test_evt_base extends test_drp_base;

  lat_irq_logger irq_log;
  int irq_rises;
  bit irq_last;
  bit counting;

  // Log o_irq from cycle 0 on
  virtual function void configure();
    irq_log = new();
    env.hooks.push_back(irq_log);
    env.adc.enable = 0;
    env.therm_enable = 0;
  endfunction

  // Enable the overflow interrupt alone and count the rises of o_irq
  task evt_start();
    write("IRQ_ENABLE", 32'h1 << 10);
    if (counting) return;
    counting = 1;
    fork
      count_irq();
    join_none
  endtask

  task count_irq();
    forever begin
      env.wait_cycles(1);
      if (!env.in_reset && env.vif.irq === 1'b1 && !irq_last) irq_rises++;
      irq_last = !env.in_reset && env.vif.irq === 1'b1;
    end
  endtask

  // Cross cluster k in tick t at a code, re-arm in the next tick and release
  function void trip_at(longint unsigned t, int cluster, int code = 30);
    env.detector.force_at(t, cluster, code);
    env.detector.force_at(t + 1, cluster, 48);
    env.detector.force_at(t + 2, cluster, -1);
  endfunction

  // Cross every cluster of a mask in tick t
  function void trip_mask(longint unsigned t, logic [NCLUSTER-1:0] mask, int code = 30);
    for (int k = 0; k < NCLUSTER; k++) if (mask[k]) trip_at(t, k, code);
  endfunction

  // Timebase of a tick
  function longint unsigned timebase(longint unsigned t);
    return t - env.reset_release_tick;
  endfunction

  // Read with the setup phase in an exact tick
  task read_at(string name, longint unsigned setup_tick, output logic [31:0] data,
               input bit expect_error = 0);
    bit slverr;
    env.apb.read(14'(reg_addr(name)), data, slverr, -1, setup_tick);
    if (slverr != expect_error)
      error($sformatf("read %s at tick %0d: PSLVERR %0d, expected %0d", name, setup_tick, slverr,
                      expect_error));
  endtask

  // Pop one entry, and read its timestamp when it is valid
  task pop(output bit valid, output int cluster, output int code, output longint unsigned stamp);
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;
    read("DRP_EVENT_LOG", value);
    valid   = value[31];
    cluster = int'(value[19:16]);
    code    = int'(value[5:0]);
    stamp   = 0;
    if (!valid) begin
      check_eq("DRP_EVENT_LOG with VALID low", value, 0);
      return;
    end
    read("DRP_EVENT_TS_LO", low);
    read("DRP_EVENT_TS_HI", high);
    stamp = {high, low};
  endtask

  // Pop one entry and check it against the stimulus
  task pop_expect(int cluster, int code, longint unsigned stamp);
    bit valid;
    int seen_cluster;
    int seen_code;
    longint unsigned seen_stamp;
    pop(valid, seen_cluster, seen_code, seen_stamp);
    if (!valid) begin
      error($sformatf("log empty, expected cluster %0d code %0d at %0d", cluster, code, stamp));
      return;
    end
    if (seen_cluster != cluster || seen_code != code || seen_stamp != stamp)
      error($sformatf(
            "entry cluster %0d code 0x%0x at %0d, expected cluster %0d code 0x%0x at %0d",
            seen_cluster,
            seen_code,
            seen_stamp,
            cluster,
            code,
            stamp
            ));
  endtask

  // Read until VALID is low and return the number of entries, at most a given number
  task drain(output int entries, input int most = 32);
    bit valid;
    int cluster;
    int code;
    longint unsigned stamp;
    entries = 0;
    do begin
      pop(valid, cluster, code, stamp);
      if (valid) entries++;
    end while (valid && entries <= most);
    if (entries > most) error($sformatf("drained more than %0d entries", most));
  endtask

  task expect_reg(string name, logic [31:0] expected);
    logic [31:0] value;
    read(name, value);
    check_eq(name, value, expected);
  endtask

  virtual task run();
    error("test_evt_base is a helper class and has no test of its own");
  endtask

endclass
