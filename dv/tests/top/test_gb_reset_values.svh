// Reset values of the guardband page and the release 1.1 behaviour they give
class test_gb_reset_values extends test_gb_base;

  localparam int SEVERE_CODE = 8;
  localparam int PSTATE = 3;

  int requests;

  // Every regulator code requested must be a voltage code of the reset VF table
  task watch_codes(int cycles);
    int code;
    bit found;
    repeat (cycles) begin
      env.wait_cycles(1);
      for (int d = 0; d < NV; d++) begin
        if (env.vif.vreg_req[d] !== 1'b1) continue;
        code = int'(env.vif.vreg_code[d]);
        found = 0;
        for (int q = 0; q < 16; q++) if (code == int'(reset_value("DVFS_VF", q) >> 8 & 32'hFF)) found = 1;
        if (!found) error($sformatf("regulator %0d requests code 0x%02x, which is no voltage of the VF table", d,
                                    code));
        requests++;
      end
    end
  endtask

  virtual task run();
    longint unsigned b;
    string names[$];
    int elements[$];
    logic [31:0] expected[$];
    env.wait_cycles(10);

    // Every unit output and setting at its reset value
    note("page at its reset values");
    names = '{"GB_CTRL", "GB_PERIOD", "GB_HIGH", "GB_LOW", "GB_CALM", "GB_SEVERE", "GB_MIN", "GB_MAX", "GB_STEP",
              "GB_PERIOD_LEFT", "GB_SEVERE_FLAGS", "GB_LEVELS"};
    foreach (names[i]) begin
      elements.push_back(0);
      expected.push_back(reset_value(names[i]));
    end
    expect_at("after reset", env.tick + 5, names, elements, expected);
    check_eq("GB_PERIOD reset", reset_value("GB_PERIOD"), 16);
    check_eq("GB_HIGH reset", reset_value("GB_HIGH"), 4);
    check_eq("GB_CALM reset", reset_value("GB_CALM"), 4);
    for (int k = 0; k < NCLUSTER; k++) begin
      expect_read_at("count after reset", "GB_COUNT", k, env.tick + 2, 0);
      expect_read_at("raises after reset", "GB_RAISES", k, env.tick + 2, 0);
    end

    // Deep crossings on every cluster change nothing under the reset settings
    note("crossings of severity 7 on every cluster for four epochs");
    for (int n = 1; n <= 4; n++) begin
      b = boundary(n);
      for (int k = 0; k < NCLUSTER; k++) crossings_at(b - 900 + 2 * k, k, 20, SEVERE_CODE);
      expect_at($sformatf("during epoch %0d", n - 1), b - 100, '{"GB_COUNT", "GB_COUNT", "GB_SEVERE_FLAGS"},
                '{0, 15, 0}, '{0, 0, 0});
      expect_at($sformatf("after boundary %0d", n), b + 1, '{"GB_LEVELS", "GB_PERIOD_LEFT", "GB_RAISES",
                "GB_LOWERS", "GB_CALM_COUNT"}, '{0, 0, 3, 3, 3}, '{0, 0, 0, 0, 0});
    end
    expect_max_bit("no max pulse", env.tick + 10, 0);

    // DVFS moves request the table codes, and every acknowledged level reads 0
    note("DVFS moves at level 0 and GB_STEP 0");
    dvfs_uniform(PSTATE);
    write("DVFS_CTRL", 1);
    watch_codes(4 * EPOCH);
    if (requests == 0) error("no regulator request was seen");
    note($sformatf("%0d request cycles checked", requests));
    for (int w = 0; w < reg_info(reg_index("GB_VLEVELS")).count; w++)
      expect_read_at("acknowledged levels", "GB_VLEVELS", w, env.tick + 2, 0);
    expect_read_at("levels after the moves", "GB_LEVELS", 0, env.tick + 2, 0);
  endtask

endclass
