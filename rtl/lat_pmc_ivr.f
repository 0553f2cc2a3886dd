+define+LAT_VARIANT_IVR
-f rtl/lat_pmc_common.f
rtl/lat_alloc_ivr.sv
rtl/lat_dvfs_ivr.sv
