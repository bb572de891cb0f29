# Gate-level tests of the synthesized small top (outside CI). Run
# `make synth SYN_TOP=dwd_top SYN_BUILD=small` first.

GATE_BUILD    ?= small
GATE_CASE     ?= top_plane_rf
GATE_DIR      := $(BUILD_DIR)/gate/$(GATE_BUILD)
GATE_NETLIST  ?= $(BUILD_DIR)/synth/$(GATE_BUILD)/dwd_top/netlist.v
GATE_CELLS    ?= $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATE_MACROS   := $(wildcard dv/gate/macros/*.v)

.PHONY: gate gate-reset gate-top
gate: gate-reset gate-top

gate-check-netlist:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth SYN_TOP=dwd_top SYN_BUILD=$(GATE_BUILD)"; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "gate: no cell models in $(PLATFORM_DIR)/verilog/stdcell"; exit 1; }

# From unknown state through reset, four-state
gate-reset: gate-check-netlist
	$(call run_test,gate_reset_$(GATE_BUILD),$(SIM) $(SIM_NO_TIMING) $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST) \
	  dv/gate/tb_gate_reset.sv --top tb_gate_reset -GLARGE=$(if $(filter large,$(GATE_BUILD)),1,0))
	@test -f $(BUILD_DIR)/results/gate_reset_$(GATE_BUILD).pass

# One top-level case of the harness against the reference model
$(GATE_DIR)/Vdwd_top: $(GATE_NETLIST) $(GATE_MACROS) $(DV_TOP_SOURCES) $(DV_TOP_HEADERS)
	@mkdir -p $(GATE_DIR)
	$(SIM_VERILATE) --cc --exe --build -j 3 --top-module dwd_top $(GATE_CELLS) $(GATE_MACROS) \
	  $(abspath $(GATE_NETLIST)) --x-assign unique --x-initial unique -Wno-fatal \
	  -CFLAGS "-std=c++17 -O1 -I$(abspath dv/model) -I$(abspath dv/harness) \
	  -DDWD_LANES=$(LANES_$(GATE_BUILD)) -DDWD_UNITS=$(UNITS_$(GATE_BUILD))" \
	  --Mdir $(GATE_DIR) -o Vdwd_top $(DV_TOP_SOURCES) > $(GATE_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/build.log; exit 1; }

gate-top: gate-check-netlist $(GATE_DIR)/Vdwd_top
	$(call run_test,gate_$(GATE_CASE)_$(GATE_BUILD),cd $(GATE_DIR) && ./Vdwd_top --case $(abspath dv/tests/cases/$(GATE_CASE).case))
	@test -f $(BUILD_DIR)/results/gate_$(GATE_CASE)_$(GATE_BUILD).pass
