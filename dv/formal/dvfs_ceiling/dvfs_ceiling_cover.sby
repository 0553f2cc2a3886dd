# Reachability of the ceiling proof: each PLL locks under a falling table and
# after a taken table that puts its regulator's ceiling below the PLL's high
# bound, each PLL requests while the pending code sets the ceiling, each
# regulator acknowledges under a falling table with a PLL locked, requests a
# saturated guardband code and is acknowledged in a recovery whose level
# differs from its level target.
# variants: rail ivr
# rail tasks: rail rail_nvd2
# ivr tasks: ivr ivr_fpv2
# cover: bounded, depth 40 (smtbmc yices)

[tasks]
rail
rail_nvd2
ivr
ivr_fpv2

[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
rail: read_slang -G NVD_FV=1 -G FPV_FV=2 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
rail_nvd2: read_slang -G NVD_FV=2 -G FPV_FV=2 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
ivr: read_slang -G NVD_FV=2 -G FPV_FV=1 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
ivr_fpv2: read_slang -G NVD_FV=2 -G FPV_FV=2 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
prep -top lat_dvfs_ceiling_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_dvfs_hs.sv
../../../rtl/lat_dvfs_vdom.sv
../../../rtl/lat_dvfs_fdom.sv
../../../rtl/lat_dvfs_core.sv
lat_dvfs_ceiling_fv.sv
