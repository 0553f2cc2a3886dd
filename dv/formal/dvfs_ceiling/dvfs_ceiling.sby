# Ceiling of the DVFS sequencer core under any table: every PLL request carries a
# code at or below the ceiling of its regulator, min(vf[vlb].fcode, pend), with
# vlb and pend kept by the table of safe bounds. A table write is taken only
# under the DVFS_VF rule (enable low, core not busy, no domain error flag) and
# may carry any codes, falling ones included. Targets, acknowledges, clears,
# grants, enable, reset, the epoch position, the boot P-state and the
# guardband levels are free, and GB_STEP is any value that changes only while
# the enable is low and the core is not busy. Every regulator request also
# carries min(255, vf[q].vcode + L * GB_STEP) of its move's index q and level
# L, which the wrapper follows from the level target, the mode at the ports
# and the start, and keeps it while the request is high. The timeouts are 3
# (regulator) and 2 (PLL) cycles with a gap of 2. The shapes are those of the
# frequency proof.
# variants: rail ivr
# rail tasks: rail rail_nvd2
# ivr tasks: ivr ivr_fpv2
# The invariants of the wrapper make the property inductive in one step. The
# FORMAL define is left out, because the invariants under it in the frequency
# domain also bound an idle code and a locked PLL by the ceiling, which a taken
# table below a locked code breaks.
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
rail: read_slang -G NVD_FV=1 -G FPV_FV=2 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
rail_nvd2: read_slang -G NVD_FV=2 -G FPV_FV=2 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
ivr: read_slang -G NVD_FV=2 -G FPV_FV=1 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
ivr_fpv2: read_slang -G NVD_FV=2 -G FPV_FV=2 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
rail_noref: read_slang -G NVD_FV=1 -G FPV_FV=2 -G ERR_REFUSE=0 -G PS_MODE_FV=1 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
ivr_noref: read_slang -G NVD_FV=2 -G FPV_FV=1 -G ERR_REFUSE=0 -G PS_MODE_FV=0 lat_cfg_pkg.sv lat_pkg.sv lat_dvfs_hs.sv lat_dvfs_vdom.sv lat_dvfs_fdom.sv lat_dvfs_core.sv lat_dvfs_ceiling_fv.sv --top lat_dvfs_ceiling_fv
prep -top lat_dvfs_ceiling_fv

[files]
../../../rtl/lat_cfg_pkg.sv
../../../rtl/lat_pkg.sv
../../../rtl/lat_dvfs_hs.sv
../../../rtl/lat_dvfs_vdom.sv
../../../rtl/lat_dvfs_fdom.sv
../../../rtl/lat_dvfs_core.sv
lat_dvfs_ceiling_fv.sv
