-f rtl/lat_pmc_common.f
rtl/lat_alloc_rail.sv
rtl/lat_alloc_rail_price.sv
rtl/lat_dvfs_rail.sv
