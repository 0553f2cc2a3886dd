rtl/lat_cfg_pkg.sv
rtl/lat_pkg.sv
rtl/lat_alloc_pkg.sv
rtl/lat_alloc_level.sv
rtl/lat_alloc_promote.sv
rtl/lat_alloc_ptab.sv
rtl/lat_alloc_publish.sv
rtl/lat_alloc_quant.sv
rtl/lat_alloc_sum.sv
rtl/lat_cap_ctrl.sv
rtl/lat_cur_therm.sv
rtl/lat_droop_fe.sv
rtl/lat_droop_warn.sv
rtl/lat_droop_seq.sv
rtl/lat_dvfs_core.sv
rtl/lat_dvfs_fdom.sv
rtl/lat_dvfs_hs.sv
rtl/lat_dvfs_vdom.sv
rtl/lat_est_leak.sv
rtl/lat_estimator.sv
rtl/lat_evt_log.sv
rtl/lat_guardband.sv
rtl/lat_limit_avg.sv
rtl/lat_regmap_pkg.sv
rtl/lat_regs.sv
rtl/lat_regs_direct.sv
rtl/lat_regs_evt.sv
rtl/lat_regs_limits.sv
rtl/lat_regs_table.sv
rtl/lat_regs_est_weight.sv
rtl/lat_regs_est_leak.sv
rtl/lat_regs_alloc_domain.sv
rtl/lat_regs_alloc_bound.sv
rtl/lat_regs_alloc_price.sv
rtl/lat_regs_tables.sv
rtl/lat_regs_warn.sv
rtl/lat_regs_gb.sv
rtl/lat_sync.sv
rtl/lat_thr_tree.sv
rtl/lat_timebase.sv
rtl/lat_tlm_tree.sv
rtl/lat_pmc.sv
