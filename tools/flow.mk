# Elaboration lint by gatesyn on the synthesis view of each build
ELAB_OPTIONS := --rules chip --no-latches

elab-%: $(RTL_LIST)
	gatesyn lint --top $(TOP) -G SMALL_BUILD=$* $(ELAB_OPTIONS) -F $(RTL_LIST)

.PHONY: synth pnr
synth pnr:
	@echo "make $@: not set up yet" >&2
	@exit 1
