# Layout of one Mindelo-GNSS unit on SG13G2; UNIT names it (ctl, fe, ...)

PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
REPO_DIR := $(abspath $(PNR_DIR)/..)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = mgn_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SDC_FILE = $(REPO_DIR)/syn/mgn_top.sdc
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(DESIGN_NAME).v

# SRAM macros of each unit
MACROS_cgen := RM_IHPSG13_1P_8192x32_c4
MACROS_ctl := RM_IHPSG13_2P_512x32_c2_bm_bist
MACROS_det := RM_IHPSG13_1P_2048x64_c2_bm_bist
MACROS_fft := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_1P_512x32_c2_bm_bist RM_IHPSG13_1P_8192x32_c4 \
  RM_IHPSG13_2P_256x32_c2_bm_bist
MACROS_gpc := RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist
MACROS_icm := RM_IHPSG13_1P_1024x16_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist
MACROS_lpa := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_2P_64x32_c2
MACROS_pk :=
MACROS_snap := RM_IHPSG13_1P_8192x32_c4
MACROS_trk :=
MACROS_wipe := RM_IHPSG13_1P_2048x64_c2_bm_bist
export UNIT_MACROS = $(MACROS_$(UNIT))

export ADDITIONAL_LEFS = $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach m,$(UNIT_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# corners and margins
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# floorplan
# Units built mostly of SRAM need more room around the macros than the cell
# area suggests, so they start from a lower utilization.
CORE_UTILIZATION_snap := 25
CORE_UTILIZATION_cgen := 30
CORE_UTILIZATION_det := 30
CORE_UTILIZATION_fft := 35
CORE_UTILIZATION_wipe := 35
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(UNIT)),45)
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(REPO_DIR)/pnr/pdn.tcl

# Reset ports are left untimed until placement has buffered them.
export PRE_CTS_TCL = $(REPO_DIR)/pnr/reset_delays.tcl
export POST_FINAL_REPORT_TCL = $(REPO_DIR)/pnr/signoff.tcl

# Decap cells break the M1.b rule of the kit's DRC deck, so fill with fill
# cells alone.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
