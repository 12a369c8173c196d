# Units that are laid out one by one, each behind its wrapper in wrappers/
PNR_UNITS := err_mon fb_seq regs dip_detect bin_assign dma sweep_seq track deriv_filter \
  normalizer readout demod tone_gen top_glue circle_fit

# Units with a lane count of their own
LANE_UNITS := regs tone_gen demod sweep_seq

# Units that hold SRAM macros
MACRO_UNITS := fb_seq sweep_seq normalizer deriv_filter readout circle_fit

build_name = $(if $(filter 1,$(1)),small,large)
build_slots = $(if $(filter 1,$(1)),8,16)
build_lanes = $(if $(filter 1,$(1)),2,4)

# Slot counts of units that do not reach a routed layout in about an hour at
# full size, as UNIT_SLOTS_<build>_<unit>. Empty for now.

# $(call unit_slots,UNIT,SMALL_BUILD): the slot count a layout takes
unit_slots = $(or $(UNIT_SLOTS_$(call build_name,$(2))_$(1)),$(call build_slots,$(2)))

# $(call unit_parameters,UNIT,SMALL_BUILD,SLOTS): wrapper parameters as NAME=VALUE
unit_parameters = NUM_SLOTS=$(3) $(if $(filter $(1),$(LANE_UNITS)),LANES=$(call build_lanes,$(2)))
