// First read cycles of DRP_TRIPPED and DRP_GROUP_LEVEL after a crossing, a re-arm and a current trip
class test_spec_drp_status_timing extends test_drp_base;

  localparam int CODE = 20;
  localparam int RAIL = 2;
  localparam int CUR_LIMIT = 1000;

  int reads;

  virtual function void configure();
    env.adc.enable = 0;
    env.therm_enable = 0;
    env.detector.noise_amp = 0;
  endfunction

  // Level of a code on the reset trip code and severity table
  function int level_of(int cluster, int code);
    int trip;
    int depth;
    int level;
    trip  = int'(reset_value("DRP_THRESH", cluster) & 32'h3F);
    depth = code <= trip ? trip - code : 0;
    level = 1;
    for (int j = 2; j <= 7; j++)
      if (depth >= int'(reset_value("DRP_SEV_DEPTH", j - 2) & 32'h3F)) level = j;
    return level;
  endfunction

  // Reads set up in base + offset and two cycles later, the new value due from base + first_new
  task pair(string label, string reg_name, longint unsigned base, int offset, int first_new,
            logic [31:0] old_value, logic [31:0] new_value);
    logic [31:0] values[$];
    longint unsigned setups[$];
    env.apb.burst_read(14'(reg_addr(reg_name)), 2, base + longint'(offset), values, setups);
    for (int i = 0; i < 2; i++) begin
      reads++;
      check_eq($sformatf("%s: %s set up %0d cycles after it", label, reg_name, offset + 2 * i),
               values[i], offset + 2 * i >= first_new ? new_value : old_value);
    end
  endtask

  // Crossing on one cluster at sample t, with two reads placed from t + offset
  // DRP_SCOPE keeps its reset value 0, so every cluster is in scope for every group.
  task crossing(int cluster, string reg_name, int offset);
    longint unsigned t;
    t = env.tick + 10;
    env.detector.force_at(t, cluster, CODE);
    if (reg_name == "DRP_TRIPPED")
      pair($sformatf("crossing of cluster %0d at tick %0d", cluster, t), reg_name, t, offset, 2, 0,
           32'h1 << cluster);
    else
      pair($sformatf("crossing of cluster %0d at tick %0d", cluster, t), reg_name, t, offset, 3, 0,
           32'(level_of(cluster, CODE)) * 32'h1111);
    env.wait_cycles(20);
  endtask

  // Re-arm of the tripped cluster at sample r, with two DRP_TRIPPED reads placed from r + offset
  task rearm(int cluster, int offset);
    longint unsigned r;
    r = env.tick + 10;
    env.detector.force_at(r, cluster, 48);
    pair($sformatf("re-arm of cluster %0d at tick %0d", cluster, r), "DRP_TRIPPED", r, offset, 2,
         32'h1 << cluster, 0);
    wait_idle(20000);
  endtask

  // Rail-current trip in cycle s, with two DRP_GROUP_LEVEL reads placed from s + offset
  task current_trip(int offset);
    longint unsigned s;
    s = env.tick + 10;
    env.adc.sample_at(s, RAIL, CUR_LIMIT + 500);
    pair($sformatf("current trip of rail %0d at tick %0d", RAIL, s), "DRP_GROUP_LEVEL", s, offset, 1,
         0, (reset_value("CT_CUR_LEVEL") & 32'h7) << (4 * RAIL));

    // Release the hold and let the ramp reach 0
    env.wait_cycles(10);
    env.adc.sample_at(env.tick + 2, RAIL, CUR_LIMIT);
    env.wait_cycles(10);
    wait_idle(20000);
  endtask

  virtual task run();
    // Every cluster armed and every group at 0 before each case
    note("crossings: DRP_TRIPPED first shows the trip two cycles after the sample");
    crossing(5, "DRP_TRIPPED", 0);
    rearm(5, 0);
    crossing(10, "DRP_TRIPPED", 1);
    rearm(10, 1);

    note("crossings: DRP_GROUP_LEVEL first shows the level three cycles after the sample");
    crossing(3, "DRP_GROUP_LEVEL", 1);
    rearm(3, 0);
    crossing(14, "DRP_GROUP_LEVEL", 2);
    rearm(14, 1);

    note("rail-current trip: DRP_GROUP_LEVEL first shows the level in the cycle after the sample");
    write("CT_TRIP_COUNT", 1);
    write("CT_RELEASE_COUNT", 1);
    write("CT_CUR_LIMIT", CUR_LIMIT, RAIL);
    current_trip(-1);
    current_trip(0);

    note($sformatf("%0d reads placed", reads));
    if (reads != 20) error($sformatf("%0d reads placed, 20 planned", reads));
  endtask

endclass
