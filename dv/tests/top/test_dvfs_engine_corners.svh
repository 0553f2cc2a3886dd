// Handshake engine corners: an acknowledge held high from reset, ignored
// clears and a retry after a timeout in Fall
class test_dvfs_engine_corners extends test_drp_base;

  int held_domain;
  int stuck_domain;
  int gap;
  int reset_timeout;
  int vreg_timeout;
  lat_rng pick;

  virtual function void configure();
    pick = new(env.seed ^ 64'h3C1);
    held_domain = 1 % NV;
    stuck_domain = 2 % NV;
    gap = int'(reset_value("DVFS_REQ_GAP"));
    reset_timeout = int'(reset_value("DVFS_VREG_TIMEOUT"));
    vreg_timeout = 1200;
    env.adc.enable = 0;
    env.max_ticks = 200 * 1024;

    // Hold one regulator acknowledge high through reset and two gaps with their timeouts
    env.vreg.fault[held_domain] = FAULT_HELD_THROUGH_RESET;
    env.vreg.fault_extra[held_domain] = 2 * (gap + reset_timeout) + 600;
  endfunction

  // Error flags of every regulator or every PLL
  task read_errors(string kind, output logic [63:0] flags);
    logic [31:0] low;
    logic [31:0] high;
    string word;
    word = {kind, "_LO"};
    read(word, low);
    high = '0;
    if ((kind == "DVFS_VREG_ERR" ? NV : NF) > 32) begin
      word = {kind, "_HI"};
      read(word, high);
    end
    flags = {high, low};
  endtask

  // Write 1 to every error bit of one kind
  task clear_all(string kind);
    string word;
    word = {kind, "_LO"};
    write(word, 32'hFFFF_FFFF);
    if ((kind == "DVFS_VREG_ERR" ? NV : NF) > 32) begin
      word = {kind, "_HI"};
      write(word, 32'hFFFF_FFFF);
    end
  endtask

  // Check that every PLL locks at its committed target
  task check_targets(string when);
    logic [31:0] fidx;
    logic [31:0] target;
    logic [31:0] status;
    int wrong;
    for (int i = 0; i < 64; i++) begin
      read("DVFS_STATUS", status);
      if (!status[0]) break;
      env.wait_cycles(128);
    end
    env.wait_cycles(6 * 1024);
    for (int f = 0; f < NF; f++) begin
      read("DVFS_FIDX", fidx, f);
      read("ALLOC_TARGET", target, f * NA / NF);
      if (fidx[3:0] != target[3:0]) begin
        wrong++;
        if (wrong < 5)
          error($sformatf("%s: PLL %0d locked at P%0d, target P%0d", when, f, fidx[3:0], target[3:0]
                ));
      end
    end
  endtask

  // An acknowledge high from reset times out in Low twice with no request raised
  task held_from_reset();
    logic [63:0] flags;
    longint unsigned error_by;
    bit raised;
    error_by = 2 * longint'(gap + reset_timeout) + 64;
    note($sformatf(
         "regulator %0d acknowledge held for %0d cycles after reset",
         held_domain,
         env.vreg.fault_extra[held_domain]
         ));
    write("DVFS_CTRL", 1);
    while (env.cycle < error_by) begin
      if (env.vif.vreg_req[held_domain] === 1'b1) raised = 1;
      env.wait_cycles(1);
    end
    if (raised)
      error($sformatf("regulator %0d raised a request under a high acknowledge", held_domain));
    read_errors("DVFS_VREG_ERR", flags);
    if (flags[held_domain] !== 1'b1)
      error($sformatf("regulator %0d not in error after two timeouts in Low", held_domain));
    if ((flags & ~(64'd1 << held_domain)) != '0)
      error($sformatf("regulator error flags 0x%016h, only %0d expected", flags, held_domain));

    // The acknowledge falls while the engine is in Error
    while (env.vif.vreg_ack[held_domain] !== 1'b0) env.wait_cycles(1);
    env.vreg.fault[held_domain] = FAULT_NONE;
    env.wait_cycles(50);
    read_errors("DVFS_VREG_ERR", flags);
    if (flags[held_domain] !== 1'b1) error("error flag left without a clear");
  endtask

  // Clear every bit of both kinds with one engine in error
  task clear_with_others_idle();
    logic [63:0] flags;
    note("clearing every error bit with one regulator in error");
    clear_all("DVFS_VREG_ERR");
    clear_all("DVFS_PLL_ERR");
    read_errors("DVFS_VREG_ERR", flags);
    if (flags != '0) error($sformatf("regulator error flags 0x%016h after the clear", flags));
    read_errors("DVFS_PLL_ERR", flags);
    if (flags != '0) error($sformatf("PLL error flags 0x%016h after the clear", flags));
    dvfs_targets(pick.range(1, 1 << 30));
    env.wait_epoch_cycle(800);
    check_targets("after the clear");
    read_errors("DVFS_VREG_ERR", flags);
    if (flags != '0) error($sformatf("regulator error flags 0x%016h after the recovery", flags));
  endtask

  // A timeout in Fall, then the acknowledge falls and the retry raises the same code
  task retry_after_fall();
    logic [63:0] flags;
    vcode_t code;
    int rises;
    longint unsigned deadline;
    write("DVFS_VREG_TIMEOUT", vreg_timeout);
    env.vreg.fault[stuck_domain] = FAULT_STUCK_HIGH;
    wait_vreg_request(stuck_domain, 6);
    code = env.vif.vreg_code[stuck_domain];
    note($sformatf("regulator %0d stuck high on code 0x%02h", stuck_domain, code));
    while (env.vif.vreg_req[stuck_domain] === 1'b1) env.wait_cycles(1);
    if (env.vif.vreg_ack[stuck_domain] !== 1'b1) error("request withdrawn without an acknowledge");

    // Repair the device after the Fall timeout and inside the gap that follows
    env.wait_cycles(vreg_timeout + 3 + pick.range(20, gap / 2));
    env.vreg.fault[stuck_domain] = FAULT_NONE;
    deadline = env.cycle + longint'(gap + vreg_timeout);
    while (env.cycle < deadline) begin
      if (env.vif.vreg_req[stuck_domain] === 1'b1 && rises == 0) begin
        rises++;
        if (env.vif.vreg_code[stuck_domain] !== code)
          error($sformatf(
                "retry code 0x%02h, expected 0x%02h", env.vif.vreg_code[stuck_domain], code));
      end
      env.wait_cycles(1);
    end
    if (rises == 0) error("no retry after the timeout in Fall");
    read_errors("DVFS_VREG_ERR", flags);
    if (flags != '0) error($sformatf("regulator error flags 0x%016h after the retry", flags));
    check_targets("after the retry");
  endtask

  virtual task run();
    held_from_reset();
    clear_with_others_idle();
    retry_after_fall();
    note($sformatf(
         "%0d handshakes checked, %0d voltage changes, %0d safety checks",
         env.handshake_checks,
         env.vchanges,
         env.safety.checks
         ));
    if (env.handshake_checks == 0) error("no handshake was seen");
  endtask

endclass
