# OpenROAD flow configuration for both builds and their layout partitions
VARIANT ?= rail
PART ?=
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM = asap7

# Read the build's file list through the test runner's reader, which expands
# its -f lines, and split off its define line
FILELIST := $(REPO_DIR)/rtl/lat_pmc_$(VARIANT).f
LAT_LIST := $(shell cd $(REPO_DIR) && python3 -c "import sys; sys.path.insert(0, 'dv'); \
  from run_tests import expand_filelist; print(' '.join(expand_filelist('$(FILELIST)')))")
ifeq ($(filter %.sv,$(LAT_LIST)),)
$(error cannot read the file list $(FILELIST))
endif
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out +define+%,$(LAT_LIST)))
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(LAT_LIST)))
export SDC_FILE = $(SYN_DIR)/lat_pmc.sdc

# Whole build, or one partition of it (see partitions.mk)
ifeq ($(PART),)
export DESIGN_NAME = lat_pmc
export DESIGN_NICKNAME = lat_pmc_$(VARIANT)
else
include $(SYN_DIR)/partitions.mk
ifeq ($(PART_MODULE_$(PART)),)
$(error PART $(PART) is not a partition of the $(VARIANT) build)
endif
export DESIGN_NAME = $(PART_MODULE_$(PART))
export DESIGN_NICKNAME = lat_pmc_$(VARIANT)_$(PART)
export LAT_PART_INST = $(PART_INST_$(PART))
export LAT_PART_CUT = $(PART_CUT_$(PART))
export VERILOG_TOP_PARAMS = $(PART_PARAMS_$(PART))
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/partition.tcl
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Slow and fast corners, timed at the slow one by default
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Keep the generic adders, which time better than the platform map here
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = $(or $(PART_UTIL_$(PART)),55)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Repair hold to 20 ps beyond zero at the fast corner, so that the wire
# delay the router adds to a repaired path after global routing cannot
# take it below zero
export HOLD_SLACK_MARGIN = 20

# Repair setup beyond zero where a partition's worst path is decoded in the
# cycle between two port budgets, so that the router's wire cannot take it
# below zero (the ivr tree's P-state grant from 64 requests lost 12 ps after
# global routing without it)
export SETUP_SLACK_MARGIN = $(or $(PART_SETUP_MARGIN_$(PART)),0)

# Write the per-corner figures that make pnr checks
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
