// Every lock group locked and then written
class test_lock_groups extends test_lock_base;

  virtual task run();
    logic [31:0] value;
    logic [31:0] kept[$];
    wait_dvfs_idle(100);
    for (int group = 0; group < NGROUPS; group++) begin
      note($sformatf("LOCK bit %0d", group));
      if (group > 0) begin
        env.reset(4);
        wait_dvfs_idle(100);
      end

      // Writable before the lock
      check_group_open(group);

      // Set the bit and write every register of the group
      write("LOCK", 32'h1 << group);
      read("LOCK", value);
      check_eq("LOCK", value, 32'h1 << group);
      check_group_locked(group, kept);

      // The other groups stay writable
      for (int other = 0; other < NGROUPS; other++) if (other != group) check_group_open(other);

      // A commit is refused under LOCK.LIM only
      write("LIM_COMMIT", 1, 0, group == LOCK_LIM);
      read("LIM_PENDING", value);
      check_eq("LIM_PENDING after the commit", value, group == LOCK_LIM ? 0 : 7);

      // The refused shadow writes never reach the active copies at the epoch boundary
      if (group != LOCK_LIM) begin
        env.wait_epoch_cycle(10);
        read("LIM_PENDING", value);
        check_eq("LIM_PENDING epoch bit after the boundary", value[0], 0);
        check_group_values(group, kept);
      end
    end
  endtask

endclass
