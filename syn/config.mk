# UNIT and UNIT_NETLIST are given by the make call, one unit per work folder
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = ihp-sg13g2

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))ery.sdc

# corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
# The hold buffers that the self-test unit needs at its outputs fall on its longest
# paths, which the repair left with no setup slack and routing then took past the
# clock, so its repair keeps 0.5 ns of setup slack in hand.
ifeq ($(UNIT),ery_selftest)
export SETUP_SLACK_MARGIN = 0.5
else
export SETUP_SLACK_MARGIN = 0.0
endif

# SRAM macros that the unit's netlist instantiates
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
UNIT_MACROS := $(sort $(shell grep -ohE '^ *RM_IHPSG13_[0-9A-Za-z_]+' $(UNIT_NETLIST)))
export ADDITIONAL_LEFS += $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS += $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS += $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# floorplan
export CORE_MARGIN = 20
ifeq ($(UNIT),ery_dup_cmp)
# The comparator alone would give a core under the 100 um that the power ring needs,
# so its die is fixed, with an edge long enough for the 795 pins of both compared copies.
export DIE_AREA = 0 0 200 200
export CORE_AREA = 20 20 180 180
export PLACE_DENSITY ?= 0.65
else ifeq ($(UNIT_MACROS),)
# The hold buffers at the outputs of the sweep unit add 40% to its cells.
ifeq ($(UNIT),ery_sweep)
export CORE_UTILIZATION ?= 30
else
export CORE_UTILIZATION ?= 45
endif
export PLACE_DENSITY ?= 0.65
else
# The twelve macros of the register file leave narrow channels along the core edge,
# which global routing overfilled at 30%, and again at a density of 0.60 once its
# outputs had their hold buffers.
ifeq ($(UNIT),ery_regfile)
export CORE_UTILIZATION ?= 22
export PLACE_DENSITY ?= 0.50
else
export CORE_UTILIZATION ?= 30
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 20 20
endif

export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl
export USE_FILL = 1
export TNS_END_PERCENT = 100

# Nearly every output of the sweep unit needs a hold buffer of about 1 ns at the fast
# corner, more buffers than the stock repair inserts into so small a unit, so its
# hold is repaired once more after the clock tree with no such cap. The diagnostic
# port reaches the same cap and misses hold by 0.03 ns without it.
ifneq ($(filter $(UNIT),ery_sweep ery_diag_port),)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))cts_hold.tcl
endif

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))unit_report.tcl
