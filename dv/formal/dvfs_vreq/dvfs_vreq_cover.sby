# Reachability of the request proof: an acknowledged handshake and an error
# that ends a handshake at exactly its bound are both reached.
# variants: rail ivr
# cover: bounded, depth 40 (smtbmc yices)

[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang lat_dvfs_hs.sv lat_dvfs_vreq_fv.sv --top lat_dvfs_vreq_fv
prep -top lat_dvfs_vreq_fv

[files]
../../../rtl/lat_dvfs_hs.sv
lat_dvfs_vreq_fv.sv
