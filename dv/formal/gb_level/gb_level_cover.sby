# Reachability of the guardband level proof: a severe raise from 0 to 3, a
# lowering from 2 to 1 at a GB_CALM of 3, a count raise from 1 to 2, and every
# level at 3 after a boundary with the adaptation off, so the assumptions leave
# the rules alive.
# variants: rail ivr
# rail tasks: rail
# ivr tasks: ivr
# cover: bounded, depth 24 (smtbmc yices)

[tasks]
rail
ivr

[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
rail: read_slang lat_cfg_pkg.sv lat_pkg.sv lat_guardband.sv lat_gb_level_fv.sv --top lat_gb_level_fv
ivr: read_slang -D LAT_VARIANT_IVR lat_cfg_pkg.sv lat_pkg.sv lat_guardband.sv lat_gb_level_fv.sv --top lat_gb_level_fv
prep -top lat_gb_level_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_guardband.sv
lat_gb_level_fv.sv
