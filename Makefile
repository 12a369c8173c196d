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

.PHONY: all lint elab test coverage formal mutants mutant-proofs clean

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

# COVERAGE
# Line and branch coverage of the design (checkers and SRAM models left out)
# over the whole test suite in Verilator. Exclusions are marked in the RTL
# with verilator coverage_off and a written reason.
COVERAGE_DIR := $(abspath $(BUILD_DIR))/coverage
COVERAGE_MIN := 90
LCOV := lcov --branch-coverage --quiet --ignore-errors unused

coverage:
	rm -rf $(COVERAGE_DIR)
	mkdir -p $(COVERAGE_DIR)
	status=0; \
	(cd dv && SIM=verilator HDL_COVERAGE=$(COVERAGE_DIR)/data TEST_BUILD_ROOT=$(COVERAGE_DIR)/runs \
	  $(PYTHON) -m pytest -n $(JOBS) $(PYTEST_ARGS)) || status=1; \
	verilator_coverage --write-info $(COVERAGE_DIR)/all.info $(COVERAGE_DIR)/data/*.dat; \
	$(LCOV) --extract $(COVERAGE_DIR)/all.info '$(abspath rtl)/*' -o $(COVERAGE_DIR)/design.info; \
	$(LCOV) --remove $(COVERAGE_DIR)/design.info '*/rtl/checkers/*' '*/rtl/common/macros/*' \
	  -o $(COVERAGE_DIR)/design.info; \
	lcov --branch-coverage --summary $(COVERAGE_DIR)/design.info 2>&1 | grep -E 'lines|branches' | tee $(COVERAGE_DIR)/summary.txt; \
	awk -v least=$(COVERAGE_MIN) '{ sub("%", "", $$2); if ($$2 + 0 < least) low = 1 } \
	  END { if (NR < 2 || low) { print "coverage below " least "%"; exit 1 } }' $(COVERAGE_DIR)/summary.txt || status=1; \
	exit $$status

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

# Mutants run after make test, whose outcomes in build/ stand for the
# unchanged tree. CI takes the recorded result of each survivor's
# equivalence proof, and mutant-proofs runs every recorded proof again.
mutants:
	$(PYTHON) scripts/mutants/run.py --jobs $(JOBS) --recorded-proofs

mutant-proofs:
	status=0; for id in $$(awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$1}' formal/mutants/proofs.tsv); do \
	  $(PYTHON) formal/mutants/prove.py $$id || status=1; \
	done; exit $$status

clean:
	rm -rf $(BUILD_DIR)
