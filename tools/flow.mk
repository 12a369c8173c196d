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
	gatesyn --run-record $(BUILD_DIR)/synth/$*/run.json tools/synth.tcl $* $(BUILD_DIR)/synth/$* \
	  2>&1 | tee $(BUILD_DIR)/synth/$*/synth.log
	@grep -i -E "cells|area|slack" $(BUILD_DIR)/synth/$*/results.txt

pnr:
	@echo "make $@: not set up yet" >&2
	@exit 1
