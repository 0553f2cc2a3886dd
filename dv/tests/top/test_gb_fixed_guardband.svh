// A fixed guardband carried to the regulator codes and the acknowledged levels

// Code of every regulator at each acknowledge it raises on a request
class lat_gb_ack_watch extends lat_hook;
  int acked_code[NV];
  int acks;
  logic [NV-1:0] last_ack;

  function new();
    for (int d = 0; d < NV; d++) acked_code[d] = -1;
    last_ack = '0;
  endfunction

  virtual function void cycle(lat_env env);
    for (int d = 0; d < NV; d++) begin
      if (env.vif.vreg_ack[d] === 1'b1 && !last_ack[d] && env.vif.vreg_req[d] === 1'b1) begin
        acked_code[d] = int'(env.vif.vreg_code[d]);
        acks++;
      end
      last_ack[d] = env.vif.vreg_ack[d] === 1'b1;
    end
  endfunction
endclass

class test_gb_fixed_guardband extends test_gb_base;

  localparam int STEP = 4;
  localparam int LEVEL = 2;
  localparam int PSTATE = 3;

  lat_gb_ack_watch watch;

  virtual function void configure();
    super.configure();
    watch = new();
    env.hooks.push_back(watch);
  endfunction

  virtual task run();
    int code;
    logic [31:0] word;
    env.wait_tick(tick_of(400));

    // GB_MAX 2 with the adaptation off puts every cluster at level 2 from boundary 1
    note("GB_STEP 4 and GB_MAX 2 with the adaptation off");
    write("GB_STEP", STEP);
    write("GB_MAX", LEVEL);
    set_all(LEVEL);
    expect_read_at("fixed levels", "GB_LEVELS", 0, boundary(1) + 1, levels_word());

    // Every domain moves to its P-state with the guardband on top of the table code
    note("DVFS moves to P3 at level 2");
    dvfs_uniform(PSTATE);
    write("DVFS_CTRL", 1);
    env.wait_tick(boundary(8));
    code = int'(reset_value("DVFS_VF", PSTATE) >> 8 & 32'hFF) + LEVEL * STEP;
    for (int d = 0; d < NV; d++)
      if (watch.acked_code[d] != code)
        error($sformatf("regulator %0d last acknowledged code 0x%02x, expected 0x%02x", d, watch.acked_code[d], code));
    note($sformatf("%0d regulator acknowledges seen", watch.acks));

    // Every domain has acknowledged level 2
    for (int w = 0; w < (NV > 16 ? NV / 16 : 1); w++) begin
      word = 0;
      for (int d = 16 * w; d < 16 * w + 16 && d < NV; d++) word |= 32'(LEVEL) << (2 * (d % 16));
      expect_read_at("acknowledged levels", "GB_VLEVELS", w, env.tick + 2, word);
    end
    write("DVFS_CTRL", 0);
    env.wait_cycles(20);
  endtask

endclass
