// Lock bit test helpers
virtual class test_lock_base extends test_drp_base;

  localparam int NGROUPS = 7;
  localparam int LOCK_LIM = 2;

  // Registers locked by one LOCK bit, LIM_COMMIT left out
  function void group_regs(int group, ref string names[$]);
    names = {};
    case (group)
      0: begin
        names.push_back("DRP_THRESH");
        names.push_back("DRP_FILTER");
        names.push_back("DRP_SEV_DEPTH");
        names.push_back("DRP_SCOPE");
        names.push_back("DRP_RELEASE_DWELL");
      end
      1: begin
        names.push_back("CT_CUR_LIMIT");
        names.push_back("CT_THERM_LIMIT");
        names.push_back("CT_TRIP_COUNT");
        names.push_back("CT_RELEASE_COUNT");
        names.push_back("CT_CUR_LEVEL");
      end
      2: begin
        names.push_back("LIM_FAST_MW");
        names.push_back("LIM_SHORT_MW");
        names.push_back("LIM_LONG_MW");
        names.push_back("LIM_ENABLE");
        names.push_back("WIN_SHORT_LEN");
        names.push_back("WIN_LONG_LEN");
        names.push_back("AVG_SHORT_SHIFT");
        names.push_back("AVG_LONG_SHIFT");
      end
      3: begin
        names.push_back("CAP_KP");
        names.push_back("CAP_KI");
        names.push_back("CAP_MIN_MW");
        names.push_back("CAP_MAX_MW");
        names.push_back("CAP_GAIN");
      end
      4: begin
        names.push_back("EST_WEIGHT");
        names.push_back("EST_LEAK");
        names.push_back("EST_DYN_SCALE");
        names.push_back("EST_LEAK_SCALE");
      end
      5: begin
        names.push_back("ALLOC_WEIGHT");
        names.push_back("ALLOC_FLOOR_MW");
        names.push_back("ALLOC_CEIL_MW");
        names.push_back("ALLOC_PCOEF");
        names.push_back("ALLOC_VSQ");
        names.push_back("ALLOC_MANUAL");
        names.push_back("ALLOC_MANUAL_TARGET");
      end
      default: begin
        names.push_back("DVFS_CTRL");
        names.push_back("DVFS_BOOT_PSTATE");
        names.push_back("DVFS_VREG_TIMEOUT");
        names.push_back("DVFS_PLL_TIMEOUT");
        names.push_back("DVFS_REQ_GAP");
        names.push_back("DVFS_VF");
      end
    endcase
  endfunction

  // First and last element of a register
  function int last_element(string name);
    return int'(reg_info(reg_index(name)).count) - 1;
  endfunction

  function logic [31:0] reg_bits(string name);
    return reg_info(reg_index(name)).bits;
  endfunction

  // A value that differs from the current one in every implemented bit, never zero
  function logic [31:0] other_value(string name, logic [31:0] value);
    logic [31:0] flipped;
    flipped = ~value & reg_bits(name);
    if (flipped == 0) flipped = 1;
    return flipped;
  endfunction

  // Write the value a register already holds, which must be served
  task write_back(string name, int element);
    logic [31:0] value;
    read(name, value, element);
    write(name, value, element);
  endtask

  // Check that every register of a group refuses a write and keeps its value
  task check_group_locked(int group, ref logic [31:0] values[$]);
    string names[$];
    logic [31:0] held;
    logic [31:0] after;
    int elements[2];
    values = {};
    group_regs(group, names);
    foreach (names[i]) begin
      elements[0] = 0;
      elements[1] = last_element(names[i]);
      foreach (elements[j]) begin
        read(names[i], held, elements[j]);
        write(names[i], other_value(names[i], held), elements[j], 1);
        read(names[i], after, elements[j]);
        check_eq($sformatf("%s[%0d] after a locked write", names[i], elements[j]), after, held);
        values.push_back(held);
      end
    end
  endtask

  // Compare a group with the values kept by check_group_locked
  task check_group_values(int group, ref logic [31:0] values[$]);
    string names[$];
    logic [31:0] value;
    int elements[2];
    int position;
    group_regs(group, names);
    position = 0;
    foreach (names[i]) begin
      elements[0] = 0;
      elements[1] = last_element(names[i]);
      foreach (elements[j]) begin
        read(names[i], value, elements[j]);
        check_eq($sformatf("%s[%0d] after the commit", names[i], elements[j]), value,
                 values[position]);
        position++;
      end
    end
  endtask

  // Check that every register of a group takes a write of its own value
  task check_group_open(int group);
    string names[$];
    group_regs(group, names);
    foreach (names[i]) begin
      write_back(names[i], 0);
      write_back(names[i], last_element(names[i]));
    end
  endtask

  task expect_reg(string name, logic [31:0] expected);
    logic [31:0] value;
    read(name, value);
    check_eq(name, value, expected);
  endtask

  // Wait until the DVFS sequencer is idle
  task wait_dvfs_idle(int limit);
    logic [31:0] value;
    for (int i = 0; i < limit; i++) begin
      read("DVFS_STATUS", value);
      if (!value[0]) return;
      env.wait_cycles(16);
    end
    error("DVFS sequencer still busy");
  endtask

  virtual task run();
    error("test_lock_base is a helper class and has no test of its own");
  endtask

endclass
