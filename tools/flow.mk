# Elaboration lint by gatesyn on the synthesis view of each build. The SRAM
# models only declare the macros' ports here, the macros stay black boxes.
ELAB_OPTIONS := --rules chip --no-latches \
  $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

elab-%: $(RTL_LIST) $(MACRO_LIST)
	gatesyn lint --top $(TOP) -G SMALL_BUILD=$* $(ELAB_OPTIONS) -F $(RTL_LIST)

# SYNTHESIS
# gatesyn on the full design of each build, slow corner, netlist and reports
# in build/synth/<build>/.
.PHONY: synth pnr
synth: $(foreach build,$(BUILDS),synth-$(build))

synth-%: $(RTL_LIST) $(MACRO_LIST) syn/constraints.sdc syn/synthesis.sdc tools/synth.tcl
	mkdir -p $(BUILD_DIR)/synth/$*
	rm -f $(BUILD_DIR)/synth/$*/results.txt $(BUILD_DIR)/synth/$*/failing.txt
	gatesyn --run-record $(BUILD_DIR)/synth/$*/run.json tools/synth.tcl $* $(BUILD_DIR)/synth/$* \
	  2>&1 | tee $(BUILD_DIR)/synth/$*/synth.log
	@grep -i -E "cells|area|slack" $(BUILD_DIR)/synth/$*/results.txt
	@$(call synth_slack_check,$(BUILD_DIR)/synth/$*)

# Slack check of one synthesis run
# results.txt must hold exactly one line "worst slack S" with S a number of at
# least zero ("none" means no timed path and fails). failing.txt lists every
# endpoint at or below zero slack as "Endpoint NAME, slack S, from START", or
# holds the single line "No path is found" (in either case). Any endpoint below zero, an empty
# report or a line of another form fails the build.
synth_slack_check = \
  awk '/^worst slack/ { lines++; if ($$3 !~ /^[-+]?[0-9]+(\.[0-9]+)?$$/) { print "synthesis: unreadable: " $$0; bad = 1 } \
         else if ($$3 + 0 < 0) { print "synthesis: worst slack " $$3 " ns is negative"; bad = 1 } } \
       END { if (lines != 1) { print "synthesis: " lines + 0 " worst slack lines in " FILENAME; bad = 1 }; exit bad }' \
    $(1)/results.txt && \
  awk 'NF == 0 { next } { lines++ } \
       tolower($$0) ~ /^no path is found$$/ { none++; next } \
       match($$0, /^Endpoint [^ ]+, slack [-+]?[0-9]+(\.[0-9]+)?(,|$$)/) { \
         split($$0, words, ", slack "); split(words[2], value, ","); \
         if (value[1] + 0 < 0) failing++; next } \
       { print "synthesis: unreadable: " $$0; bad = 1 } \
       END { if (lines == 0 || (none && lines != 1)) { print "synthesis: " FILENAME " is empty or mixed"; bad = 1 } \
             if (failing) { print "synthesis: " failing " failing endpoints"; bad = 1 }; exit bad }' \
    $(1)/failing.txt

