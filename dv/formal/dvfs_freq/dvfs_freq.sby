# Frequency ceiling of the DVFS sequencer core: every PLL request and every
# lock is at most the table frequency of its regulator's voltage low bound,
# vf[vlb].fcode, and a lock is at most vf[o_vidx].fcode of its regulator while
# that regulator is in normal mode. The rail task runs one regulator with two
# PLLs in cluster mode and the ivr task two regulators with one PLL each in
# core mode. The rail_nvd2 and ivr_fpv2 tasks run two regulators with two PLLs
# each in the mode of their build, the smallest shape in which PLL f on
# regulator f%NVD differs from f/FPV. Targets, acknowledges, clears, grants, enable, reset, the epoch
# position and table writes are free. The wrapper applies the DVFS_VF rule of
# the register block: a write is taken only with the enable low, the core not
# busy and no domain error flag set. A taken write is a non-decreasing table
# that keeps entry 0 and keeps every regulator's vf[vlb].fcode at or above the
# high bound of each PLL on it. The boot P-state resets to 0 and takes any
# value written after reset. The wrapper also follows each regulator's lowest
# possible voltage from the ports, starting from vf[0].vcode at reset release,
# and checks every PLL request and lock against the table frequency of that
# voltage, a guardband code counting as the highest row at or below it. The
# guardband levels are free in every cycle, and GB_STEP is any value that
# changes only while the enable is low and the core is not busy. The
# timeouts are 3 (regulator) and 2 (PLL) cycles with a gap of 2.
# variants: rail ivr
# rail tasks: rail rail_nvd2
# ivr tasks: ivr ivr_fpv2
# The invariants under the FORMAL define in the voltage and frequency domain
# modules and the wrapper's immediate checks make the properties inductive in
# one step.
# proof: unbounded, k-induction depth 1 (smtbmc bitwuzla)
# The rail_noref and ivr_noref tasks take table writes also while a domain
# error flag is set. make formal does not run them, see README.md.

[tasks]
rail
rail_nvd2
ivr
ivr_fpv2
rail_noref
ivr_noref

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
rail: read_slang -D FORMAL -G NVD_FV=1 -G FPV_FV=2 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
rail_nvd2: read_slang -D FORMAL -G NVD_FV=2 -G FPV_FV=2 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
ivr: read_slang -D FORMAL -G NVD_FV=2 -G FPV_FV=1 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
ivr_fpv2: read_slang -D FORMAL -G NVD_FV=2 -G FPV_FV=2 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
rail_noref: read_slang -D FORMAL -G NVD_FV=1 -G FPV_FV=2 -G PS_MODE_FV=1 -G ERR_REFUSE=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
ivr_noref: read_slang -D FORMAL -G NVD_FV=2 -G FPV_FV=1 -G PS_MODE_FV=0 -G ERR_REFUSE=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_freq_fv.sv --top lat_dvfs_freq_fv
prep -top lat_dvfs_freq_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_dvfs_hs.sv
../../../rtl/lat_dvfs_vdom.sv
../../../rtl/lat_dvfs_fdom.sv
../../../rtl/lat_dvfs_core.sv
lat_dvfs_freq_fv.sv
