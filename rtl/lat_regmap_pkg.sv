// Register map types
package lat_regmap_pkg;

  typedef logic [13:0] apb_addr_t;
  typedef logic [11:0] reg_addr_t;
  typedef logic [9:0] word_t;

  // 1 KB page of a byte address (bits 13 to 10), the main map taking pages 0 to 3
  typedef logic [3:0] page_t;
  localparam page_t PAGE_WARN = 4'd4;

  // Match an entry of a table of count words
  function automatic logic in_table(word_t addr, word_t base, word_t count);
    return (addr >= base) && ({1'b0, addr} < {1'b0, base} + {1'b0, count});
  endfunction

endpackage
