rtl/lat_dvfs_hs.sv
rtl/lat_dvfs_vdom.sv
rtl/lat_dvfs_fdom.sv
rtl/lat_dvfs_core.sv
rtl/lat_dvfs_rail.sv
rtl/lat_dvfs_ivr.sv
