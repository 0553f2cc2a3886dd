# Release ramp of the droop response sequencer: the level of every group
# falls by at most one a cycle, falls only after holding for the dwell in
# force, rises only on a trip, an escalation or a warning floor above it, and
# is never below the warning floor of the cycle before. Every input is free,
# the warning flags and settings included, and the dwell is limited to 0 to 4.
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
