SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

include $(SYN_DIR)/units.mk

# Build: 0 for the large build, 1 for the small one
SMALL_BUILD ?= 0

# Unit: empty for the whole design, else one of PNR_UNITS, laid out behind its
# wrapper with SLOTS slots (by default those of the build)
UNIT ?=
SLOTS ?= $(call unit_slots,$(UNIT),$(SMALL_BUILD))
SLOTS := $(SLOTS)

export PLATFORM = ihp-sg13g2
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# DESIGN
RTL_FILES := $(addprefix $(RTL_DIR)/,$(shell grep -v '^\s*$$' $(RTL_DIR)/lr_vna.f))
ifeq ($(UNIT),)
export DESIGN_NAME = lr_vna_top
export DESIGN_NICKNAME = lr_vna_$(call build_name,$(SMALL_BUILD))
export VERILOG_FILES = $(RTL_FILES)
export VERILOG_TOP_PARAMS = SMALL_BUILD $(SMALL_BUILD)
else
export DESIGN_NAME = lr_$(UNIT)_wrap
export DESIGN_NICKNAME = $(UNIT)_$(call build_name,$(SMALL_BUILD))_$(SLOTS)
export VERILOG_FILES = $(RTL_FILES) $(SYN_DIR)/wrappers/lr_$(UNIT)_wrap.sv
export VERILOG_TOP_PARAMS = $(subst =, ,$(call unit_parameters,$(UNIT),$(SMALL_BUILD),$(SLOTS)))
endif

# SRAM MACROS
# The same macros as the simulation models in rtl/lr_macros.f
MACROS := $(basename $(notdir $(shell cat $(RTL_DIR)/lr_macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)

# CORNERS AND TIMING
export CORNERS = slow fast

# The hold repair meets the receivers' 0.3 ns hold time at the outputs with
# delay cells that add over 1 ns at the slow corner. On the readout engine's
# registered tone outputs, the normalizer's fork data and the DMA engine's
# ring state that left the setup budget short by up to 0.04 ns, so these
# three repair hold to 0.1 ns.
ifneq ($(filter $(UNIT),readout normalizer dma),)
export HOLD_SLACK_MARGIN = 0.1
else
export HOLD_SLACK_MARGIN = 0.2
endif

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.6
export MACRO_PLACE_HALO = 20 20

# The single-port macros are 784 um wide, wider than the square core of a unit
# with one or two of them
ifneq ($(filter $(UNIT),$(MACRO_UNITS)),)
export CORE_ASPECT_RATIO = 0.5
endif
export PDN_TCL = $(SYN_DIR)/pdn.tcl

# The wrappers have thousands of ports, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Decap cells break rule M1.b, so only fill cells fill the rows
export USE_FILL = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# REPORTS
# Worst slack of each corner and the routing state, read by check_layout.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff_report.tcl
