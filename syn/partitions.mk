# Layout partitions of both builds
# Each partition is the module at an instance of the build, with its child
# instances that are laid out on their own cut away. PART_INST is the path
# below lat_pmc and PART_CUT a list of regular expressions on child names.
# A partition without an instance is the module alone at PART_PARAMS.

# Units the same in both builds, laid out from the rail build
SHARED_PARTS = timebase droop_fe droop_seq droop_warn evt_log cur_therm tlm_tree limit_avg \
  cap_ctrl regs_est_weight regs_est_leak regs_limits regs_warn guardband
PART_MODULE_timebase = lat_timebase
PART_INST_timebase = u_timebase
PART_MODULE_droop_fe = lat_droop_fe
PART_INST_droop_fe = u_droop_fe
PART_MODULE_droop_seq = lat_droop_seq
PART_INST_droop_seq = u_droop_seq
PART_MODULE_droop_warn = lat_droop_warn
PART_INST_droop_warn = u_droop_warn
PART_MODULE_evt_log = lat_evt_log
PART_INST_evt_log = u_evt_log
PART_MODULE_cur_therm = lat_cur_therm
PART_INST_cur_therm = u_cur_therm
PART_MODULE_tlm_tree = lat_tlm_tree
PART_INST_tlm_tree = u_tlm_tree
PART_MODULE_limit_avg = lat_limit_avg
PART_INST_limit_avg = u_limit_avg
PART_MODULE_cap_ctrl = lat_cap_ctrl
PART_INST_cap_ctrl = u_cap_ctrl
PART_MODULE_guardband = lat_guardband
PART_INST_guardband = u_guardband

# Units whose ports or tables follow the build's domain counts
BUILD_PARTS = sync_vreg sync_pll thr_tree estimator est_leak regs regs_tables regs_direct regs_evt \
  regs_alloc_domain regs_alloc_bound regs_alloc_price regs_gb
PART_MODULE_sync_vreg = lat_sync
PART_INST_sync_vreg = u_sync_vreg
PART_MODULE_sync_pll = lat_sync
PART_INST_sync_pll = u_sync_pll
PART_MODULE_thr_tree = lat_thr_tree
PART_INST_thr_tree = u_thr_tree
PART_MODULE_estimator = lat_estimator
PART_INST_estimator = u_estimator
PART_CUT_estimator = u_leak
PART_MODULE_est_leak = lat_est_leak
PART_INST_est_leak = u_estimator.u_leak
PART_MODULE_regs = lat_regs
PART_INST_regs = u_regs
# The register block's settings outputs need more edge than its cells give,
# so its six sub-blocks are laid out apart from its APB decode and status
PART_CUT_regs = u_tables u_limits u_direct u_evt u_warn u_gb
# The table block keeps only the join of its five table sub-blocks
PART_MODULE_regs_tables = lat_regs_tables
PART_INST_regs_tables = u_regs.u_tables
PART_CUT_regs_tables = u_est_weight u_est_leak u_alloc_domain u_alloc_bound u_alloc_price
PART_MODULE_regs_est_weight = lat_regs_est_weight
PART_INST_regs_est_weight = u_regs.u_tables.u_est_weight
PART_MODULE_regs_est_leak = lat_regs_est_leak
PART_INST_regs_est_leak = u_regs.u_tables.u_est_leak
PART_MODULE_regs_alloc_domain = lat_regs_alloc_domain
PART_INST_regs_alloc_domain = u_regs.u_tables.u_alloc_domain
PART_MODULE_regs_alloc_bound = lat_regs_alloc_bound
PART_INST_regs_alloc_bound = u_regs.u_tables.u_alloc_bound
PART_MODULE_regs_alloc_price = lat_regs_alloc_price
PART_INST_regs_alloc_price = u_regs.u_tables.u_alloc_price
PART_MODULE_regs_direct = lat_regs_direct
PART_INST_regs_direct = u_regs.u_direct
PART_MODULE_regs_limits = lat_regs_limits
PART_INST_regs_limits = u_regs.u_limits
PART_MODULE_regs_evt = lat_regs_evt
PART_INST_regs_evt = u_regs.u_evt
PART_MODULE_regs_warn = lat_regs_warn
PART_INST_regs_warn = u_regs.u_warn
# The guardband page follows NV in its level words and error flags
PART_MODULE_regs_gb = lat_regs_gb
PART_INST_regs_gb = u_regs.u_gb

