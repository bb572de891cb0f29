# Synthesis at the slow corner (make synth SYN_BUILD=small SYN_TOP=dwd_seq)

SYN_BUILD ?= large
SYN_TOP   ?= $(TOP)
SYN_DIR   ?= $(BUILD_DIR)/synth/$(SYN_BUILD)/$(SYN_TOP)$(if $(SYN_HIER),_hier)
SYN_SDC   ?= syn/dwd_top.sdc

# A unit synthesized alone takes the parameters of its first instance in the
# build's top, read from an elaboration of the top, so that its netlist,
# layout and proof are those of the unit the build contains. A module
# instanced with different values (the delay pairs' LANE) takes the first.
# The top itself takes the build's LANES and UNITS.
SYN_TOP_PARAMS    = -G LANES=$(LANES_$(SYN_BUILD)) -G UNITS=$(UNITS_$(SYN_BUILD))
SYN_INSTANCE_ARGS = --top $(TOP) --list $(RTL_LIST) $(SYN_TOP_PARAMS) $(addprefix -D ,$(SYN_DEFINES))
SYN_PARAMS_FILE   = $(SYN_DIR)/params.txt

# Words in SYN_OVERRIDE_<unit> replace the instance's values, only for a unit
# that is laid out at a reduced size on purpose. The apodization stepper
# repeats the same logic for every lane, unit and pair, and is built with
# fewer pairs to keep its layout under the 40,000 cells of the split rule
# (syn/README.rst).
SYN_OVERRIDE_dwd_apod_stepper ?= SLOTS=8 SLOT_W=3 LANES=4 UNITS=1

# Read when the synth recipe runs, after synth-params has written the file
SYN_PARAMS ?= $(file <$(SYN_PARAMS_FILE))

SYN_UNITS := dwd_seq dwd_regs dwd_ingest dwd_chmem dwd_apod dwd_window_bank \
             dwd_coef_table dwd_beam_unit dwd_iq_fir_table dwd_iq_demod dwd_dma dwd_axi_master \
             dwd_focus

