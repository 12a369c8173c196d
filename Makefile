SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

PYTHON ?= python3
JOBS ?= $(shell nproc)
TOP := lr_vna_top
BUILDS := 0 1
RTL_LIST := rtl/lr_vna.f
CHECKER_LIST := rtl/lr_checkers.f
MACRO_LIST := rtl/lr_macros.f
MACRO_MODELS := $(addprefix rtl/,$(shell cat $(MACRO_LIST)))
WAIVERS := lint/waivers.vlt
BUILD_DIR := build

ifdef SIM
export SIM
endif

# Simulator, synthesis and layout tools are named only in tools/
include tools/flow.mk

.PHONY: all lint elab test coverage formal mutants clean

PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

all: lint elab test

# LINT
lint: $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build))

lint-verilator-%: $(RTL_LIST) $(CHECKER_LIST) $(MACRO_LIST) $(WAIVERS)
	verilator --lint-only -Wall --top-module $(TOP) -GSMALL_BUILD=$* \
	  $(WAIVERS) -F $(RTL_LIST) -F $(CHECKER_LIST) -F $(MACRO_LIST)

lint-slang-%: $(RTL_LIST) $(CHECKER_LIST) $(MACRO_LIST)
	slang --quiet --top $(TOP) -G SMALL_BUILD=$* -Werror --error-limit 0 \
	  -F $(RTL_LIST) -F $(CHECKER_LIST) -F $(MACRO_LIST)

# ELABORATION
elab: $(foreach build,$(BUILDS),elab-$(build))

# TESTS
test:
	cd dv && $(PYTHON) -m pytest -n $(JOBS) $(PYTEST_ARGS)

# NOT SET UP YET
coverage:
	@echo "make $@: not set up yet" >&2
	@exit 1

# FORMAL
# Every task of every proof runs, and any failed or undecided task fails the target.
formal:
	@mkdir -p $(BUILD_DIR)/formal
	@cd formal && status=0 && for proof in *.sby; do \
	  sby -f -j $(JOBS) --prefix ../$(BUILD_DIR)/formal/$${proof%.sby} $$proof \
	    > ../$(BUILD_DIR)/formal/$${proof%.sby}.log 2>&1 || status=1; \
	  sed -nE 's#^SBY .*/([^]/]+)\] DONE \(([A-Z]+), rc=([0-9]+)\)#\1: engine result \2, exit code \3#p' \
	    ../$(BUILD_DIR)/formal/$${proof%.sby}.log; \
	done; exit $$status

mutants:
	$(PYTHON) scripts/mutants/run.py

clean:
	rm -rf $(BUILD_DIR)
