# Every request of a handshake engine (one regulator port) is acknowledged or
# withdrawn within T = max(timeout, 1) cycles, a started handshake returns to
# idle or error within 6T + G cycles (G = max(req_gap, 1)), no busy stretch
# exceeds 6T + 2G cycles, and a request never rises after a high acknowledge.
# Acknowledge, start, clear and reset are free, timeout and gap are any
# constant from 0 to 5.
# variants: rail ivr
# proof: unbounded, property-directed reachability (abc pdr)

[options]
mode prove

[engines]
abc pdr

[script]
read_slang lat_dvfs_hs.sv lat_dvfs_vreq_fv.sv --top lat_dvfs_vreq_fv
prep -top lat_dvfs_vreq_fv

[files]
../../../rtl/lat_dvfs_hs.sv
lat_dvfs_vreq_fv.sv
