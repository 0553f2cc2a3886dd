# Throttle tree: a command granted at t lands at every addressed port at t+3
# and at no other, the grant is one-hot to a requester, a held request waits
# fewer than NREQ cycles, and the throttle and epoch lanes lag by 3 cycles.
# variants: rail ivr
# proof: unbounded, k-induction of depth 6 (smtbmc yices)

[tasks]
rail
ivr

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
rail: read_slang lat_cfg_pkg.sv lat_pkg.sv lat_thr_tree.sv fv_thr_tree.sv --top fv_thr_tree
ivr: read_slang -D LAT_VARIANT_IVR lat_cfg_pkg.sv lat_pkg.sv lat_thr_tree.sv fv_thr_tree.sv --top fv_thr_tree
prep -top fv_thr_tree

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_thr_tree.sv
fv_thr_tree.sv
