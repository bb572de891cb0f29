# Synthesis at the slow corner (make synth SYN_BUILD=small SYN_TOP=dwd_seq)

SYN_BUILD ?= large
SYN_TOP   ?= $(TOP)
SYN_DIR   ?= $(BUILD_DIR)/synth/$(SYN_BUILD)/$(SYN_TOP)
SYN_SDC   ?= syn/dwd_top.sdc
SYN_PARAMS ?= $(if $(filter dwd_axi_master,$(SYN_TOP)),,LANES=$(LANES_$(SYN_BUILD)) UNITS=$(UNITS_$(SYN_BUILD)))
SYN_UNITS := dwd_seq dwd_regs dwd_ingest dwd_chmem dwd_focus dwd_apod dwd_window_bank \
             dwd_beam_unit dwd_iq_demod dwd_dma dwd_axi_master

# ASAP7 RVT cells at the slow corner, as the layout uses them
PLATFORM_DIR   ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR    := $(PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS  := $(addprefix $(SYN_LIB_DIR)/, \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS     := fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 \
                  fakeregfile_32x46
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(SYN_LIB_DIR)/$(m).lib)
SYN_TECH_LEF   := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SYN_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_DEFINES    := DWD_RAM_MACROS

# Flop FIFOs may pass 4,096 bits (the focus header queue holds 10,440), while
# every RAM goes to macros through its wrapper. Larger flop arrays are listed.
SYN_FLOP_BITS  := 16384

.PHONY: synth synth-units
synth:
	@test -d "$(SYN_LIB_DIR)" || { echo "synth: no ASAP7 libraries in '$(SYN_LIB_DIR)'"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@echo "synth $(SYN_TOP) $(SYN_BUILD), log in $(SYN_DIR)/synth.log"
	@$(call SYNTH_RUN,$(SYN_TOP),$(SYN_DIR),$(RTL_LIST),$(SYN_SDC),$(SYN_PARAMS),$(SYN_DEFINES),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(SYN_TECH_LEF),$(SYN_DONT_USE),$(SYN_FLOP_BITS)) \
	  2> $(SYN_DIR)/synth.log || { grep -E '^(ERROR|Error)' $(SYN_DIR)/synth.log | head -20; exit 1; }

# Every unit top alone, keeping on past a failure
synth-units:
	@for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth SYN_TOP=$$unit SYN_BUILD=$(SYN_BUILD) || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units $(SYN_BUILD) failed:$$failed"; exit 1; fi

# Layout of one synthesized top, to global route by default
PNR_BUILD  ?= small
PNR_TOP    ?= dwd_seq
PNR_STAGE  ?= grt
PNR_SYN    := $(abspath $(BUILD_DIR)/synth/$(PNR_BUILD)/$(PNR_TOP))
PNR_DIR    := $(abspath $(BUILD_DIR)/pnr/$(PNR_BUILD)/$(PNR_TOP))

.PHONY: pnr
pnr:
	$(MAKE) --no-print-directory synth SYN_TOP=$(PNR_TOP) SYN_BUILD=$(PNR_BUILD)
	@mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && $(PNR_RUN) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_DIR) \
	  NUM_CORES=$$(nproc) PNR_TOP=$(PNR_TOP) PNR_BUILD=$(PNR_BUILD) \
	  PNR_NETLIST=$(PNR_SYN)/netlist.v PNR_SDC=$(abspath $(SYN_SDC)) \
	  'PNR_MACROS=$(SYN_MACROS)' $(PNR_STAGE) > $(PNR_DIR)/pnr.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/pnr.log; exit 1; }
	@grep -h -i -E "overflow|violat|slack" $(PNR_DIR)/logs/asap7/$(PNR_TOP)_$(PNR_BUILD)/base/5_1_grt.log | tail -n 10
