# Reachability of the warning trip timing proof under its assumptions: every
# cluster's flag high at once, a re-arm, and a rise that blanking holds off.
# variants: rail ivr
# cover: bounded, depth 20 (smtbmc yices)

[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang lat_cfg_pkg.sv lat_pkg.sv lat_droop_warn.sv lat_warn_trip_fv.sv --top lat_warn_trip_fv
prep -top lat_warn_trip_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_droop_warn.sv
lat_warn_trip_fv.sv
