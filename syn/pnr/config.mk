# =============================================================================
# config.mk : layout settings of one beamformer unit
# =============================================================================

SETTINGS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# =============================================================================
# Unit
# =============================================================================

# The unit, its parameters, netlist and core size come from the make command
ALB_UNIT     ?= alb_tx_gen
ALB_RINGS    ?= 8
ALB_SPC      ?= 4
ALB_NETLIST  ?=
ALB_CORE     ?= 100
ALB_MACROS   ?=

export DESIGN_NAME        = $(ALB_UNIT)
export DESIGN_NICKNAME    = $(ALB_UNIT)
export FLOW_VARIANT       = r$(ALB_RINGS)s$(ALB_SPC)
export PLATFORM           = ihp-sg13g2

export SYNTH_NETLIST_FILES = $(ALB_NETLIST)
export SDC_FILE            = $(SETTINGS_DIR)/../alb.sdc

# The reset port is timed from the first layout step on
export ALB_TIME_RESET = 1

# =============================================================================
# Corners
# =============================================================================

export CORNERS = slow fast

SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export ADDITIONAL_LEFS      = $(foreach m,$(ALB_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(ALB_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(ALB_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(ALB_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(ALB_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# Netlist of the layout check, from the kit's own cell and macro netlists
CELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

export CDL_FILE = $(CELL_DIR)/cdl/sg13g2_stdcell.cdl $(foreach m,$(ALB_MACROS),$(SRAM_DIR)/cdl/$(m).cdl)

# =============================================================================
# Floorplan
# =============================================================================

# The core sits 20 um inside the die to leave room for the power ring
CORE_LOW  := 20
CORE_HIGH := $(shell echo $$(( 20 + $(ALB_CORE) )))
DIE_HIGH  := $(shell echo $$(( 40 + $(ALB_CORE) )))

export DIE_AREA  = 0 0 $(DIE_HIGH) $(DIE_HIGH)
export CORE_AREA = $(CORE_LOW) $(CORE_LOW) $(CORE_HIGH) $(CORE_HIGH)

export PDN_TCL          = $(SETTINGS_DIR)/pdn.tcl
export MACRO_PLACE_HALO = 20 20
export PLACE_DENSITY    = 0.60

# Pins go on two layers each way, because the coefficient ports of the FIR
# bank and the register file need more places than one layer gives
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4

# =============================================================================
# Timing repair and reports
# =============================================================================

export HOLD_SLACK_MARGIN     = 0.2
export POST_CTS_TCL          = $(SETTINGS_DIR)/cts_hold.tcl
export POST_FINAL_REPORT_TCL = $(SETTINGS_DIR)/signoff.tcl
