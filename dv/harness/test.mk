# Top-level testbench on the simulator: one binary per build and checker set,
# one run target per case and build. make test runs the large build's cases
# here and the small build's on the coverage build of dv/coverage/coverage.mk.

DV_TOP_DIR     := $(BUILD_DIR)/dv_top
# The short rated RTB cases run as rated cases too, with the utilization monitor
DV_RATE_CASES  := $(sort $(wildcard dv/tests/cases/top_rate_*.case dv/tests/cases/top_rtb_rate_short_*.case))
DV_TOP_CASES   := $(filter-out $(DV_RATE_CASES),$(sort $(wildcard dv/tests/cases/top_*.case)))
DV_TOP_SOURCES := $(abspath dv/harness/dwd_tb.cpp dv/harness/dwd_case.cpp dv/model/dwd_model.cpp \
                    dv/model/dwd_focus.cpp dv/model/dwd_apod.cpp)
DV_TOP_HEADERS := $(wildcard dv/harness/*.h dv/model/*.h)
DV_TOP_LIST    := $(RTL_DIR)/$(notdir $(RTL_LIST))
DV_TOP_RTL     := $(addprefix $(RTL_DIR)/,$(filter %.v %.sv,$(shell sed -e "s/\#.*//" $(DV_TOP_LIST) 2>/dev/null)))
DV_TOP_CHECKS  := $(addprefix dv/,$(filter %.sv,$(shell sed -e "s/\#.*//" dv/sim.f 2>/dev/null)))
DV_RATE_CHECKS := $(addprefix dv/,$(filter %.sv,$(shell sed -e "s/\#.*//" dv/sim_rate.f 2>/dev/null)))

# Cases name their builds with "builds = large" or "builds = small", both by default
DV_TOP_large := $(shell grep -L '^builds *= *small' $(DV_TOP_CASES) /dev/null 2>/dev/null | grep -v /dev/null)
DV_TOP_small := $(shell grep -L '^builds *= *large' $(DV_TOP_CASES) /dev/null 2>/dev/null | grep -v /dev/null)
DV_TOP_TESTS := $(foreach b,$(BUILDS),$(patsubst dv/tests/cases/%.case,%_$(b),$(DV_TOP_$(b))))

# Bound checkers make the simulator fall back to a far slower program (about
# 25 times on the large build), so the large build runs most cases without
# them and the small build runs every case with them. The large build's rated
# cases bind the utilization monitor alone, and its cases with a drop_landing
# key the drop monitor alone. The testbench refuses a drop_landing case on a
# build without that monitor.
DV_DROP_MONITOR   := dv/checkers/dwd_drop_monitor.sv
DV_TOP_BOUND_     = $(DV_TOP_CHECKS)
DV_TOP_BOUND_bare =
DV_TOP_BOUND_rate = $(DV_RATE_CHECKS)
DV_TOP_BOUND_drop = $(DV_DROP_MONITOR)
DV_DROP_DEFINE    = $(if $(filter $(DV_DROP_MONITOR),$(1)),-DDWD_DROP_MONITOR)
DV_TOP_FLAGS = --cc --exe --build -j 0 --top-module $(TOP) -I$(RTL_DIR)/include -F $(DV_TOP_LIST) \
  $(DV_TOP_BOUND_$(2)) \
  -GLANES=$(LANES_$(1)) -GUNITS=$(UNITS_$(1)) --assert --x-assign unique --x-initial unique -Wno-fatal \
  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/harness) -DDWD_LANES=$(LANES_$(1)) -DDWD_UNITS=$(UNITS_$(1)) \
  $(call DV_DROP_DEFINE,$(DV_TOP_BOUND_$(2)))"

TOP_TESTS += $(DV_TOP_TESTS) model_selftest

.PHONY: dv-top-large dv-top-small phantom-top
dv-top-large: $(DV_TOP_DIR)/large/Vdwd_top
dv-top-small: $(DV_TOP_DIR)/small/Vdwd_top

