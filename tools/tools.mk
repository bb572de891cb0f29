# Tool commands, included by the Makefile

SIM              := poppy sim
SIM_VERILATE     := poppy verilate
SIM_SEED          = --seed $(1)
SIM_RANDOM_STATE  = --two-state=random:$(1) $(foreach m,$(2),--two-state-module $(m))

SYNTH            := gatesyn
SYNTH_ELAB        = gatesyn lint --top $(1) --rules chip --no-latches --check-all --threads 4

EQUIV            := eqcheck
ROUTER           := laypnr

TOOLS_NEEDED     := poppy gatesyn verilator slang
SIM_BUILD        := $(SIM) --lint-only
