// Raise and lower counters over alternating epochs, cleared against their pulses
class test_gb_counter_clear extends test_gb_base;

  localparam int LAST = 41;

  // Clears: counter, cluster, boundary and access phase from the boundary cycle
  typedef struct {
    string reg_name;
    int cluster;
    int n;
    int offset;
  } clear_t;

  clear_t clears[6] = '{
      '{"GB_RAISES", 3, 10, 1},
      '{"GB_RAISES", 4, 12, 0},
      '{"GB_RAISES", 5, 14, 2},
      '{"GB_LOWERS", 6, 11, 1},
      '{"GB_LOWERS", 7, 13, 2},
      '{"GB_LOWERS", 8, 15, 0}
  };

  // Pulses of boundaries up to n after a clear, and the pulse of the clear's own boundary
  function int count_after(int first, int n, int offset);
    int total;
    total = offset < 2 ? 1 : 0;
    for (int m = first + 2; m <= n; m += 2) total++;
    return total;
  endfunction

  virtual task run();
    longint unsigned b;
    int raises[NCLUSTER];
    int lowers[NCLUSTER];
    int cleared[NCLUSTER];
    env.wait_cycles(10);

    // Period 1, GB_HIGH 1 and GB_CALM 1: a crossing raises, a quiet epoch lowers
    write_settings(1, 1, 0, 1, 0, 0, 3);
    write("GB_CTRL", 1);
    for (int k = 0; k < NCLUSTER; k++) cleared[k] = -1;
    for (int n = 1; n <= LAST; n++) begin
      b = boundary(n);
      env.wait_tick(b - 100);
      if (n % 2 == 1 && n < LAST) for (int k = 0; k < NCLUSTER; k++) crossings_at(b + 100 + 4 * k, k, 1);
      foreach (clears[i]) begin
        if (clears[i].n != n) continue;
        note($sformatf("%s(%0d) cleared in boundary cycle plus %0d", clears[i].reg_name, clears[i].cluster,
                       clears[i].offset));
        write_in(clears[i].reg_name, 0, b + longint'(clears[i].offset), clears[i].cluster);
        expect_read_at("after the clear", clears[i].reg_name, clears[i].cluster, b + 6, clears[i].offset < 2);
        cleared[clears[i].cluster] = n;
      end
    end
    env.wait_tick(boundary(LAST) + 10);

    // Raises at boundaries 2 to 40, lowerings at 3 to 41
    note("final counts");
    for (int k = 0; k < NCLUSTER; k++) begin
      raises[k] = count_after(0, LAST, 2);
      lowers[k] = count_after(1, LAST, 2);
    end
    foreach (clears[i]) begin
      if (clears[i].reg_name == "GB_RAISES")
        raises[clears[i].cluster] = count_after(clears[i].n, LAST, clears[i].offset);
      else lowers[clears[i].cluster] = count_after(clears[i].n, LAST, clears[i].offset);
    end
    for (int k = 0; k < NCLUSTER; k++) begin
      expect_reg("raises", "GB_RAISES", k, raises[k]);
      expect_reg("lowers", "GB_LOWERS", k, lowers[k]);
    end
    expect_reg("levels after the last lowering", "GB_LEVELS", 0, 0);
    write("GB_CTRL", 0);
  endtask

endclass