$(DV_TOP_DIR)/%/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(DV_TOP_LIST) dv/sim.f $(wildcard dv/checkers/*.sv)
	@mkdir -p $(DV_TOP_DIR)/$*
	$(SIM_VERILATE) $(call DV_TOP_FLAGS,$*) --Mdir $(DV_TOP_DIR)/$* -o Vdwd_top $(DV_TOP_SOURCES)

$(DV_TOP_DIR)/%-bare/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(DV_TOP_LIST)
	@mkdir -p $(DV_TOP_DIR)/$*-bare
	$(SIM_VERILATE) $(call DV_TOP_FLAGS,$*,bare) --Mdir $(DV_TOP_DIR)/$*-bare -o Vdwd_top $(DV_TOP_SOURCES)

$(DV_TOP_DIR)/%-drop/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(DV_TOP_LIST) $(DV_DROP_MONITOR)
	@mkdir -p $(DV_TOP_DIR)/$*-drop
	$(SIM_VERILATE) $(call DV_TOP_FLAGS,$*,drop) --Mdir $(DV_TOP_DIR)/$*-drop -o Vdwd_top $(DV_TOP_SOURCES)

$(DV_TOP_DIR)/%-rate/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(DV_TOP_LIST) dv/sim_rate.f $(DV_RATE_CHECKS)
	@mkdir -p $(DV_TOP_DIR)/$*-rate
	$(SIM_VERILATE) $(call DV_TOP_FLAGS,$*,rate) --Mdir $(DV_TOP_DIR)/$*-rate -o Vdwd_top $(DV_TOP_SOURCES)

$(DV_TOP_DIR)/model_selftest: $(wildcard dv/model/*.cpp) $(wildcard dv/model/*.h)
	@mkdir -p $(DV_TOP_DIR)
	$(CXX) -std=c++17 -O2 -Idv/model -o $@ $(wildcard dv/model/*.cpp)

run-model_selftest: $(DV_TOP_DIR)/model_selftest
	$(call run_test,model_selftest,$(DV_TOP_DIR)/model_selftest)

# Rated-point cases, by build
DV_RATE_large := $(shell grep -L '^builds *= *small' $(DV_RATE_CASES) /dev/null 2>/dev/null | grep -v /dev/null)
DV_RATE_small := $(shell grep -L '^builds *= *large' $(DV_RATE_CASES) /dev/null 2>/dev/null | grep -v /dev/null)

# Large-build cases that also run with every checker bound
DV_TOP_CHECKED_large := top_plane_rf top_abort top_reset_mid top_overrun top_apod_window_ramp \
                        top_apod_window_random top_reset_mid_one_cycle top_invalid_beams_first
DV_TOP_CHECKED_small  = $(patsubst dv/tests/cases/%.case,%,$(DV_TOP_small) $(DV_RATE_small))

# Large-build cases that state where their drops land
DV_TOP_DROP_large := $(patsubst dv/tests/cases/%.case,%,$(shell grep -l '^\(large\.\)\?drop_landing *=' \
                       $(DV_TOP_large) /dev/null 2>/dev/null))
DV_TOP_BINARY = $(DV_TOP_DIR)/$(2)$(if $(filter $(1),$(DV_TOP_CHECKED_$(2))),,$(if $(filter $(1),$(DV_TOP_DROP_$(2))),-drop,-bare))

define DV_TOP_RUN
run-$(1)_$(2): $(call DV_TOP_BINARY,$(1),$(2))/Vdwd_top
	$$(call run_test,$(1)_$(2),cd $(call DV_TOP_BINARY,$(1),$(2)) && $$(call DV_TIMED,./Vdwd_top --case $(abspath dv/tests/cases/$(1).case)))
endef
$(foreach b,$(BUILDS),$(foreach c,$(DV_TOP_$(b)),$(eval $(call DV_TOP_RUN,$(patsubst dv/tests/cases/%.case,%,$(c)),$(b)))))

# A timed command: the log ends with its wall time
DV_TIMED = t0=$$(date +%s) && cpu=$$(mktemp) && { $(1); rc=$$?; echo "wall time: $$(( $$(date +%s) - t0 )) s"; \
  times > $$cpu; echo "processor time: $$(tail -n 1 $$cpu)"; rm -f $$cpu; exit $$rc; }

# Rated cases always run with the utilization monitor: every checker on the
# small build, the monitor alone on the large build. A case that sets
# min_utilization fails unless every event that formed lines has a verdict.
DV_RATE_BINARY = $(DV_TOP_DIR)/$(2)$(if $(filter small,$(2)),,-rate)

define DV_RATE_RUN
run-$(1)_$(2): $(call DV_RATE_BINARY,$(1),$(2))/Vdwd_top
	$$(call run_test,$(1)_$(2),cd $(call DV_RATE_BINARY,$(1),$(2)) && $$(call DV_TIMED,python3 $(abspath dv/scripts/utilization.py) \
	  run --case $(abspath dv/tests/cases/$(1).case) -- ./Vdwd_top --case $(abspath dv/tests/cases/$(1).case)))
endef
$(foreach b,$(BUILDS),$(foreach c,$(DV_RATE_$(b)),$(eval $(call DV_RATE_RUN,$(patsubst dv/tests/cases/%.case,%,$(c)),$(b)))))

# Rated-point cases run long, so they have their own target. One short rated
# case per build, a short one of random line lengths on the small build and
# short versions of the dense-anchor scans and of the RTB frames also run in
# make test.
RATE_TESTS    := $(foreach b,$(BUILDS),$(patsubst dv/tests/cases/%.case,%_$(b),$(DV_RATE_$(b))))
RATE_CI_TESTS := top_rate_128x8_60_large top_rate_short_64x4_60_small_small \
                 top_rate_random_short_small_small \
                 top_rate_sector_short_64x16_60_large top_rate_sector_short_64x4_60_small_small \
                 top_rate_apex_short_128x8_60_large top_rate_apex_short_64x4_60_small_small \
                 top_rtb_rate_short_64x16_60_large top_rtb_rate_short_32x8_60_small_small \
                 top_rtb_rate_short_16x160_large top_rtb_rate_short_16x160_small \
                 top_rtb_rate_short_phased_64x16_60_large top_rtb_rate_short_phased_32x8_60_small_small \
                 top_rtb_rate_short_128x16_30_large top_rtb_rate_short_phased_64x8_30_small_small
TOP_TESTS     += $(filter $(RATE_CI_TESTS),$(RATE_TESTS))

.PHONY: test-rate
test-rate:
	-@$(MAKE) -k --no-print-directory $(addprefix run-,$(RATE_TESTS))
	python3 dv/scripts/utilization.py report $(addprefix $(BUILD_DIR)/logs/,$(addsuffix .log,$(RATE_TESTS)))
	python3 dv/scripts/utilization.py blocks $(addprefix $(BUILD_DIR)/logs/,$(addsuffix .log,$(RATE_TESTS)))
	python3 dv/scripts/summarize.py $(BUILD_DIR)/results dv/tests/known_failures.txt $(RATE_TESTS)

# Line-length sweep of the named rated points, outside make test. Each case is
# copied into the build folder with its count set to every length of the list.
RATE_SWEEP_POINTS  := top_rate_128x8_60 top_rate_64x16_60 top_rate_256x8_30 top_rate_64x4_60_small \
                      top_rate_32x8_60_small top_rate_16x16_60_small_rf
RATE_SWEEP_LENGTHS ?= 64 96 128 192 256 384 512 768
RATE_SWEEP_JOBS    ?= 2

.PHONY: test-rate-sweep
test-rate-sweep: $(foreach b,$(BUILDS),$(call DV_RATE_BINARY,,$(b))/Vdwd_top)
	@mkdir -p $(BUILD_DIR)
	{ python3 dv/scripts/rate_sweep.py --build-dir $(BUILD_DIR) --jobs $(RATE_SWEEP_JOBS) \
	  --lengths $(RATE_SWEEP_LENGTHS) $(foreach b,$(BUILDS),--binary $(b)=$(call DV_RATE_BINARY,,$(b))/Vdwd_top) \
	  $(RATE_SWEEP_POINTS) 2>&1; echo $$? > $(BUILD_DIR)/rate_sweep.rc; } | tee $(BUILD_DIR)/rate_sweep.txt
	@exit $$(cat $(BUILD_DIR)/rate_sweep.rc)

# Every large-build case of make test with every checker bound. It takes
# hours, so it runs outside CI.
DV_TOP_BOUND_checked   = $(DV_TOP_CHECKS)
DV_CHECKED_BINARY     := $(DV_TOP_DIR)/large-checked
DV_CHECKED_ALL        := $(patsubst dv/tests/cases/%.case,%,$(DV_TOP_large)) \
                         $(patsubst %_large,%,$(filter %_large,$(RATE_CI_TESTS)))

# The longest cases, and those that make test already runs with checkers, go
# last, so that a run cut short has checked the most
DV_CHECKED_LAST       := top_fs10_c1700 top_envelope_3 top_envelope_long top_rate_128x8_60 top_line_16384 \
                         $(DV_TOP_CHECKED_large)
DV_CHECKED_CASES      := $(filter-out $(DV_CHECKED_LAST),$(DV_CHECKED_ALL)) \
                         $(foreach c,$(DV_CHECKED_LAST),$(filter $(c),$(DV_CHECKED_ALL)))
CHECKED_LARGE_TESTS   := $(addsuffix _large_checked,$(DV_CHECKED_CASES))

$(DV_CHECKED_BINARY)/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(DV_TOP_LIST) dv/sim.f \
    $(wildcard dv/checkers/*.sv)
	@mkdir -p $(DV_CHECKED_BINARY)
	$(SIM_VERILATE) $(call DV_TOP_FLAGS,large,checked) --Mdir $(DV_CHECKED_BINARY) -o Vdwd_top $(DV_TOP_SOURCES)

# Rated cases keep their utilization verdict, as in make test
define DV_CHECKED_RUN
run-$(1)_large_checked: $(DV_CHECKED_BINARY)/Vdwd_top
	$$(call run_test,$(1)_large_checked,cd $(DV_CHECKED_BINARY) && $$(call DV_TIMED,$(if $(filter $(1),$(notdir $(basename $(DV_RATE_CASES)))),\
	  python3 $(abspath dv/scripts/utilization.py) run --case $(abspath dv/tests/cases/$(1).case) -- )\
	  ./Vdwd_top --case $(abspath dv/tests/cases/$(1).case)))
endef
$(foreach c,$(DV_CHECKED_CASES),$(eval $(call DV_CHECKED_RUN,$(c))))

.PHONY: test-top-checked-large
test-top-checked-large:
	-@$(MAKE) -k --no-print-directory $(addprefix run-,$(CHECKED_LARGE_TESTS))
	@for t in $(CHECKED_LARGE_TESTS); do \
	  w=$$(sed -n 's/^wall time: //p' $(BUILD_DIR)/logs/$$t.log 2>/dev/null | tail -n 1); \
	  printf '%-44s %s\n' $$t "$${w:-no time}"; done
	python3 dv/scripts/summarize.py $(BUILD_DIR)/results dv/tests/known_failures.txt $(CHECKED_LARGE_TESTS)

# Line, branch and cover-point coverage under Verilator
include dv/coverage/coverage.mk

# Phantom folders through the testbench: each run leaves lines.txt and delays.txt in its folder
DV_PHANTOM_RTB   := $(sort $(wildcard dv/tests/cases/phantom_rtb_*.case))
DV_PHANTOM_CASES := $(filter-out $(DV_PHANTOM_RTB),$(sort $(wildcard dv/tests/cases/phantom_*.case)))

# The large build runs its phantoms without bound checkers, like its other
# cases, because with them a folder takes about 25 times as long.
DV_PHANTOM_BINARY_large := $(DV_TOP_DIR)/large-bare
DV_PHANTOM_BINARY_small := $(DV_TOP_DIR)/small

.PHONY: phantom-rtb phantom-rtb-weights
phantom-top: $(DV_PHANTOM_BINARY_large)/Vdwd_top $(DV_PHANTOM_BINARY_small)/Vdwd_top
	rm -rf $(BUILD_DIR)/phantom
	python3 dv/scripts/phantom.py $(DV_PHANTOM_CASES) --out $(BUILD_DIR)/phantom
	status=0; for d in $(BUILD_DIR)/phantom/phantom_*; do \
	  b=$$(sed -n 's/^build = //p' $$d/setup.txt); folder=$$(cd $$d && pwd); \
	  case $$b in large) bin=$(DV_PHANTOM_BINARY_large) ;; *) bin=$(DV_PHANTOM_BINARY_small) ;; esac; \
	  ( cd $$bin && ./Vdwd_top --phantom $$folder ) > $$d/run.log 2>&1 || status=1; \
	  tail -n 1 $$d/run.log; \
	done; \
	python3 dv/scripts/das_reference.py --split $(BUILD_DIR)/phantom/phantom_* || status=1; \
	python3 dv/scripts/delay_accuracy.py $(BUILD_DIR)/phantom/phantom_* || status=1; \
	exit $$status

# RTB frames, scored as summed lines. The delay check of phantom-top does not
# know transmit model 3, so these run on their own. phantom-rtb-weights checks
# the transmit weight sum of the frames in double precision and needs no run.
phantom-rtb: $(DV_PHANTOM_BINARY_large)/Vdwd_top $(DV_PHANTOM_BINARY_small)/Vdwd_top
	rm -rf $(BUILD_DIR)/phantom-rtb
	python3 dv/scripts/phantom.py $(DV_PHANTOM_RTB) --out $(BUILD_DIR)/phantom-rtb
	status=0; for d in $(BUILD_DIR)/phantom-rtb/phantom_*; do \
	  b=$$(sed -n 's/^build = //p' $$d/setup.txt); folder=$$(cd $$d && pwd); \
	  case $$b in large) bin=$(DV_PHANTOM_BINARY_large) ;; *) bin=$(DV_PHANTOM_BINARY_small) ;; esac; \
	  ( cd $$bin && ./Vdwd_top --phantom $$folder ) > $$d/run.log 2>&1 || status=1; \
	  tail -n 1 $$d/run.log; \
	done; \
	python3 dv/scripts/das_reference.py $(BUILD_DIR)/phantom-rtb/phantom_* || status=1; \
	exit $$status

phantom-rtb-weights:
	python3 dv/scripts/rtb_weights.py $(DV_PHANTOM_RTB)

# Release comparison: every top-level case of make test that leaves
# retrospective transmit focusing off runs on this tree's RTL and on the
# release RTL with the same testbench, and release_compare.py compares the
# port records of the two runs. Only the release run is expected to fail its
# model check. Cases with drop_landing run with the drop monitor bound,
# because the testbench refuses them without it.
RELEASE_REF    ?= 6c31664
RELCMP_DIR     := $(BUILD_DIR)/release_compare
RELCMP_RTL     := $(RELCMP_DIR)/source/rtl
RELCMP_KEYS    := focus|zone|tx_slope|lines_per_event|focal_width|line_spacing|line_angle|spacing_growth|per_beam|\
                  beam_modes|set|index|tx_window|tx_window1|rtb_frame|rtb_lines|rtb_step|rtb_frames
RELCMP_FEATURE := $(shell grep -lE '^[[:space:]]*((large|small)\.)?(e[0-9]+\.)?($(RELCMP_KEYS))[[:space:]]*=' \
                    $(DV_TOP_CASES) $(DV_RATE_CASES) /dev/null 2>/dev/null) $(wildcard dv/tests/cases/top_rtb_*.case)
RELCMP_DROP    := $(shell grep -lE '^[[:space:]]*((large|small)\.)?drop_landing[[:space:]]*=' \
                    $(DV_TOP_CASES) /dev/null 2>/dev/null)
RELCMP_CASES_large = $(filter-out $(RELCMP_FEATURE),$(DV_TOP_large) \
                       $(filter $(patsubst %_large,dv/tests/cases/%.case,$(RATE_CI_TESTS)),$(DV_RATE_large)))
RELCMP_CASES_small = $(filter-out $(RELCMP_FEATURE),$(DV_TOP_small) \
                       $(filter $(patsubst %_small,dv/tests/cases/%.case,$(RATE_CI_TESTS)),$(DV_RATE_small)))
RELCMP_PAIRS   = $(foreach b,$(BUILDS),$(patsubst dv/tests/cases/%.case,%_$(b),$(RELCMP_CASES_$(b))))
# Cases that test a fault of the release mended since: the window position
# beyond the left aperture edge and framing in the wait for sample time O
RELCMP_MENDED  = $(patsubst dv/tests/cases/%.case,%,$(wildcard dv/tests/cases/top_apod_window_*.case \
                   dv/tests/cases/top_framing_wait_*.case))
RELCMP_BINARY  = $(2)/$(1)$(if $(filter $(3),$(RELCMP_DROP)),-drop,-bare)/Vdwd_top
RELCMP_BINARIES = $(foreach b,$(BUILDS),$(call RELCMP_BINARY,$(b),$(1),) $(if $(filter $(RELCMP_DROP),\
                    $(RELCMP_CASES_$(b))),$(call RELCMP_BINARY,$(b),$(1),$(firstword $(RELCMP_DROP)))))

# One run per case, build and RTL, whatever the model check says
define RELCMP_RUN
.PHONY: relcmp-$(4)-$(1)_$(2)
relcmp-$(4)-$(1)_$(2):
	@mkdir -p $(RELCMP_DIR)/$(4)
	@rm -f $(RELCMP_DIR)/$(4)/$(1)_$(2).*
	@echo "run $(4) $(1)_$(2)"
	@cd $(dir $(call RELCMP_BINARY,$(2),$(3),dv/tests/cases/$(1).case)) && \
	  ./Vdwd_top --case $(abspath dv/tests/cases/$(1).case) --ports $(abspath $(RELCMP_DIR)/$(4)/$(1)_$(2).ports) \
	  > $(abspath $(RELCMP_DIR)/$(4)/$(1)_$(2).log) 2>&1; echo $$$$? > $(abspath $(RELCMP_DIR)/$(4)/$(1)_$(2).rc)
endef
$(foreach b,$(BUILDS),$(foreach c,$(RELCMP_CASES_$(b)),\
  $(eval $(call RELCMP_RUN,$(patsubst dv/tests/cases/%.case,%,$(c)),$(b),$(DV_TOP_DIR),current)) \
  $(eval $(call RELCMP_RUN,$(patsubst dv/tests/cases/%.case,%,$(c)),$(b),$(RELCMP_DIR)/dv_top,release))))

.PHONY: release-compare
release-compare:
	@mkdir -p $(dir $(RELCMP_RTL))
	@ref=$$(git rev-parse --verify $(RELEASE_REF)^{commit}) && if [ "$$(cat $(RELCMP_RTL).ref 2>/dev/null)" != "$$ref" ]; then \
	  rm -rf $(RELCMP_RTL) && git archive $$ref rtl | tar -x -C $(dir $(RELCMP_RTL)) && echo $$ref > $(RELCMP_RTL).ref; fi
	$(MAKE) --no-print-directory RTL_DIR=$(RELCMP_RTL) DV_TOP_DIR=$(RELCMP_DIR)/dv_top \
	  $(call RELCMP_BINARIES,$(RELCMP_DIR)/dv_top)
	$(MAKE) --no-print-directory $(call RELCMP_BINARIES,$(DV_TOP_DIR))
	-@$(MAKE) -k --no-print-directory $(foreach p,$(RELCMP_PAIRS),relcmp-current-$(p) relcmp-release-$(p))
	python3 dv/scripts/release_compare.py $(RELCMP_DIR) $(RELCMP_PAIRS) --mended $(RELCMP_MENDED)
