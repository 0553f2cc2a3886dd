// A level change while a regulator move is in its handshake

// Tick and code of every regulator request rise, and the last fall
class lat_gb_vreg_watch extends lat_hook;
  longint unsigned rise_tick[NV][$];
  int rise_code[NV][$];
  longint unsigned fall_tick[NV];
  logic [NV-1:0] last_req;

  function new();
    last_req = '0;
  endfunction

  virtual function void cycle(lat_env env);
    for (int d = 0; d < NV; d++) begin
      if (env.vif.vreg_req[d] === 1'b1 && !last_req[d]) begin
        rise_tick[d].push_back(env.tick);
        rise_code[d].push_back(int'(env.vif.vreg_code[d]));
      end
      if (env.vif.vreg_req[d] !== 1'b1 && last_req[d]) fall_tick[d] = env.tick;
      last_req[d] = env.vif.vreg_req[d] === 1'b1;
    end
  endfunction
endclass

class test_gb_level_in_flight extends test_gb_base;

  localparam int STEP = 4;
  localparam int PSTATE = 3;
  localparam int SLOW = 0;

  // Extra acknowledge delay that carries the move of epoch 3 past epoch cycle 646 of epoch 4
  localparam int LATE = 1100;

  localparam int START_CYCLE = 646;

  lat_gb_vreg_watch watch;
  int table_code;

  virtual function void configure();
    super.configure();
    watch = new();
    env.hooks.push_back(watch);
  endfunction

  // The one rise of a regulator in a tick span, or -1
  function int rise_in(int d, longint unsigned first, longint unsigned last, output int code);
    int found;
    found = -1;
    code = -1;
    for (int i = 0; i < watch.rise_tick[d].size(); i++) begin
      if (watch.rise_tick[d][i] < first || watch.rise_tick[d][i] > last) continue;
      if (found >= 0) error($sformatf("regulator %0d: a second request rose in tick %0d", d, watch.rise_tick[d][i]));
      found = i;
      code = watch.rise_code[d][i];
    end
    return found;
  endfunction

  // One request of regulator d rising in an exact tick with a code
  function void expect_rise(string what, int d, longint unsigned first, longint unsigned last,
                            longint unsigned at_tick, int code);
    int seen_code;
    int found;
    found = rise_in(d, first, last, seen_code);
    if (found < 0) begin
      error($sformatf("%s: regulator %0d raised no request in ticks %0d to %0d", what, d, first, last));
      return;
    end
    check_eq($sformatf("%s: regulator %0d request rise tick", what, d), watch.rise_tick[d][found], at_tick);
    check_eq($sformatf("%s: regulator %0d code", what, d), seen_code, code);
  endfunction

  // GB_VLEVELS words with domain 0 at one level and every other domain at another
  task expect_vlevels(string what, int first_level, int other_level);
    logic [31:0] word;
    for (int w = 0; w < (NV > 16 ? NV / 16 : 1); w++) begin
      word = 0;
      for (int d = 16 * w; d < 16 * w + 16 && d < NV; d++)
        word |= 32'(d == SLOW ? first_level : other_level) << (2 * (d % 16));
      expect_read_at(what, "GB_VLEVELS", w, env.tick + 2, word);
    end
  endtask

  virtual task run();
    longint unsigned b;
    int code;
    env.wait_tick(tick_of(400));
    table_code = int'(reset_value("DVFS_VF", PSTATE) >> 8 & 32'hFF);

    // Every domain at P3 and level 0 before the first level change
    note("GB_STEP 4, every domain moved to P3");
    write("GB_STEP", STEP);
    dvfs_uniform(PSTATE);
    write("DVFS_CTRL", 1);
    env.wait_tick(boundary(3) - 200);
    expect_vlevels("level 0 before the first change", 0, 0);

    // Level 1 from boundary 3, with the move of regulator 0 acknowledged late
    note("level 1 loads in epoch 3, regulator 0 acknowledges its move in epoch 4");
    write("GB_MAX", 1);
    env.vreg.fault[SLOW] = FAULT_LATE;
    env.vreg.fault_extra[SLOW] = LATE;
    b = boundary(3);
    env.wait_tick(b + START_CYCLE + 10);
    env.vreg.fault[SLOW] = FAULT_NONE;
    for (int d = 0; d < NV; d++)
      expect_rise("level 1 move", d, b + 1, b + START_CYCLE + 10, b + START_CYCLE + 1, table_code + STEP);

    // Level 2 loads while the move of regulator 0 is still in Rise
    write("GB_MAX", 2);
    b = boundary(4);
    env.wait_tick(b + START_CYCLE + 10);
    note("level 2 loaded with regulator 0 in flight");
    if (env.vif.vreg_req[SLOW] !== 1'b1) error("regulator 0 request is not high when level 2 loads");
    check_eq("regulator 0 code of the move in flight", int'(env.vif.vreg_code[SLOW]), table_code + STEP);
    if (rise_in(SLOW, b + 1, b + START_CYCLE + 10, code) >= 0)
      error("regulator 0 raised a request while its move was in flight");
    expect_read_at("levels decided at boundary 4", "GB_LEVELS", 0, env.tick + 2, 32'hAAAA_AAAA);
    for (int d = 0; d < NV; d++)
      if (d != SLOW)
        expect_rise("level 2 move", d, b + 1, b + START_CYCLE + 10, b + START_CYCLE + 1, table_code + 2 * STEP);

    // The late acknowledge sets the level of the move, and the hold keeps the new level out of epoch 4
    env.wait_tick(b + 950);
    if (watch.fall_tick[SLOW] <= b + START_CYCLE || watch.fall_tick[SLOW] >= b + 950)
      error($sformatf("regulator 0 request fell in tick %0d, not after its late acknowledge in epoch 4",
                      watch.fall_tick[SLOW]));
    expect_vlevels("acknowledged levels in epoch 4", 1, 2);
    b = boundary(5);
    env.wait_tick(b + 100);
    if (rise_in(SLOW, boundary(4) + START_CYCLE + 11, b, code) >= 0)
      error("regulator 0 raised a request before the end of the epoch of its acknowledge");

    // The level 2 move starts in epoch cycle 0 of epoch 5
    note("regulator 0 moves to level 2 from epoch cycle 0");
    expect_rise("level 2 move after the hold", SLOW, b, b + 100, b + 1, table_code + 2 * STEP);
    env.wait_tick(b + 900);
    expect_vlevels("acknowledged levels in epoch 5", 2, 2);
    write("DVFS_CTRL", 0);
    env.wait_cycles(20);
  endtask

endclass
