# Layout of one synthesized top on ASAP7 (stock flow variables only)

export PLATFORM          = asap7
export DESIGN_NAME       = $(PNR_TOP)
export DESIGN_NICKNAME   = $(PNR_TOP)_$(PNR_BUILD)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES     = $(PNR_NETLIST)
export SDC_FILE          = $(PNR_SDC)

# 40 % unless the unit's pins need a longer edge (syn/utilization.py)
PNR_UTIL ?= 40
export CORE_UTILIZATION  = $(PNR_UTIL)
export PLACE_DENSITY     = 0.55

# Both corners, with the memory macros. The DMA's staging banks are the
# 256 x 256 one-port macro.
LAYOUT_MACROS            = $(sort $(PNR_MACROS) fakeram7_256x256)
export ADDITIONAL_LEFS   = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS   = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# The DMA's staging macros (32 large, 16 small) are placed by a script,
# because the macro placer packed the earlier register-file macros 2 um apart
# with pin edges facing other macros
ifeq ($(PNR_TOP),dwd_dma)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))dma_macros.tcl
endif

# Figures for syn/layout_report.py
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))layout_summary.tcl
