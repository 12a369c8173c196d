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
include syn/units.mk
include tools/flow.mk

PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

.PHONY: all lint elab test regress coverage formal $(addprefix formal-,$(PROOFS)) mutants mutant-proofs clean

all: lint elab test

# LINT
lint: $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build) lint-wrappers-$(build))

lint-verilator-%: $(RTL_LIST) $(CHECKER_LIST) $(MACRO_LIST) $(WAIVERS)
	verilator --lint-only -Wall --top-module $(TOP) -GSMALL_BUILD=$* \
	  $(WAIVERS) -F $(RTL_LIST) -F $(CHECKER_LIST) -F $(MACRO_LIST)

lint-slang-%: $(RTL_LIST) $(CHECKER_LIST) $(MACRO_LIST)
	slang --quiet --top $(TOP) -G SMALL_BUILD=$* -Werror --error-limit 0 \
	  -F $(RTL_LIST) -F $(CHECKER_LIST) -F $(MACRO_LIST)

# The layout wrappers of syn/wrappers, one unit each, with the build's slots and lanes
WRAPPER_WAIVERS := syn/wrappers/waivers.vlt

lint-wrappers-%: $(RTL_LIST) $(CHECKER_LIST) $(MACRO_LIST) $(WAIVERS) $(WRAPPER_WAIVERS)
	@for unit in $(PNR_UNITS); do \
	  parameters="NUM_SLOTS=$(call build_slots,$*)"; \
	  case " $(LANE_UNITS) " in *" $$unit "*) parameters="$$parameters LANES=$(call build_lanes,$*)";; esac; \
	  echo "lint lr_$${unit}_wrap $$parameters"; \
	  verilator --lint-only -Wall --top-module lr_$${unit}_wrap $$(printf -- '-G%s ' $$parameters) \
	    $(WAIVERS) $(WRAPPER_WAIVERS) -F $(RTL_LIST) -F $(CHECKER_LIST) -F $(MACRO_LIST) syn/wrappers/lr_$${unit}_wrap.sv || exit 1; \
	  slang --quiet --top lr_$${unit}_wrap $$(printf -- '-G %s ' $$parameters) -Werror --error-limit 0 \
	    -F $(RTL_LIST) -F $(CHECKER_LIST) -F $(MACRO_LIST) syn/wrappers/lr_$${unit}_wrap.sv || exit 1; \
	done

# ELABORATION
elab: $(foreach build,$(BUILDS),elab-$(build))

# TESTS
# make test runs the per-landing set, which leaves out the items that the
# patterns of dv/regress.txt mark regress. make regress runs every item under
# the simulator and then the coverage of every item under Verilator.
LANDING := -m "not regress"

test:
	cd dv && $(PYTHON) -m pytest -n $(JOBS) $(LANDING) $(PYTEST_ARGS)

regress:
	status=0; \
	$(MAKE) --no-print-directory test LANDING= || status=1; \
	$(MAKE) --no-print-directory coverage COVERAGE_TESTS= || status=1; \
	exit $$status

# COVERAGE
# Line and branch coverage of the design (checkers and SRAM models left out)
# under Verilator. Exclusions are marked in the RTL with verilator
# coverage_off and a written reason. The cover points that the tests write to
# coverage.yml are merged and every bin checked against its goal, and every
# bin of COVER_REACHED must be hit. CI runs the items of COVERAGE_SUBSET,
# chosen by scripts/coverage_subset.py from the data of a full run, and make
# regress runs every item. The run's log and durations are kept for the script.
COVERAGE_DIR := $(abspath $(BUILD_DIR))/coverage
COVERAGE_MIN := 90
COVER_WAIVERS := dv/cover_waivers.tsv
COVERAGE_SUBSET := scripts/coverage_subset.txt
COVER_REACHED := scripts/coverage_reached.tsv
COVERAGE_TESTS := --item-list=$(abspath $(COVERAGE_SUBSET))
LCOV := lcov --branch-coverage --quiet --ignore-errors unused

# Every test that needs a model waits for its one shared build, so the build
# takes all the job slots
coverage:
	rm -rf $(COVERAGE_DIR)
	mkdir -p $(COVERAGE_DIR)
	status=0; \
	(cd dv && SIM=verilator HDL_COVERAGE=$(COVERAGE_DIR)/data TEST_BUILD_ROOT=$(COVERAGE_DIR)/runs BUILD_JOBS=$(JOBS) \
	  $(PYTHON) -m pytest -n $(JOBS) $(COVERAGE_TESTS) --write-durations=$(COVERAGE_DIR)/durations.txt $(PYTEST_ARGS)) \
	  2>&1 | tee $(COVERAGE_DIR)/pytest.log || status=1; \
	verilator_coverage --write-info $(COVERAGE_DIR)/all.info $(COVERAGE_DIR)/data/*.dat; \
	$(LCOV) --extract $(COVERAGE_DIR)/all.info '$(abspath rtl)/*' -o $(COVERAGE_DIR)/design.info; \
	$(LCOV) --remove $(COVERAGE_DIR)/design.info '*/rtl/checkers/*' '*/rtl/common/macros/*' \
	  -o $(COVERAGE_DIR)/design.info; \
	lcov --branch-coverage --summary $(COVERAGE_DIR)/design.info 2>&1 | grep -E 'lines|branches' | tee $(COVERAGE_DIR)/summary.txt; \
	awk -v least=$(COVERAGE_MIN) '{ sub("%", "", $$2); if ($$2 + 0 < least) low = 1 } \
	  END { if (NR < 2 || low) { print "coverage below " least "%"; exit 1 } }' $(COVERAGE_DIR)/summary.txt || status=1; \
	$(PYTHON) dv/common/cover_points.py $(COVERAGE_DIR)/runs $(COVERAGE_DIR)/cover_points.yml \
	  $(if $(wildcard $(COVER_WAIVERS)),--waivers $(COVER_WAIVERS)) --reached $(COVER_REACHED) || status=1; \
	exit $$status

# FORMAL
# Every task of every proof runs, and any failed or undecided task fails the
# target. The proofs run side by side and their tasks share $(JOBS) slots
# through make's job server, which SymbiYosys takes part in.
formal:
	@mkdir -p $(BUILD_DIR)/formal
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(PROOFS)) || status=1; \
	for proof in $(PROOFS); do \
	  sed -nE 's#^SBY .*/([^]/]+)\] DONE \(([A-Z]+), rc=([0-9]+)\)#\1: engine result \2, exit code \3#p' \
	    $(BUILD_DIR)/formal/$$proof.log || status=1; \
	done; exit $$status

$(addprefix formal-,$(PROOFS)): formal-%:
	@cd formal && sby -f --prefix ../$(BUILD_DIR)/formal/$* $*.sby > ../$(BUILD_DIR)/formal/$*.log 2>&1

# Planted faults of formal/faults/faults.tsv, each on its own copy of rtl/.
# Every proof must fail and every search find a trace.
.PHONY: formal-faults
formal-faults:
	$(PYTHON) formal/faults/run.py

# Mutants run after make test, whose item records in build/ stand for the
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
