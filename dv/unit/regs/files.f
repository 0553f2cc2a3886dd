rtl/lat_timebase.sv
rtl/lat_regs_tables.sv
rtl/lat_regs_direct.sv
rtl/lat_regs.sv