# ASAP7 RVT cells at the slow corner, as the layout uses them
PLATFORM_DIR   ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR    := $(PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS  := $(addprefix $(SYN_LIB_DIR)/, \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS     := fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 \
                  fakeregfile_32x46
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(SYN_LIB_DIR)/$(m).lib)
SYN_TECH_LEF   := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SYN_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_DEFINES    := DWD_RAM_MACROS

# Flop FIFOs may pass 4,096 bits (the focus header queue holds 10,440), while
# every RAM goes to macros through its wrapper. Larger flop arrays are listed.
SYN_FLOP_BITS  := 16384

# Units kept whole in a hierarchical run of the top (SYN_HIER=1), each
# built once however many times it is placed
SYN_KEEP        = $(if $(SYN_HIER),$(filter-out $(SYN_TOP),$(SYN_UNITS)))

# Inner stages guide the equivalence proof (SYN_STAGES=1 keeps them)
SYN_STAGES_DIR  = $(if $(SYN_STAGES),$(SYN_DIR)/stages)

# The flat top is also judged by the estimate of the whole top, which must
# not be worse than the figure that the README states for the build (row
# "timing, whole block"). Units are judged by their module estimates alone.
SYN_README  ?= README.md
SYN_JUDGED   = $(if $(SYN_HIER),,$(filter $(TOP),$(SYN_TOP)))
SYN_JUDGE    = measured=$$($(call SYNTH_WHOLE_SLACK,$(SYN_DIR)/synth.log)); \
               python3 syn/whole_top_judge.py --readme $(SYN_README) --build $(SYN_BUILD) \
                 --top $(SYN_TOP) --params '$(subst -G ,,$(SYN_TOP_PARAMS))' \
                 --summary $(SYN_DIR)/summary.txt --measured "$$measured"

.PHONY: synth synth-params synth-units synth-table unit-params synth-judge
synth: synth-params
	@test -d "$(SYN_LIB_DIR)" || { echo "synth: no ASAP7 libraries in '$(SYN_LIB_DIR)'"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@echo "synth $(SYN_TOP) $(SYN_BUILD) $(SYN_PARAMS), log in $(SYN_DIR)/synth.log"
	@$(call SYNTH_RUN,$(SYN_TOP),$(SYN_DIR),$(RTL_LIST),$(SYN_SDC),$(SYN_PARAMS),$(SYN_DEFINES),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(SYN_TECH_LEF),$(SYN_DONT_USE),$(SYN_FLOP_BITS),$(SYN_STAGES_DIR),$(SYN_KEEP)) \
	  2> $(SYN_DIR)/synth.log || { grep -E '^(ERROR|Error)' $(SYN_DIR)/synth.log | head -20; exit 1; }
	@whole=$$($(call SYNTH_WHOLE_SLACK,$(SYN_DIR)/synth.log)) \
	  || { echo "synth $(SYN_TOP) $(SYN_BUILD): FAILED, no whole-top estimate read from $(SYN_DIR)/synth.log"; exit 1; }; \
	  echo "whole_slack_ps $$whole" >> $(SYN_DIR)/summary.txt; \
	  echo "synth $(SYN_TOP) $(SYN_BUILD): whole-top estimate $$whole ps"
	@$(if $(SYN_JUDGED),$(SYN_JUDGE))

# The whole-top judgement alone, on the run in SYN_DIR
synth-judge:
	@$(if $(SYN_JUDGED),$(SYN_JUDGE),echo "synth-judge: FAILED as only the flat $(TOP) is judged"; exit 1)

# Parameters of SYN_TOP in its build, for the synth recipe
synth-params:
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_PARAMS_FILE)
	@python3 syn/instance_params.py $(SYN_INSTANCE_ARGS) $(addprefix --set ,$(SYN_OVERRIDE_$(SYN_TOP))) \
	  $(SYN_TOP) > $(SYN_PARAMS_FILE).new \
	  || { rm -f $(SYN_PARAMS_FILE).new; echo "synth $(SYN_TOP) $(SYN_BUILD): FAILED, no parameters from its instance in $(TOP)"; exit 1; }
	@mv $(SYN_PARAMS_FILE).new $(SYN_PARAMS_FILE)

# Every unit synthesized and laid out alone, with its instance and parameters
unit-params:
	@python3 syn/instance_params.py $(SYN_INSTANCE_ARGS) --names $(sort $(TOP) $(SYN_UNITS) $(PNR_UNITS))

# Every unit top alone, keeping on past a failure
synth-units:
	@for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth SYN_TOP=$$unit SYN_BUILD=$(SYN_BUILD) || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units $(SYN_BUILD) failed:$$failed"; exit 1; fi

# Figures of every unit and the top, both builds
synth-table:
	python3 syn/synth_table.py $(BUILD_DIR)/synth --tops $(SYN_UNITS) $(TOP) $(TOP)_hier

# Layout of one synthesized unit to the final report, then its figures
PNR_BUILD  ?= small
PNR_TOP    ?= dwd_seq
PNR_LOGS    = $(PNR_DIR)/logs/asap7/$(PNR_NICK)/base
# The final report and routed netlist; the GDS merge is left out, because
# nothing here checks the GDS (PNR_STAGE=finish makes it)
PNR_STAGE  ?= $(PNR_LOGS)/6_report.log $(PNR_RESULTS)/6_final.v
PNR_CORES  ?= 4
# Core utilization where pins do not ask for a larger die. Units that are
# mostly macros are packed tighter: at 40 % the channel memory's die is
# 529 um wide. While unit inputs were timed from the ideal clock, hold
# buffers for the tree's latency then cost its input paths 130 ps of setup
# at the slow corner.
PNR_MACRO_UNITS := dwd_chmem
PNR_UTIL_MAX ?= $(if $(filter $(PNR_TOP),$(PNR_MACRO_UNITS)),60,40)
# Clock skew limit in ps, where the tree would otherwise clock macros early
# on purpose. In the DMA it clocked the registers up to 340 ps after the
# macros, which every path from a register to an output port paid for
# (-465 ps at m_rq_valid after the clock tree; with the limit the unit met
# setup after global route). Outputs were then timed against the ideal
# clock. They now count from a register of the unit, and the limit is kept
# without a layout of the DMA that shows it can go.
PNR_SKEW_UNITS := dwd_dma
PNR_MAX_SKEW ?= $(if $(filter $(PNR_TOP),$(PNR_SKEW_UNITS)),40)
# The flow's own two clock tree options are kept beside the limit
PNR_SKEW_LIMIT = 'CTS_ARGS=-sink_clustering_enable -repair_clock_nets -max_skew $(1)'
PNR_SYN    := $(abspath $(BUILD_DIR)/synth/$(PNR_BUILD)/$(PNR_TOP))
PNR_DIR    := $(abspath $(BUILD_DIR)/pnr/$(PNR_BUILD)/$(PNR_TOP))
PNR_NICK   := $(PNR_TOP)_$(PNR_BUILD)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_NICK)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(PNR_NICK)/base

