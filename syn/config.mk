# OpenROAD flow configuration for both builds
VARIANT ?= rail
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM = asap7
export DESIGN_NAME = lat_pmc
export DESIGN_NICKNAME = lat_pmc_$(VARIANT)

# Read the build's file list, dropping its define line
FILELIST := $(REPO_DIR)/rtl/lat_pmc_$(VARIANT).f
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out +define+%,$(shell cat $(FILELIST))))
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(shell cat $(FILELIST))))
export SDC_FILE = $(SYN_DIR)/lat_pmc.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Slow and fast corners, timed at the slow one by default
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Keep the generic adders, which time better than the platform map here
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
