# Frequency ceiling of the DVFS sequencer on one regulator with two PLLs: a
# PLL code that is requested, and the code of every lock, is at most the
# table frequency of the regulator's voltage low bound, vf[vlb].fcode, and a
# lock is at most vf[o_vidx].fcode while the regulator is in normal mode.
# Targets, acknowledges, clears, grants, enable, reset, the epoch position and
# table writes are free. The wrapper applies the DVFS_VF rule of the register
# block: a write is taken only with the enable low, nothing busy and no
# domain error flag set. A taken write is a non-decreasing table that keeps
# entry 0 and keeps vf[vlb].fcode at or above every PLL high bound. The boot
# P-state is 0, and the timeouts are 3 (regulator) and 2 (PLL) cycles with a
# gap of 2.
# variants: rail ivr
# The invariants under the FORMAL define in the voltage and frequency domain
# modules make the properties inductive.
# proof: unbounded, k-induction depth 4 (smtbmc yices)

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
prep -top lat_dvfs_freq_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_dvfs_hs.sv
../../../rtl/lat_dvfs_vdom.sv
../../../rtl/lat_dvfs_fdom.sv
lat_dvfs_freq_fv.sv
