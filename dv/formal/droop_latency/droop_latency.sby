# Droop latency from the crossing to the throttle ports: the front end, the
# response sequencer and the throttle tree as lat_pmc wires them, against a
# model of the droop sections of the interface specification. Every port
# shows its group's level after sample t at exactly t+6. A crossing that the
# front end accepts in sample t raises every port of each group in its scope
# at t+6 and not before, and a sample with no accepted crossing, escalation
# or current trip raises no port unless a warning floor above its level
# does. Codes, current trips and holds, warning flags, reset and the other
# tree lanes are free. The droop settings, CT_CUR_LEVEL, WARN_SCOPE and
# WARN_LEVEL are free under the register rule: one register changes per
# write, and writes are at least two cycles apart.
# variants: rail ivr
# rail tasks: rail
# ivr tasks: ivr
# proof: unbounded, k-induction depth 7 (smtbmc yices)

[tasks]
rail
ivr

[options]
mode prove
depth 7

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
