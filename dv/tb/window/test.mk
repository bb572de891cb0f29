# Window bank testbench: random events, utilization at the cost limit, overrun
# with drop, drops whose work the generators withdraw, utilization with the
# channel memory's refill timing, runs of short blocks, and drops whose tag
# the next event takes again at once, on both builds with a random register
# start state

RTL_DIR     ?= rtl
WINDOW_TB   := dv/tb/window
WINDOW_RTL   = $(addprefix $(RTL_DIR)/,dwd_window_prep.v dwd_window_lane.v dwd_window_header.v dwd_window_bank.v)
WINDOW_SIM   = $(SIM) -I$(RTL_DIR)/include $(WINDOW_RTL) dv/checkers/dwd_window_bank_checker.sv dv/checkers/dwd_perf_monitor.sv \
  $(WINDOW_TB)/tb_window_bank.sv --top tb_window_bank -GLANES=$(LANES_$(1)) \
  -GUNITS=$(UNITS_$(1)) -GSCENARIO=$(2) $(call SIM_SEED,$(3)) \
  $(call SIM_RANDOM_STATE,$(3),dwd_window_bank dwd_window_header dwd_window_lane dwd_window_prep)

WINDOW_SCENARIO_random      := 0
WINDOW_SCENARIO_utilization := 1
WINDOW_SCENARIO_overrun     := 2
WINDOW_SCENARIO_withdraw    := 3
WINDOW_SCENARIO_refill      := 4
WINDOW_SCENARIO_short       := 5
WINDOW_SCENARIO_reuse       := 6

# The withdraw scenario again at a seed whose large run drops a block in the
# cycle it starts, with no block behind it, so its id goes back to the window
# that has just become the active one
WINDOW_SCENARIO_dropstart   := 3
WINDOW_SEED_dropstart       := 16

UNIT_TESTS += $(foreach s,random utilization overrun withdraw refill short dropstart reuse,$(foreach b,$(BUILDS),window_$(s)_$(b)))

run-window_%:
	$(call run_test,window_$*,$(call WINDOW_SIM,$(lastword $(subst _, ,$*)),$(WINDOW_SCENARIO_$(firstword $(subst _, ,$*))),$(or $(WINDOW_SEED_$(firstword $(subst _, ,$*))),$(SEED))))

# Direct run with a non-zero exit on the first failing build, scenario or seed
WINDOW_SEEDS ?= 1 2 3
window:
	@set -e; $(foreach b,$(BUILDS),$(foreach c,0 1 2 3 4 5 6,$(foreach s,$(WINDOW_SEEDS), \
	  echo "window $(b) scenario $(c) seed $(s)"; $(call WINDOW_SIM,$(b),$(c),$(s)) > /dev/null;)))
