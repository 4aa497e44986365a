# ==============================================================================
# config.mk
# Layout settings of one unit on IHP SG13G2
# ==============================================================================

# design
PNR_SETTINGS                := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM              = ihp-sg13g2
export DESIGN_NAME           = $(PNR_UNIT)
export DESIGN_NICKNAME       = $(PNR_UNIT)
export SDC_FILE              = $(PNR_SETTINGS)/mrn_unit.sdc

# corners
export CORNERS               = slow fast

# SRAM macros named in the netlist
SRAM_DIR                     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS                 := $(sort $(shell grep -ohE 'RM_IHPSG13_[12]P_[0-9]+x[0-9]+_c[0-9]_bm_bist' \
                                 $(SYNTH_NETLIST_FILES)))

export ADDITIONAL_LEFS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS        = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS   = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# floorplan
export CORE_UTILIZATION     ?= 45
export PLACE_DENSITY        ?= 0.60
export MACRO_PLACE_HALO      = 20 20
export PDN_TCL               = $(PNR_SETTINGS)/pdn.tcl

# timing repair
export HOLD_SLACK_MARGIN     = 0.2
export TNS_END_PERCENT       = 100

# hooks
export PRE_CTS_TCL           = $(PNR_SETTINGS)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS)/final_report.tcl
