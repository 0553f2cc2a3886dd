rtl/lat_regmap_pkg.sv
rtl/lat_timebase.sv
rtl/lat_evt_log.sv
rtl/lat_regs_table.sv
rtl/lat_regs_est_weight.sv
rtl/lat_regs_est_leak.sv
rtl/lat_regs_alloc_domain.sv
rtl/lat_regs_alloc_bound.sv
rtl/lat_regs_alloc_price.sv
rtl/lat_regs_tables.sv
rtl/lat_regs_direct.sv
rtl/lat_regs_limits.sv
rtl/lat_regs_evt.sv
rtl/lat_regs_warn.sv
rtl/lat_regs_gb.sv
rtl/lat_regs.sv
