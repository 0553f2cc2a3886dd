// Droop test helpers
class test_drp_base extends lat_test_base;

  // Write the trip and re-arm codes of one cluster
  task thresh(int cluster, int trip, int rearm, bit expect_error = 0);
    write("DRP_THRESH", 32'((rearm & 63) << 8 | (trip & 63)), cluster, expect_error);
  endtask

  // Move every cluster to a code from a given tick on
  function void force_all(longint unsigned at_tick, int code);
    for (int k = 0; k < NCLUSTER; k++) env.detector.force_at(at_tick, k, code);
  endfunction

  function void release_all(longint unsigned at_tick);
    for (int k = 0; k < NCLUSTER; k++) env.detector.force_at(at_tick, k, -1);
  endfunction

  // Level of a group as seen at its first core
  function int group_level(int group);
    return int'(env.vif.core_thr_level[16*group]);
  endfunction

  // Wait until no expectation is left to check
  task drain_expectations();
    while (env.thr_expect.size() > 0) env.wait_cycles(1);
  endtask

  // Wait until every group is back at level 0, with a bound
  task wait_idle(int limit);
    int waited;
    while (waited < limit) begin
      if (group_level(0) == 0 && group_level(1) == 0 && group_level(2) == 0 && group_level(3) == 0)
        return;
      env.wait_cycles(1);
      waited++;
    end
    error($sformatf("throttle still up after %0d cycles", limit));
  endtask

  // Write the DVFS manual targets of every domain and commit them
  task dvfs_targets(int seed_value);
    logic [31:0] pending;
    lat_rng pick;
    pick = new(longint'(seed_value));
    do begin
      read("LIM_PENDING", pending);
      if (pending[0]) env.wait_cycles(64);
    end while (pending[0]);
    for (int d = 0; d < NA; d++) write("ALLOC_MANUAL_TARGET", 32'(pick.range(0, 15)), d);
    write("ALLOC_MANUAL", 1);
    write("LIM_COMMIT", 1);
  endtask

  // Commit one manual P-state for every domain
  task dvfs_uniform(int pstate);
    logic [31:0] pending;
    do begin
      read("LIM_PENDING", pending);
      if (pending[0]) env.wait_cycles(64);
    end while (pending[0]);
    for (int d = 0; d < NA; d++) write("ALLOC_MANUAL_TARGET", 32'(pstate), d);
    write("ALLOC_MANUAL", 1);
    write("LIM_COMMIT", 1);
  endtask

  // Move the targets between the ends of the table until a regulator requests
  task wait_vreg_request(int domain, int limit);
    for (int attempt = 0; attempt < limit; attempt++) begin
      dvfs_uniform(attempt % 2 == 0 ? 15 : 0);
      for (int i = 0; i < 4000; i++) begin
        if (env.vif.vreg_req[domain] === 1'b1) return;
        env.wait_cycles(1);
      end
    end
    error($sformatf("regulator %0d raised no request", domain));
  endtask

  virtual task run();
    error("test_drp_base is a helper class and has no test of its own");
  endtask

endclass
