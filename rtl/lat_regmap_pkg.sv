// Register map types
package lat_regmap_pkg;

  typedef logic [11:0] reg_addr_t;
  typedef logic [9:0] word_t;

  // Match an entry of a table of count words
  function automatic logic in_table(word_t addr, word_t base, word_t count);
    return (addr >= base) && ({1'b0, addr} < {1'b0, base} + {1'b0, count});
  endfunction

endpackage
