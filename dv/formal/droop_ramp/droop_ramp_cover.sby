# Reachability of the release ramp proof: a step from level 1 to 0 at the
# longest dwell, a step down to an active warning floor, and a raise of one
# group to a floor of 7, so the proof's assumptions leave the ramp alive.
# variants: rail ivr
# cover: bounded, depth 40 (smtbmc yices)

[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang lat_cfg_pkg.sv lat_pkg.sv lat_droop_seq.sv lat_droop_ramp_fv.sv --top lat_droop_ramp_fv
prep -top lat_droop_ramp_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_droop_seq.sv
lat_droop_ramp_fv.sv
