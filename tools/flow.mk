# Elaboration lint by gatesyn on the synthesis view of each build. The SRAM
# models only declare the macros' ports here, the macros stay black boxes.
ELAB_OPTIONS := --rules chip --no-latches \
  $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

elab-%: $(RTL_LIST) $(MACRO_LIST)
	gatesyn lint --top $(TOP) -G SMALL_BUILD=$* $(ELAB_OPTIONS) -F $(RTL_LIST)

.PHONY: synth pnr
synth pnr:
	@echo "make $@: not set up yet" >&2
	@exit 1
