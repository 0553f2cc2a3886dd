// Capping and floor-limit interrupt bits against the flags of each epoch's run
class test_irq_epoch_flags extends lat_test_base;

  localparam int CAP_SAT_HI = 2;
  localparam int CAP_SAT_LO = 3;
  localparam int FLOOR_LIMIT = 4;
  localparam logic [31:0] RUN_BITS = 32'h1C;

  // Expected saturation and floor-limit flags of the run in each epoch
  int want_hi[int];
  int want_lo[int];
  int want_floor[int];
  int floor_sum[int];

  function longint unsigned at(int epoch, int epoch_cycle);
    return env.reset_release_tick + longint'(epoch) * EPOCH_CYCLES + longint'(epoch_cycle);
  endfunction

  // Clear the run bits before the grant
  task open_epoch(int epoch);
    env.wait_tick(at(epoch, 100));
    write("IRQ_STATUS", RUN_BITS);
  endtask

  // Read them back after the publish
  task check_epoch(int epoch);
    logic [31:0] value;
    env.wait_tick(at(epoch, 900));
    read("IRQ_STATUS", value);
    note($sformatf("epoch %0d: IRQ_STATUS 0x%03x", epoch, value));
    check_eq($sformatf("epoch %0d IRQ_STATUS.CAP_SAT_HI", epoch), value[CAP_SAT_HI], want_hi[epoch]);
    check_eq($sformatf("epoch %0d IRQ_STATUS.CAP_SAT_LO", epoch), value[CAP_SAT_LO], want_lo[epoch]);
    check_eq($sformatf("epoch %0d IRQ_STATUS.FLOOR_LIMIT", epoch), value[FLOOR_LIMIT],
             want_floor[epoch]);
    read("CAP_STATUS", value);
    check_eq($sformatf("epoch %0d CAP_STATUS saturation bits", epoch), value[9:8],
             want_lo[epoch] << 1 | want_hi[epoch]);
    read("ALLOC_STATUS", value);
    check_eq($sformatf("epoch %0d ALLOC_STATUS", epoch), value, want_floor[epoch]);
    read("ALLOC_FLOOR_SUM_MW", value);
    check_eq($sformatf("epoch %0d ALLOC_FLOOR_SUM_MW", epoch), value, floor_sum[epoch]);
  endtask

  virtual task run();
    logic [31:0] value;

    // Estimator scales of 0 give 0 mW, so the fast limit of 200000 mW is the top of the grant
    // range. The first run grants exactly 200000 (Kp 1.25 on the long headroom of 160000) and
    // is not saturated, and the integrator of 60000 mW from it saturates every later run high.
    for (int epoch = 1; epoch <= 7; epoch++) begin
      want_hi[epoch] = epoch >= 2 && epoch <= 5;
      want_lo[epoch] = epoch >= 6;
      want_floor[epoch] = epoch == 4 || epoch == 5;
      floor_sum[epoch] = want_floor[epoch] ? 320000 : 0;
    end
    env.wait_tick(at(0, 900));
    read("IRQ_STATUS", value);
    check_eq("IRQ_STATUS run bits before the first run", value & RUN_BITS, 0);

    note("defaults: no floor limit, high saturation from the second run");
    for (int epoch = 1; epoch <= 2; epoch++) begin
      open_epoch(epoch);
      check_epoch(epoch);
    end

    // Floors of 320000 mW in total lie above every grant, so every run hits the floor limit.
    // The shadows are written and committed while the run of the epoch reads the active copy.
    note("floors above the grant range from epoch 4");
    open_epoch(3);
    for (int k = 0; k < NA; k++) write("ALLOC_FLOOR_MW", 320000 / NA, k);
    write("LIM_COMMIT", 1);
    check_epoch(3);
    open_epoch(4);
    check_epoch(4);

    // A binding thermal slot at gain 0xFFFF pulls the grant far below a lower clamp of 190000 mW
    note("thermal slot 7 binding below CAP_MIN_MW from epoch 6");
    open_epoch(5);
    for (int k = 0; k < NA; k++) write("ALLOC_FLOOR_MW", 0, k);
    write("CAP_MIN_MW", 190000);
    write("CAP_GAIN", 32'hFFFF, 7);
    write("LIM_ENABLE", 32'h87);
    write("LIM_COMMIT", 1);
    write("CT_THERM_LIMIT", 0, 0);
    if (env.cycle >= 1024 * 6) error("the settings of epoch 6 were not committed in epoch 5");
    check_epoch(5);
    read("CT_THERM_LATEST", value, 0);
    if (value <= 32) error($sformatf("thermal code %0d of cluster 0 is too low to bind", value));
    for (int epoch = 6; epoch <= 7; epoch++) begin
      open_epoch(epoch);
      check_epoch(epoch);
    end
  endtask

endclass
