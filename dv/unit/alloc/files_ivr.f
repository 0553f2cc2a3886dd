+define+LAT_VARIANT_IVR
rtl/lat_alloc_pkg.sv
rtl/lat_alloc_sum.sv
rtl/lat_alloc_level.sv
rtl/lat_alloc_ptab.sv
rtl/lat_alloc_quant.sv
rtl/lat_alloc_promote.sv
rtl/lat_alloc_publish.sv
rtl/lat_alloc_ivr.sv
