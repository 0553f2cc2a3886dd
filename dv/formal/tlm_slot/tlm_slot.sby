# Telemetry tree: every slot is delivered exactly once per epoch with the
# data of its slot cycle, and beats leave the root in slot order. The epoch
# is the full 1,024 cycles, and reset may rise and fall at any time.
# variants: rail ivr
# proof: unbounded, k-induction of depth 4 (smtbmc yices)

[tasks]
rail
ivr

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
rail: read_slang lat_cfg_pkg.sv lat_pkg.sv lat_tlm_tree.sv fv_tlm_slot.sv --top fv_tlm_slot
ivr: read_slang -D LAT_VARIANT_IVR lat_cfg_pkg.sv lat_pkg.sv lat_tlm_tree.sv fv_tlm_slot.sv --top fv_tlm_slot
prep -top fv_tlm_slot

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_tlm_tree.sv
fv_tlm_slot.sv
