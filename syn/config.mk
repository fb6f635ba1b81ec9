# Layout of kt_top or of one unit (PNR_UNIT) on IHP SG13G2, from the synthesized netlist

PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)
PNR_UNIT ?= kt_top
PNR_BUILD ?= $(PROJECT_DIR)/build/pnr/$(PNR_UNIT)

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_BUILD)/synth/$(PNR_UNIT).v
export SDC_FILE = $(PROJECT_DIR)/syn/kt_top.sdc

# SRAM macros the RAM wrappers can pick
SRAM_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_REF)/lib/$(macro)_typ_1p20V_25C.lib)

# corners
export CORNERS = slow fast
# The whole block lost 0.22 ns of hold after routing at a result FIFO macro input of kt_dma when
# its repair aimed at 0.2 ns, so it aims at 0.3 ns.
ifeq ($(PNR_UNIT),kt_top)
export HOLD_SLACK_MARGIN = 0.3
else
export HOLD_SLACK_MARGIN = 0.2
endif

# floorplan, macros and power
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PROJECT_DIR)/syn/pdn.tcl

# The reset net is a single unbuffered net until placement, so the floorplan's repair times
# data pins only and the clear pins are timed again from placement on.
export PRE_FLOORPLAN_TCL = $(PROJECT_DIR)/syn/floorplan_untime_clears.tcl
export POST_FLOORPLAN_TCL = $(PROJECT_DIR)/syn/floorplan_time_clears.tcl

# Fill cells only, because the decap cells break rule M1.b.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# slack of each corner and unrouted nets, for the pass check
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/final_report.tcl
