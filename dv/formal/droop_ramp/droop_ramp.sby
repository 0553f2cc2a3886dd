# Release ramp of the droop response sequencer: the level of every group
# falls by at most one a cycle, falls only after holding for the dwell in
# force, and rises only on a trip or an escalation. Every input is free, the
# dwell is limited to 0 to 4.
# variants: rail ivr
# proof: unbounded, property-directed reachability (abc pdr)

[options]
mode prove

[engines]
abc pdr

[script]
read_slang lat_cfg_pkg.sv lat_pkg.sv lat_droop_seq.sv lat_droop_ramp_fv.sv --top lat_droop_ramp_fv
prep -top lat_droop_ramp_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_droop_seq.sv
lat_droop_ramp_fv.sv
