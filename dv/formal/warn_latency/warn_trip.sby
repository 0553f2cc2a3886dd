# Trip timing of the early droop warning unit against a model of its
# specification section: the cluster rates of sample t in W1 at t+1, the fast
# and slow averages through sample t at t+2, the flag and hold count after
# sample t at t+3 by the trip, hold and re-arm table with blanking after
# every level decrease, and the trip pulse at t+4. Issue rates, gating,
# crossings, group levels and reset are free, and the warning settings are
# free under the register rule: one register changes per write, and writes
# are at least two cycles apart.
# variants: rail ivr
# proof: unbounded, k-induction depth 4 (smtbmc yices)

[options]
mode prove
depth 4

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
