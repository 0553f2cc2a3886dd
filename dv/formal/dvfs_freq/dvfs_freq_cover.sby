# Reachability of the frequency ceiling proof: each PLL takes a boot lock at
# P0 under a boot P-state whose frequency is higher and a boot lock at a
# P-state above 0, each PLL locks above the table's lowest frequency at a
# P-state above 1, a table write is taken, and
# each PLL locks again after an error, a table write refused during it and
# the clear, so the proof's assumptions leave these paths open. The tasks
# use the same shapes as the proof, and make formal runs both shapes of each
# build. The rail_noref and ivr_noref tasks, which make formal does not run,
# also reach a table changed during an error and a PLL lock and a regulator
# acknowledge after it.
# variants: rail ivr
# rail tasks: rail rail_nvd2
# ivr tasks: ivr ivr_fpv2
# cover: bounded, depth 60 (smtbmc yices)

[tasks]
rail
rail_nvd2
ivr
ivr_fpv2
rail_noref
ivr_noref

[options]
mode cover
depth 60

[engines]
smtbmc yices

[script]
rail: read_slang -D FORMAL -G NVD_FV=1 -G FPV_FV=2 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
rail_nvd2: read_slang -D FORMAL -G NVD_FV=2 -G FPV_FV=2 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
ivr: read_slang -D FORMAL -G NVD_FV=2 -G FPV_FV=1 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
ivr_fpv2: read_slang -D FORMAL -G NVD_FV=2 -G FPV_FV=2 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
rail_noref: read_slang -D FORMAL -G NVD_FV=1 -G FPV_FV=2 -G PS_MODE_FV=1 -G ERR_REFUSE=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
ivr_noref: read_slang -D FORMAL -G NVD_FV=2 -G FPV_FV=1 -G PS_MODE_FV=0 -G ERR_REFUSE=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
prep -top lat_dvfs_freq_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_dvfs_hs.sv
../../../rtl/lat_dvfs_vdom.sv
../../../rtl/lat_dvfs_fdom.sv
../../../rtl/lat_dvfs_core.sv
lat_dvfs_freq_fv.sv
