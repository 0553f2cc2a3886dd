// DVFS_VIDX and DVFS_FIDX around the acknowledges of regulator 0 and PLL 0
class test_dvfs_index_timing extends test_drp_base;

  int reads_old;
  int reads_new;

  function bit ack_now(bit pll);
    return pll ? env.vif.pll_ack[0] === 1'b1 : env.vif.vreg_ack[0] === 1'b1;
  endfunction

  // Wait for the acknowledge of regulator 0 or PLL 0 to rise at its port
  task ack_rise(bit pll, int limit, output longint unsigned at_tick);
    bit last = ack_now(pll);
    at_tick = 0;
    for (int i = 0; i < limit; i++) begin
      env.wait_cycles(1);
      if (ack_now(pll) && !last) begin
        at_tick = env.tick;
        return;
      end
      last = ack_now(pll);
    end
    error($sformatf("%s 0 raised no acknowledge in %0d cycles", pll ? "PLL" : "regulator", limit));
  endtask

  // An acknowledge high at the port in p is seen in p + 2, and the index changes in p + 3
  task index_after_ack(bit pll, int offset, int old_index, int new_index);
    longint unsigned p;
    logic [31:0] value;
    bit slverr;
    string name = pll ? "DVFS_FIDX" : "DVFS_VIDX";
    ack_rise(pll, 6000, p);
    if (p == 0) return;
    env.apb.read(14'(reg_addr(name)), value, slverr, -1, p + longint'(offset));
    if (slverr) error($sformatf("%s[0] read answered PSLVERR", name));
    note($sformatf("%s 0 acknowledge rose at the port in tick %0d, %s[0] set up in tick %0d reads P%0d",
                   pll ? "PLL" : "regulator", p, name, p + longint'(offset), value));
    check_eq($sformatf("%s[0] read set up %0d cycles after the acknowledge rose at the port", name,
                       offset), value, offset >= 3 ? new_index : old_index);
    if (offset >= 3) reads_new++;
    else reads_old++;
  endtask

  // Move every domain to a P-state, reading one index on each side of its change
  task move(int from, int to, int offset);
    logic [31:0] value;
    note($sformatf("P%0d to P%0d, indices read %0d cycles after each acknowledge", from, to, offset));
    dvfs_uniform(to);
    if (to > from) begin
      index_after_ack(0, offset, from, to);
      index_after_ack(1, offset, from, to);
    end else begin
      index_after_ack(1, offset, from, to);
      index_after_ack(0, offset, from, to);
    end

    // Let the move settle before the next one
    env.wait_cycles(2100);
    read("DVFS_FIDX", value, 0);
    check_eq("DVFS_FIDX[0] after the move", value, to);
    read("DVFS_VIDX", value, 0);
    check_eq("DVFS_VIDX[0] after the move", value, to);
  endtask

  virtual task run();
    logic [31:0] value;
    dvfs_uniform(0);
    write("DVFS_CTRL", 1);
    env.wait_tick(env.reset_release_tick + 1000);
    read("DVFS_FIDX", value, 0);
    check_eq("DVFS_FIDX[0] after the boot", value, 0);
    read("DVFS_VIDX", value, 0);
    check_eq("DVFS_VIDX[0] after the boot", value, 0);

    // Raises go voltage first, lowerings frequency first
    move(0, 3, 2);
    move(3, 6, 3);
    move(6, 1, 2);
    move(1, 0, 3);
    note($sformatf("%0d reads before an index change and %0d after it", reads_old, reads_new));
    if (reads_old != 4 || reads_new != 4) error("not every index read was placed");
  endtask

endclass
