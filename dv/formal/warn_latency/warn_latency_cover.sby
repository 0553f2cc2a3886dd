# Reachability of the warning latency proof under its assumptions: a trip
# from the issue rates that raises all 64 ports in the same cycle, and a trip
# in group scope that raises the 16 ports of group 1 alone while the other
# groups have no source.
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
rail: read_slang lat_cfg_pkg.sv lat_pkg.sv lat_droop_warn.sv lat_droop_seq.sv lat_thr_tree.sv lat_warn_latency_fv.sv --top lat_warn_latency_fv
ivr: read_slang -D LAT_VARIANT_IVR lat_cfg_pkg.sv lat_pkg.sv lat_droop_warn.sv lat_droop_seq.sv lat_thr_tree.sv lat_warn_latency_fv.sv --top lat_warn_latency_fv
prep -top lat_warn_latency_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_droop_warn.sv
../../../rtl/lat_droop_seq.sv
../../../rtl/lat_thr_tree.sv
lat_warn_latency_fv.sv
