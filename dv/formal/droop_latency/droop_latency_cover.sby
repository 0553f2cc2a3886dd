# Reachability of the droop latency proof under its assumptions: a crossing
# that raises all 64 ports at once, a filtered crossing in group scope that
# raises group 2 and leaves groups 0 and 1 alone, a below sample that the
# filter rejects with no port changing six cycles later, and a crossing that
# raises group 3 above a level held under an active warning floor.
# variants: rail ivr
# rail tasks: rail
# ivr tasks: ivr
# cover: bounded, depth 16 (smtbmc yices)

[tasks]
rail
ivr

[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
rail: read_slang lat_cfg_pkg.sv lat_pkg.sv lat_droop_fe.sv lat_droop_seq.sv lat_thr_tree.sv lat_droop_latency_fv.sv --top lat_droop_latency_fv
ivr: read_slang -D LAT_VARIANT_IVR lat_cfg_pkg.sv lat_pkg.sv lat_droop_fe.sv lat_droop_seq.sv lat_thr_tree.sv lat_droop_latency_fv.sv --top lat_droop_latency_fv
prep -top lat_droop_latency_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_droop_fe.sv
../../../rtl/lat_droop_seq.sv
../../../rtl/lat_thr_tree.sv
lat_droop_latency_fv.sv
