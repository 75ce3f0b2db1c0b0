# OpenROAD-flow-scripts set-up for one design unit of Doric-DCLS on IHP SG13G2.
# DESIGN_NAME, SYNTH_NETLIST_FILES and DOR_BUILD come from the make call.

DOR_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)
DOR_BUILD   ?= large

export PLATFORM      = ihp-sg13g2
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(DOR_SYN_DIR)/dor_dcls_top.sdc

# SRAM macros of the TCMs
DOR_SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
DOR_SRAM_MACROS = RM_IHPSG13_1P_8192x32_c4 RM_IHPSG13_1P_4096x8_c3_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(DOR_SRAM_MACROS),$(DOR_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(DOR_SRAM_MACROS),$(DOR_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(DOR_SRAM_MACROS),$(DOR_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(DOR_SRAM_MACROS),$(DOR_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(DOR_SRAM_MACROS),$(DOR_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)

# Setup at the slow corner, hold at the fast one
export CORNERS = slow fast

export PDN_TCL           = $(DOR_SYN_DIR)/orfs/pdn.tcl
export TAPCELL_TCL       = $(DOR_SYN_DIR)/orfs/tapcell.tcl
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# Decap cells break rule M1.b next to the macros, so fill with filler cells only
export USE_FILL   = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

export PLACE_DENSITY    ?= 0.60
export CORE_UTILIZATION ?= 40

# The TCM is mostly macro: a fixed floorplan with room for the macros and their halos
ifeq ($(DESIGN_NAME),dor_tcm)
  ifeq ($(DOR_BUILD),large)
    export DIE_AREA  = 0 0 2600 1500
    export CORE_AREA = 30 30 2570 1470
  else
    export DIE_AREA  = 0 0 2100 900
    export CORE_AREA = 30 30 2070 870
  endif
  export MACRO_PLACE_HALO = 20 20
  export PLACE_DENSITY    = 0.30
  unexport CORE_UTILIZATION
endif

# Without its comparator the small build's lockstep is little more than its 2,272 ports, which
# need a longer die edge than its cells would give
ifeq ($(DESIGN_NAME)-$(DOR_BUILD),dor_lockstep-small)
  export DIE_AREA  = 0 0 600 600
  export CORE_AREA = 30 30 570 570
  unexport CORE_UTILIZATION
endif
