# Latina-PMC build and check targets
VARIANT ?= rail
FILELIST := rtl/lat_pmc_$(VARIANT).f
BUILD := build/$(VARIANT)
JOBS ?= $(shell nproc)
BUILD_JOBS ?= $(shell expr $(JOBS) / 2 + 1)
export TMPDIR := /tmp

.PHONY: lint lint-verilator lint-slang elab test formal mutants all clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall on $(VARIANT)"
	verilator --lint-only -Wall --top-module lat_pmc rtl/lint_waivers.vlt -f $(FILELIST)

lint-slang:
	@echo "lint: slang on $(VARIANT)"
	slang --top lat_pmc -Weverything --error-limit=50 -f $(FILELIST)

elab:
	@echo "elab: yosys on $(VARIANT)"
	@mkdir -p $(BUILD)
	ELAB_DIR=$(BUILD) yosys -q -l $(BUILD)/elab.log -p "read_slang -f $(FILELIST) --top lat_pmc; tcl syn/elab_check.tcl"

test:
	python3 dv/run_tests.py --variant $(VARIANT) --jobs $(JOBS) --build-jobs $(BUILD_JOBS)

formal:
	python3 dv/formal/run_formal.py --variant $(VARIANT)

mutants:
	python3 dv/mutants/run_mutants.py --variant $(VARIANT) --jobs $(JOBS) $(if $(UNITS),--units "$(UNITS)")

clean:
	rm -rf build