# LAYOUT
# Each unit of syn/units.mk behind its wrapper: gatesyn builds the netlist,
# OpenROAD-flow-scripts lays it out with laypnr as its OpenROAD,
# syn/check_layout.py reads the reports and eqcheck proves the routed netlist
# against the RTL. make pnr runs every unit of both builds, one at a time, and
# fails if any of them fails. make pnr-UNIT BUILD=1 SLOTS=N reruns one.
BUILD ?= 0
PNR_CORES ?= 4
PNR_DIR := $(abspath $(BUILD_DIR))/pnr
PNR_PLATFORM := $(FLOW_HOME)/platforms/ihp-sg13g2
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
PNR_CELL_LIB := $(PNR_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib

pnr_slots = $(or $(SLOTS),$(call unit_slots,$(1),$(BUILD)))
pnr_dir = $(PNR_DIR)/$(call build_name,$(BUILD))/$(1)_$(call pnr_slots,$(1))
pnr_parameters = $(call unit_parameters,$(1),$(BUILD),$(call pnr_slots,$(1)))
pnr_nickname = $(1)_$(call build_name,$(BUILD))_$(call pnr_slots,$(1))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))
pnr:
	@status=0; \
	for build in 1 0; do \
	  for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-$$unit BUILD=$$build || status=1; \
	  done; \
	done; \
	$(PYTHON) syn/layout_table.py $(PNR_DIR); \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@rm -rf $(call pnr_dir,$*)
	@mkdir -p $(call pnr_dir,$*)/synth $(call pnr_dir,$*)/eq/in
	@date +%s > $(call pnr_dir,$*)/start
	echo "unit $* build $(call build_name,$(BUILD)) slots $(call pnr_slots,$*)" > $(call pnr_dir,$*)/run.txt
	JOBS=$(PNR_CORES) gatesyn tools/synth_unit.tcl lr_$*_wrap $(call pnr_dir,$*)/synth \
	  "$(call pnr_parameters,$*)" \
	  syn/wrappers/lr_$*_wrap.sv > $(call pnr_dir,$*)/synth/synth.log 2>&1
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  UNIT=$* SMALL_BUILD=$(BUILD) SLOTS=$(call pnr_slots,$*) WORK_HOME=$(call pnr_dir,$*)/flow \
	  OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(call pnr_dir,$*)/synth/lr_$*_wrap.v finish \
	  > $(call pnr_dir,$*)/flow.log 2>&1 || { tail -n 30 $(call pnr_dir,$*)/flow.log; exit 1; }
	@date +%s > $(call pnr_dir,$*)/routed
	status=0; \
	$(PYTHON) syn/check_layout.py $(call pnr_dir,$*)/flow/reports/ihp-sg13g2/$(call pnr_nickname,$*)/base \
	  --json $(call pnr_dir,$*)/layout.json || status=1; \
	$(MAKE) --no-print-directory pnr-eqcheck-$* || status=1; \
	date +%s > $(call pnr_dir,$*)/end; \
	exit $$status

# Equivalence of the routed netlist with the RTL, the SRAM macros compared at
# their pins as black boxes. eqcheck refuses inputs in its working folder, so
# they lie one folder below it.
pnr-eqcheck-%:
	gatesyn ref --top lr_$*_wrap $(addprefix -G ,$(call pnr_parameters,$*)) \
	  --lib $(PNR_CELL_LIB) $(addprefix --blackbox ,$(MACRO_NAMES)) \
	  -o $(call pnr_dir,$*)/eq/in/ref.v --findings $(call pnr_dir,$*)/eq/in/ref.found \
	  -F $(RTL_LIST) -F $(MACRO_LIST) syn/wrappers/lr_$*_wrap.sv \
	  > $(call pnr_dir,$*)/eq/ref.log 2>&1
	cp $(call pnr_dir,$*)/flow/results/ihp-sg13g2/$(call pnr_nickname,$*)/base/6_final.v $(call pnr_dir,$*)/eq/in/net.v
	rm -rf $(call pnr_dir,$*)/eq/in/stages
	cp -r $(call pnr_dir,$*)/synth/stages $(call pnr_dir,$*)/eq/in/stages
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: 'lr_$*_wrap'" \
	  "verilog_design2_top: 'lr_$*_wrap'" \
	  "liberty_files: ['$(PNR_CELL_LIB)']" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['in/stages']" \
	  "threads: $(PNR_CORES)" \
	  "budget_wall_s: 3600" > $(call pnr_dir,$*)/eq/job.yaml
	cd $(call pnr_dir,$*)/eq && { eqcheck --config job.yaml > eqcheck.log 2>&1 && echo 0 > exit || echo $$? > exit; }
	@tail -n 1 $(call pnr_dir,$*)/eq/eqcheck.log
	@test "$$(cat $(call pnr_dir,$*)/eq/exit)" = 0

# GATE-LEVEL SIMULATION
# The synthesized netlist of the whole design in Poppy, every register started
# at X: the reset check of dv/gates and one top-level test. Not part of CI.
.PHONY: gates
gates: $(BUILD_DIR)/synth/$(BUILD)/lr_vna_top.v
	cd dv && SIM=poppy GATES_NETLIST=$(abspath $<) GATES_SMALL_BUILD=$(BUILD) \
	  $(PYTHON) -m pytest -n 1 gates/test_gates.py $(PYTEST_ARGS)

$(BUILD_DIR)/synth/%/lr_vna_top.v:
	$(MAKE) --no-print-directory synth-$*