.PHONY: pnr pnr-only pnr-report equiv
pnr:
	$(MAKE) --no-print-directory synth SYN_TOP=$(PNR_TOP) SYN_BUILD=$(PNR_BUILD) SYN_STAGES=1
	rm -rf $(PNR_DIR)
	$(MAKE) --no-print-directory pnr-only
	@status=0; \
	  $(MAKE) --no-print-directory pnr-report || status=1; \
	  $(MAKE) --no-print-directory equiv || status=1; \
	  exit $$status

# The synthesized netlist stands in for the flow's own synthesis. On a
# second run in the same folder its copies are named as done, to keep the
# flow from redoing every stage.
pnr-only:
	@mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && $(PNR_RUN) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_DIR) \
	  NUM_CORES=$(PNR_CORES) PNR_TOP=$(PNR_TOP) PNR_BUILD=$(PNR_BUILD) \
	  PNR_UTIL=$$(python3 $(abspath syn/utilization.py) $(PNR_SYN)/netlist.v $(PNR_SYN)/summary.txt --top $(PNR_TOP) --usual $(PNR_UTIL_MAX)) \
	  PNR_NETLIST=$(PNR_SYN)/netlist.v PNR_SDC=$(abspath $(SYN_SDC)) \
	  'PNR_MACROS=$(SYN_MACROS)' $(if $(PNR_MAX_SKEW),$(call PNR_SKEW_LIMIT,$(PNR_MAX_SKEW))) $(addprefix -o ,$(wildcard $(PNR_RESULTS)/1_2_yosys.v $(PNR_RESULTS)/1_2_yosys.sdc)) \
	  $(PNR_STAGE) > $(PNR_DIR)/pnr.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/pnr.log; exit 1; }

pnr-report:
	python3 syn/layout_report.py --name $(PNR_NICK) $(PNR_REPORTS)

# The routed netlist against the RTL that was synthesized
equiv:
	@$(call EQUIV_RUN,$(PNR_TOP),$(PNR_DIR)/equiv,$(PNR_RESULTS)/6_final.v,$(PNR_SYN),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS))

# Gate-level tests
-include dv/gate/gate.mk

# Every unit of one build through layout and proof, keeping on past a
# failure, then the figures of each. Units past 40,000 cells are taken as
# their submodules, except the four that syn/README.rst names. The largest come first, so that a
# parallel run starts the long layouts early.
PNR_UNITS ?= dwd_dma dwd_apod_tables dwd_focus_eval dwd_iq_demod dwd_seq dwd_chmem \
             dwd_near_store dwd_apod_stepper dwd_ingest dwd_apod_beam_sets dwd_apod_pair \
             dwd_coef_table dwd_tile_acc dwd_span_scheduler dwd_focus_convert \
             dwd_lane dwd_apod_beam dwd_window_lane dwd_block_planner dwd_delay_pair dwd_regs \
             dwd_iq_fir_table dwd_axi_master dwd_window_prep dwd_lane_sum dwd_drain_weight

.PHONY: pnr-units pnr-table
# PNR_JOBS units run side by side, each on PNR_CORES cores
PNR_JOBS ?= 1
pnr-units:
	@mkdir -p $(BUILD_DIR)/pnr-units
	@rm -f $(BUILD_DIR)/pnr-units/*.failed
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS))
	@failed=$$(cd $(BUILD_DIR)/pnr-units && ls *.failed 2>/dev/null | sed 's/\.failed$$//' | tr '\n' ' '); \
	if [ -n "$$failed" ]; then echo "pnr-units $(PNR_BUILD) failed: $$failed"; exit 1; fi

# The layout flow's own make is neither parallel-safe nor meant to keep going
pnr-unit-%:
	@$(MAKE) --no-print-directory -j1 --no-keep-going pnr PNR_TOP=$* PNR_BUILD=$(PNR_BUILD) > $(BUILD_DIR)/pnr-$(PNR_BUILD)-$*.log 2>&1 \
	  || touch $(BUILD_DIR)/pnr-units/$*.failed
	@echo "== $*"; tail -n 8 $(BUILD_DIR)/pnr-$(PNR_BUILD)-$*.log

pnr-table:
	@for unit in $(PNR_UNITS); do \
	  python3 syn/layout_report.py --name $${unit}_$(PNR_BUILD) \
	    $(abspath $(BUILD_DIR))/pnr/$(PNR_BUILD)/$$unit/reports/asap7/$${unit}_$(PNR_BUILD)/base || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-table $(PNR_BUILD) failed:$$failed"; exit 1; fi
