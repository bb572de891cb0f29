# Dwight-DAS build and test targets

include tools/tools.mk

BUILD_DIR   ?= build
RTL_DIR     ?= rtl
BUILDS      := large small
LANES_large := 16
UNITS_large := 8
LANES_small := 8
UNITS_small := 4
TOP         := dwd_top
RTL_LIST    := rtl/dwd.f
SEED        ?= 1
# A failing checker can report every cycle, so logs are cut here
LOG_LIMIT   ?= 20000000

.PHONY: all lint elab test test-unit test-top coverage formal mutants synth pnr clean
all: lint elab test

# Lint on both builds
lint: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint-verilator-%:
	verilator --lint-only -Wall -Irtl/include lint/verilator.vlt -F $(RTL_LIST) \
	  --top-module $(TOP) -GLANES=$(LANES_$*) -GUNITS=$(UNITS_$*)

lint-slang-%:
	slang -q --top $(TOP) -Irtl/include -F $(RTL_LIST) -GLANES=$(LANES_$*) -GUNITS=$(UNITS_$*)

# Elaboration by synthesis: latches, loops, undriven and multiply driven nets
elab: $(foreach b,$(BUILDS),elab-$(b))

elab-%:
	$(call SYNTH_ELAB,$(TOP)) -Irtl/include -F $(RTL_LIST) -GLANES=$(LANES_$*) -GUNITS=$(UNITS_$*)

# Tests. A test target runs its command through run_test, which leaves a
# pass or fail mark for the summary and keeps the log.
define run_test
	@mkdir -p $(BUILD_DIR)/results $(BUILD_DIR)/logs
	@rm -f $(BUILD_DIR)/results/$(1).pass $(BUILD_DIR)/results/$(1).fail $(BUILD_DIR)/logs/$(1).rc
	@echo "test $(1)"
	@{ ( $(2) ) 2>&1; echo $$? > $(BUILD_DIR)/logs/$(1).rc; } | head -c $(LOG_LIMIT) > $(BUILD_DIR)/logs/$(1).log; \
	  if [ "$$(cat $(BUILD_DIR)/logs/$(1).rc 2>/dev/null)" = 0 ]; then touch $(BUILD_DIR)/results/$(1).pass; \
	  else tail -n 40 $(BUILD_DIR)/logs/$(1).log; touch $(BUILD_DIR)/results/$(1).fail; fi
endef

UNIT_TESTS :=
TOP_TESTS  :=
-include dv/tb/*/test.mk
-include dv/harness/test.mk
include dv/mutants/mutants.mk

# make test runs every top-level case of the small build on its coverage
# build, with every checker bound, so it also checks coverage. The large
# build's cases run on the simulator's own builds: rated cases with the
# utilization monitor, cases with a drop_landing key with the drop monitor, the
# cases of DV_TOP_CHECKED_large with every checker, and the others bare,
# because its coverage build runs about fifteen times as slow (make coverage runs
# both builds on their coverage builds). Builds, runs and unit tests share one
# make call, so that no job slot waits for the slowest job of a stage. Make
# walks the prerequisites in order and starts each one it can as slots free.
# Runs whose build is still compiling are passed over until a later pass, so
# the unit tests fill the slots beside the compiles, and the top-level runs
# follow longest first.
CI_COV_BUILDS := small
CI_LARGE_RUNS  = $(filter $(addsuffix _large,$(DV_TOP_CHECKED_large)),$(CI_LARGE_ALL)) \
                 $(filter-out $(addsuffix _large,$(DV_TOP_CHECKED_large)),$(CI_LARGE_ALL))
CI_LARGE_ALL   = $(filter %_large,$(DV_TOP_TESTS) $(filter $(RATE_CI_TESTS),$(RATE_TESTS)))

.PHONY: test-runs
test-runs: $(COV_BINARIES) $(addprefix cov-,$(COV_ORDER)) $(addprefix run-,$(CI_LARGE_RUNS)) \
  $(addprefix run-,$(UNIT_TESTS)) run-model_selftest

test:
	-@$(MAKE) -k --no-print-directory COV_BUILDS="$(CI_COV_BUILDS)" test-runs
	-@$(MAKE) --no-print-directory COV_BUILDS="$(CI_COV_BUILDS)" coverage-merge
	-@$(MAKE) -k --no-print-directory COV_BUILDS="$(CI_COV_BUILDS)" $(addprefix run-,$(COVERAGE_TESTS))
	python3 dv/scripts/summarize.py $(BUILD_DIR)/results dv/tests/known_failures.txt $(UNIT_TESTS) $(TOP_TESTS) \
	  $(COVERAGE_TESTS)

test-unit:
	-@$(MAKE) -k --no-print-directory $(addprefix run-,$(UNIT_TESTS))

test-top: coverage-top
	-@$(MAKE) -k --no-print-directory run-model_selftest

clean:
	rm -rf $(BUILD_DIR)

# Tools the targets need must be present, or the run fails
tools-check:
	@for t in $(TOOLS_NEEDED); do command -v $$t >/dev/null 2>&1 || { echo "missing $$t"; exit 1; }; done
include syn/synth.mk
-include dv/formal/formal.mk
