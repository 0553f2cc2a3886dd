// Guardband counters cleared whatever their data and strobes
class test_gb_counter_strobe extends test_gb_base;

  localparam int LAST = 12;

  // Clears: counter, cluster, boundary, access phase from the boundary cycle, data, strobes, privilege
  typedef struct {
    string reg_name;
    int cluster;
    int n;
    int offset;
    logic [31:0] data;
    logic [3:0] strb;
    int prot;
  } clear_t;

  clear_t clears[8] = '{
      '{"GB_RAISES", 0, 4, 5, 32'hFFFF_FFFF, 4'h0, -1},
      '{"GB_LOWERS", 1, 5, 5, 32'h0000_0000, 4'h0, -1},
      '{"GB_RAISES", 2, 6, 1, 32'h0000_0000, 4'h0, -1},
      '{"GB_LOWERS", 3, 7, 1, 32'h0000_0000, 4'h8, -1},
      '{"GB_RAISES", 4, 8, 5, 32'hFFFF_0000, 4'h1, -1},
      '{"GB_LOWERS", 5, 9, 2, 32'h0000_0001, 4'h0, -1},
      '{"GB_RAISES", 6, 2, 0, 32'h0000_FFFF, 4'hC, -1},
      '{"GB_RAISES", 7, 10, 5, 32'h0000_0000, 4'h0, 0}
  };

  // Raises at even boundaries from 2, lowerings at odd boundaries from 3
  function bit pulse_at(string reg_name, int n);
    if (n < 2 || n > LAST - 1) return 0;
    return reg_name == "GB_RAISES" ? n % 2 == 0 : n % 2 == 1 && n >= 3;
  endfunction

  // Pulses counted up to the end of the run after a clear at boundary n plus offset
  function int count_after(string reg_name, int n, int offset);
    int total;
    total = 0;
    for (int m = 2; m < LAST; m++) begin
      if (!pulse_at(reg_name, m)) continue;
      if (m > n || (m == n && offset < 2)) total++;
    end
    return total;
  endfunction

  function int count_all(string reg_name);
    return count_after(reg_name, 0, 2);
  endfunction

  virtual task run();
    longint unsigned b;
    bit slverr;
    bit refused;
    int expected;
    int raises[NCLUSTER];
    int lowers[NCLUSTER];
    env.wait_cycles(10);

    // Period 1, GB_HIGH 1 and GB_CALM 1, so a crossing raises and a quiet epoch lowers
    write_settings(1, 1, 0, 1, 0, 0, 3);
    write("GB_CTRL", 1);
    for (int k = 0; k < NCLUSTER; k++) begin
      raises[k] = count_all("GB_RAISES");
      lowers[k] = count_all("GB_LOWERS");
    end

    for (int n = 1; n <= LAST; n++) begin
      b = boundary(n);
      env.wait_tick(b - 100);
      if (n % 2 == 1 && n < LAST - 1) for (int k = 0; k < NCLUSTER; k++) crossings_at(b + 100 + 4 * k, k, 1);

      // Place this boundary's clears and read each back
      foreach (clears[i]) begin
        if (clears[i].n != n) continue;
        note($sformatf("%s(%0d) written with data 0x%08x, PSTRB 0x%0x and PPROT %0d in boundary cycle plus %0d",
                       clears[i].reg_name, clears[i].cluster, clears[i].data, clears[i].strb, clears[i].prot,
                       clears[i].offset));
        env.apb.write(14'(reg_addr(clears[i].reg_name, clears[i].cluster)), clears[i].data, slverr,
                      clears[i].strb, clears[i].prot, b + longint'(clears[i].offset) - 1);
        if (env.apb.last_tick != b + longint'(clears[i].offset))
          error($sformatf("clear completed in tick %0d, planned for %0d", env.apb.last_tick,
                          b + longint'(clears[i].offset)));
        refused = clears[i].prot == 0;
        if (slverr != refused)
          error($sformatf("%s(%0d) write answered PSLVERR %0d, expected %0d", clears[i].reg_name,
                          clears[i].cluster, slverr, refused));
        if (refused) begin
          expected = count_after(clears[i].reg_name, n, 2);
          expected = count_all(clears[i].reg_name) - expected;
        end else expected = pulse_at(clears[i].reg_name, n) && clears[i].offset < 2;
        expect_read_at("after the write", clears[i].reg_name, clears[i].cluster, b + 8, expected);
        if (!refused) begin
          if (clears[i].reg_name == "GB_RAISES")
            raises[clears[i].cluster] = count_after("GB_RAISES", n, clears[i].offset);
          else lowers[clears[i].cluster] = count_after("GB_LOWERS", n, clears[i].offset);
        end
      end
    end
    env.wait_tick(boundary(LAST) + 10);

    // Final counts of every counter
    note("final counts");
    for (int k = 0; k < NCLUSTER; k++) begin
      expect_reg("raises", "GB_RAISES", k, raises[k]);
      expect_reg("lowers", "GB_LOWERS", k, lowers[k]);
    end
    expect_reg("levels after the last lowering", "GB_LEVELS", 0, 0);
    write("GB_CTRL", 0);
  endtask

endclass
