# PNR_TOP, PNR_NAME, PNR_NETLIST and WORK_HOME come from the make target.
PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_NAME)
export PLATFORM        = ihp-sg13g2

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(abspath $(PNR_HOME)/../asg.sdc)

# SRAM MACROS
# Only the macros that the netlist instantiates are read.
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ohE '\<RM_IHPSG13_[0-9A-Za-z_]+' $(PNR_NETLIST)))

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# CORNERS
export CORNERS = slow fast

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL           = $(PNR_HOME)/pdn.tcl

# The reset input reaches thousands of registers through unbuffered logic until
# repair_design buffers it, so it is left out of timing before that step.
export PRE_FLOORPLAN_TCL     = $(PNR_HOME)/reset_untimed.tcl
export POST_FLOORPLAN_TCL    = $(PNR_HOME)/reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL  = $(PNR_HOME)/reset_untimed.tcl
export POST_GLOBAL_PLACE_TCL = $(PNR_HOME)/reset_timed.tcl

# SIGN-OFF
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff.tcl

# REPAIR
# The flow repairs hold for the last time on global-route parasitics, and the
# routed wires took up to 0.28 ns of hold slack from a line macro data pin, so
# the margin is set above that.
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 0.4

# The whole filter at width 1024 missed setup at the slow corner without a
# margin (-0.240 ns from par_width into the labeller's front list), so this one
# run repairs setup with 0.2 ns in hand.
PNR_SETUP_MARGIN_RUNS = asg_spk_1024_s4
ifneq ($(filter $(PNR_NAME),$(PNR_SETUP_MARGIN_RUNS)),)
export SETUP_SLACK_MARGIN = 0.2
endif

# FINISH
# Fill cells alone, because the decap cells break rule M1.b.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
