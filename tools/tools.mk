# Tool commands, included by the Makefile

SIM              := poppy sim
SIM_VERILATE     := poppy verilate
SIM_SEED          = --seed $(1)
SIM_RANDOM_STATE  = --two-state=random:$(1) $(foreach m,$(2),--two-state-module $(m))
# Cell models run without their delays and timing checks
SIM_NO_TIMING    := -nospecify

SYNTH            := gatesyn
SYNTH_ELAB        = gatesyn lint --top $(1) --rules chip --no-latches --check-all --threads 4

EQUIV            := eqcheck
# Proof of one netlist against the reference of its synthesis run: top,
# work folder, netlist, synthesis folder, Liberty files
EQUIV_RUN         = tools/equiv.sh $(1) $(2) $(3) $(4) '$(5)'
ROUTER           := laypnr

TOOLS_NEEDED     := poppy gatesyn verilator slang
SIM_BUILD        := $(SIM) --lint-only

# Synthesis of one top: top, report folder, file list, SDC, parameters,
# defines, Liberty files (macros last), technology LEF, cells not to use,
# largest array built from registers, folder of inner stages, modules kept
SYNTH_THREADS    ?= 4
SYNTH_RUN         = gatesyn tools/synth.tcl top=$(1) out=$(2) list=$(3) sdc=$(4) \
                    'params=$(5)' 'defines=$(6)' 'libs=$(7)' 'lef=$(8)' 'dont_use=$(9)' \
                    flop_bits=$(10) threads=$(SYNTH_THREADS) 'stages=$(11)' 'keep=$(12)'

# Whole-top setup slack in ps, signed, from the log of one synthesis run
SYNTH_WHOLE_SLACK = tools/synth_whole_slack.py $(1)

# Stock layout flow on the router, from a synthesized netlist
PNR_RUN           = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$$(command -v $(ROUTER))
