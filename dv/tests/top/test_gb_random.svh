// Seeded guardband traffic around the boundaries, checked by the droop model
class test_gb_random extends test_gb_base;

  localparam int SEGMENTS = 3;
  localparam int EPOCHS = 20;

  // Detector codes from severity 1 to 7 on the reset trip code and depths
  int codes[7] = '{30, 28, 24, 20, 16, 12, 8};

  string settings[8] = '{"GB_PERIOD", "GB_HIGH", "GB_LOW", "GB_CALM", "GB_SEVERE", "GB_MIN", "GB_MAX", "GB_CTRL"};
  string views[6] = '{"GB_COUNT", "GB_CALM_COUNT", "GB_RAISES", "GB_LOWERS", "GB_SEVERE_FLAGS",
                      "GB_PERIOD_LEFT"};

  int nonzero_levels;
  int level_words;
  logic [31:0] last_word;

  // Value of a setting drawn for the next boundaries
  function int pick_value(string name);
    case (name)
      "GB_PERIOD": return env.rng.chance(50) ? 0 : env.rng.range(1, 4);
      "GB_HIGH": return env.rng.range(0, 6);
      "GB_LOW": return env.rng.range(0, 3);
      "GB_CALM": return env.rng.range(0, 3);
      "GB_SEVERE": return env.rng.range(0, 7);
      "GB_MIN": return env.rng.chance(700) ? 0 : env.rng.range(1, 3);
      "GB_MAX": return env.rng.chance(600) ? 3 : env.rng.range(0, 2);
      default: return env.rng.chance(900) ? 1 : 0;
    endcase
  endfunction

  // Crossings of random clusters and depths in the epoch that starts at b
  function void droops(longint unsigned b);
    int cluster;
    int n;
    repeat (env.rng.range(0, 6)) begin
      cluster = env.rng.range(0, NCLUSTER - 1);
      n = env.rng.range(1, 5);
      crossings_at(b + longint'(env.rng.range(20, 700)) + longint'(cluster), cluster, n,
                   codes[env.rng.range(0, 6)]);
    end
  endfunction

  // A read of a view set up in a given tick, compared by the droop model
  task view_read(longint unsigned setup_tick);
    string name;
    int element;
    logic [31:0] value;
    bit slverr;
    name = views[env.rng.range(0, 5)];
    element = name == "GB_SEVERE_FLAGS" || name == "GB_PERIOD_LEFT" ? 0 : env.rng.range(0, NCLUSTER - 1);
    env.apb.read(14'(reg_addr(name, element)), value, slverr, -1, setup_tick);
    if (slverr) error($sformatf("%s(%0d) read answered PSLVERR", name, element));
  endtask

  // IRQ_STATUS, whose bit 12 the droop model compares
  task view_status();
    logic [31:0] value;
    read("IRQ_STATUS", value);
  endtask

  task levels_read(longint unsigned setup_tick);
    logic [31:0] value;
    bit slverr;
    env.apb.read(14'(reg_addr("GB_LEVELS")), value, slverr, -1, setup_tick);
    if (slverr) error("GB_LEVELS read answered PSLVERR");
    level_words += value != last_word;
    nonzero_levels += value != 0;
    last_word = value;
  endtask

  virtual task run();
    longint unsigned b;
    longint unsigned r;
    string name;
    int offset;
    env.wait_cycles(10);
    for (int segment = 0; segment < SEGMENTS; segment++) begin

      // Each later segment starts from a reset in a boundary cycle, the cycle after it or mid-epoch
      if (segment > 0) begin
        offset = env.rng.range(0, 2);
        r = boundary(EPOCHS + 1) + longint'(offset == 2 ? 300 : offset);
        note($sformatf("reset in tick %0d, boundary plus %0d", r, offset == 2 ? 300 : offset));
        env.reset_at(r, env.rng.range(1, 3));
        env.wait_tick(r + 10);
      end
      write("IRQ_ENABLE", 32'h1 << GB_MAX_RAISE);
      write("GB_CTRL", 1);
      write("GB_MAX", 3);

      for (int n = 1; n <= EPOCHS; n++) begin
        b = boundary(n);
        env.wait_tick(b - 300);

        // Settings written in the epoch, one of them in the cycle before the boundary or in it
        repeat (env.rng.range(0, 3)) begin
          name = settings[env.rng.range(0, 7)];
          write(name, 32'(pick_value(name)));
        end
        name = settings[env.rng.range(0, 7)];
        offset = env.rng.range(-1, 0);
        write_in(name, pick_value(name), b + longint'(offset));
        droops(b);

        // The levels at b + 1 or b + 2, a view just after and a counter or status clear now and then
        levels_read(b + longint'(offset) + 2);
        view_read(b + longint'(offset) + 5 + longint'(env.rng.range(0, 1)));
        if (env.rng.chance(200))
          write(env.rng.chance(500) ? "GB_RAISES" : "GB_LOWERS", 0, env.rng.range(0, NCLUSTER - 1));
        if (env.rng.chance(500)) view_status();
        if (env.rng.chance(300)) write("IRQ_STATUS", 32'h1 << GB_MAX_RAISE);
      end
    end
    note($sformatf("%0d level reads changed the word, %0d were not all zero", level_words, nonzero_levels));
    if (level_words < 10 || nonzero_levels < 20) error("too few level changes were read back");
  endtask

endclass
