# Warning latency from the W3 flag to the throttle ports: the warning unit,
# the response sequencer and the throttle tree as lat_pmc wires them. A flag
# that rises in cycle u, the trip of sample u-3, raises every port of each
# group in its warning scope to at least WARN_LEVEL of cycle u at exactly
# u+4, which is t+7 for sample t, and a group with no in-scope flag above its
# level and no droop or current source raises no port. Issue rates, gating,
# front-end outputs, current trips and holds, reset and the other tree lanes
# are free. The warning settings, DRP_SCOPE, DRP_RELEASE_DWELL and
# CT_CUR_LEVEL are free under the register rule: one register changes per
# write, and writes are at least two cycles apart.
# variants: rail ivr
# rail tasks: rail
# ivr tasks: ivr
# proof: unbounded, k-induction depth 6 (smtbmc yices)

[tasks]
rail
ivr

[options]
mode prove
depth 6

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