# Allocator and DVFS sequencer of each build
# The quantizer lanes are small and stay in the allocator partition
ifeq ($(VARIANT),ivr)
# The ivr promotion and publish are laid out apart from the allocator front,
# because the two together exceed the cell count of one partition
VARIANT_PARTS = alloc alloc_level alloc_ptab alloc_publish dvfs
PART_MODULE_alloc = lat_alloc_ivr
PART_INST_alloc = g_ivr.u_alloc
PART_CUT_alloc = u_level u_ptab u_publish
PART_MODULE_alloc_level = lat_alloc_level
PART_INST_alloc_level = g_ivr.u_alloc.u_level
PART_MODULE_alloc_ptab = lat_alloc_ptab
PART_INST_alloc_ptab = g_ivr.u_alloc.u_ptab
PART_MODULE_alloc_publish = lat_alloc_publish
PART_INST_alloc_publish = g_ivr.u_alloc.u_publish
# The sequencer at 16 of its 64 regulator and PLL domains
PART_MODULE_dvfs = lat_dvfs_core
PART_PARAMS_dvfs = NVD 16 FPV 1 PS_MODE lat_pkg::PS_MODE_CORE
else
VARIANT_PARTS = alloc alloc_level alloc_ptab alloc_rail_price dvfs
PART_MODULE_alloc = lat_alloc_rail
PART_INST_alloc = g_rail.u_alloc
PART_CUT_alloc = u_level u_ptab u_rail_price
PART_MODULE_alloc_level = lat_alloc_level
PART_INST_alloc_level = g_rail.u_alloc.u_level
PART_MODULE_alloc_ptab = lat_alloc_ptab
PART_INST_alloc_ptab = g_rail.u_alloc.u_ptab
PART_MODULE_alloc_rail_price = lat_alloc_rail_price
PART_INST_alloc_rail_price = g_rail.u_alloc.u_rail_price
PART_MODULE_dvfs = lat_dvfs_rail
PART_INST_dvfs = g_rail.u_dvfs
endif

# Lower utilization where the pins need a longer edge than the cells give.
# The placer fits about ten pins on each micrometre of the edge.
PART_UTIL_estimator = $(if $(filter ivr,$(VARIANT)),11,20)
PART_UTIL_est_leak = $(if $(filter ivr,$(VARIANT)),42,)
PART_UTIL_tlm_tree = 28
PART_UTIL_droop_seq = 35
PART_UTIL_thr_tree = $(if $(filter ivr,$(VARIANT)),18,50)
PART_UTIL_regs_tables = 3
PART_UTIL_alloc = $(if $(filter ivr,$(VARIANT)),9,21)
PART_UTIL_alloc_level = $(if $(filter ivr,$(VARIANT)),45,)
PART_UTIL_alloc_publish = $(if $(filter ivr,$(VARIANT)),45,)
PART_UTIL_alloc_ptab = 28
PART_UTIL_regs_direct = $(if $(filter ivr,$(VARIANT)),38,55)
PART_UTIL_regs = $(if $(filter ivr,$(VARIANT)),5,9)
PART_UTIL_regs_evt = 20
PART_UTIL_sync_vreg = 5
PART_UTIL_sync_pll = 5

# Setup repair margin (ps) of the partitions whose routed worst path missed
PART_SETUP_MARGIN_thr_tree = $(if $(filter ivr,$(VARIANT)),40,)
PART_SETUP_MARGIN_alloc = 40
PART_SETUP_MARGIN_regs_direct = $(if $(filter ivr,$(VARIANT)),40,)

ifeq ($(VARIANT),ivr)
PARTS = $(BUILD_PARTS) $(VARIANT_PARTS)
else
PARTS = $(SHARED_PARTS) $(BUILD_PARTS) $(VARIANT_PARTS)
endif
