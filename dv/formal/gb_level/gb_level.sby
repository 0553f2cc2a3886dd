# Guardband levels of every cluster: in the range of the limits in force,
# changed only in the cycle after a boundary, lowered only to GB_MAX or by one
# at a period end after GB_CALM calm periods, and raised only to GB_MAX on a
# severe flag, by one on a count at GB_HIGH, to the effective minimum or to
# GB_MAX with the adaptation off. Counts, severe flags, calm counts and the
# period count follow a model of the unit without levels, and every domain
# level is the highest of its clusters. Settings, boundaries, crossings,
# tripped state, severities and reset are free in every cycle.
# variants: rail ivr
# rail tasks: rail
# ivr tasks: ivr
# proof: unbounded, property-directed reachability (abc pdr)

[tasks]
rail
ivr

[options]
mode prove

[engines]
abc pdr

[script]
rail: read_slang lat_cfg_pkg.sv lat_pkg.sv lat_guardband.sv lat_gb_level_fv.sv --top lat_gb_level_fv
ivr: read_slang -D LAT_VARIANT_IVR lat_cfg_pkg.sv lat_pkg.sv lat_guardband.sv lat_gb_level_fv.sv --top lat_gb_level_fv
prep -top lat_gb_level_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_guardband.sv
lat_gb_level_fv.sv
