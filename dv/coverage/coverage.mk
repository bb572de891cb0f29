# Top-level tests on the coverage builds, and their line, branch and cover-point figures

COV_DIR    := $(BUILD_DIR)/coverage
COV_BUILDS ?= $(BUILDS)
COV_POINTS := dv/coverage/cover_points.txt
COV_EXCL   := dv/coverage/exclusions.txt
COV_ROWS   := $(shell sed -e 's/\#.*//' $(COV_POINTS) 2>/dev/null | awk '/^[a-z]/ { print $$1 }')

# Every top-level case of make test, the short rated ones included
COV_CASES   = $(DV_TOP_$(1)) $(filter $(patsubst %_$(1),dv/tests/cases/%.case,$(RATE_CI_TESTS)),$(DV_RATE_$(1)))
COV_NAMES  := $(foreach b,$(COV_BUILDS),$(patsubst dv/tests/cases/%.case,$(b)/%,$(call COV_CASES,$(b))))
COV_TESTS  := $(foreach n,$(COV_NAMES),$(notdir $(n))_$(patsubst %/,%,$(dir $(n))))

# The longest runs start first, so that none of them is left running alone at
# the end. The list holds the large-build runs measured at over about 50,000
# cycles and the small-build runs at over about 80,000, longest first (a cycle
# of the large build takes about three times as long). A new case of that
# length goes into the list at its place, and other new cases after it.
COV_LONG   := top_apod_window_depth_large top_line_16384_large top_compound_overrun_follow_large top_line_offset16_iq_large \
  top_rtb_frame_overrun_large top_line_offset16_boundary_large top_rtb_abort_frame_large \
  top_overrun_hold_pass_large top_rtb_sets_four_large top_overrun_large top_compound_abort_follow_large \
  top_envelope_3_large top_steered_45_large top_envelope_long_large top_rtb_sets_interleaved_large \
  top_rtb_rate_short_phased_64x16_60_large top_rtb_rate_short_16x160_large \
  top_rtb_rate_short_128x16_30_large top_reset_mid_large top_rtb_mixed_release_large top_random_4_large \
  top_iq_compound_large top_rtb_frame_missed_large top_rtb_short_accumulate_large top_rtb_two_pass_30_large \
  top_random_3_large top_line_offset16_rf_large top_random_2_large top_rate_128x8_60_large top_random_1_large \
  top_back_to_back_large top_bus_errors_large top_abort_large \
  top_apod_window_depth_small top_line_16384_small top_line_offset16_boundary_small top_line_offset16_iq_small \
  top_compound_overrun_follow_small top_rtb_frame_overrun_small top_rtb_abort_frame_small \
  top_rtb_sets_four_small top_overrun_hold_pass_small
COV_FIRST  := $(foreach t,$(COV_LONG),$(filter $(t),$(COV_TESTS)))
COV_ORDER  := $(COV_FIRST) $(filter-out $(COV_FIRST),$(COV_TESTS))
COV_BINARIES := $(foreach b,$(COV_BUILDS),$(COV_DIR)/$(b)/Vdwd_top)

COV_REPORT  = python3 dv/scripts/coverage_report.py --dir $(COV_DIR) --rtl-list $(DV_TOP_LIST) \
  --exclusions $(COV_EXCL) --points $(COV_POINTS) --builds "$(COV_BUILDS)" --runs $(COV_DIR)/runs.txt

COVERAGE_TESTS := coverage_runs coverage_line coverage_branch $(addprefix cover_,$(COV_ROWS))

.PHONY: coverage coverage-top coverage-merge coverage-report $(addprefix cov-,$(COV_TESTS))

# The coverage builds first, then the runs
coverage-top:
	-@$(MAKE) -k --no-print-directory $(COV_BINARIES)
	-@$(MAKE) -k --no-print-directory $(addprefix cov-,$(COV_ORDER))

coverage: coverage-top
	-@$(MAKE) --no-print-directory coverage-merge
	-@$(MAKE) -k --no-print-directory $(addprefix run-,$(COVERAGE_TESTS))
	python3 dv/scripts/summarize.py $(BUILD_DIR)/results dv/tests/known_failures.txt $(COV_TESTS) $(COVERAGE_TESTS)

# Full report with every figure and an annotated copy of the RTL, for reading
coverage-report: coverage-merge
	-$(COV_REPORT) --check all
	verilator_coverage --annotate $(COV_DIR)/annotated $(foreach b,$(COV_BUILDS),$(COV_DIR)/$(b)/merged.dat)

# Reference model and case builder, compiled once at full optimization and
# linked into both builds. They hold no design code and count no coverage.
COV_MODEL_SOURCES := dv/harness/dwd_case.cpp dv/model/dwd_model.cpp dv/model/dwd_focus.cpp dv/model/dwd_apod.cpp
COV_MODEL_OBJECTS := $(patsubst %.cpp,$(COV_DIR)/model/%.o,$(notdir $(COV_MODEL_SOURCES)))

$(COV_DIR)/model/%.o: $(DV_TOP_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) -std=c++17 -O2 -Idv/model -Idv/harness -c -o $@ $(filter %/$*.cpp,$(COV_MODEL_SOURCES))

$(COV_DIR)/model/reference.a: $(COV_MODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(foreach s,$(COV_MODEL_SOURCES),$(eval $(patsubst %.cpp,$(COV_DIR)/model/%.o,$(notdir $(s))): $(s)))

# Same RTL, testbench and flags as the simulator's builds, every checker of
# dv/sim.f bound on both builds, plus the cover points and line coverage.
# Under Verilator the checkers add 10 to 40 % to a run, not the 25 times they
# cost the simulator, so the large build keeps them on every case. Modules are
# not inlined: with every instance inlined, the coverage counters grow the
# largest clocked functions past what the compiler handles in reasonable time
# (over half an hour each at -O2), and a single always block cannot be split.
#
# The testbench's -O2 is taken out so that each kind of generated file gets its
# own level. Clocked code at -O1 inlines the small accessors of the Verilated
# types and runs about six times as fast as at -O0. Construction and coverage
# registration run once, so they are compiled at -O0, which takes 40 % less
# compile time than -O1 for those files. The C++ is compiled by a recursive
# make, which shares the job slots of make -j.
COV_OPT    ?= -O1

# An implicit net is an error here. A bind that names a signal the RTL no
# longer has would otherwise create an undriven net, and the property on it
# could never fail.
COV_CHECKS  = $(DV_TOP_CHECKS) dv/checkers/dwd_cover.sv
COV_FLAGS   = $(filter-out --build,$(subst -O2,,$(call DV_TOP_FLAGS,$(1),bare))) $(COV_CHECKS) \
  -CFLAGS "$(call DV_DROP_DEFINE,$(COV_CHECKS))" --coverage-line --coverage-user -fno-inline -Werror-IMPLICIT

$(COV_DIR)/%/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(DV_TOP_LIST) dv/sim.f \
    $(wildcard dv/checkers/*.sv) $(COV_DIR)/model/reference.a
	@mkdir -p $(COV_DIR)/$*
	@echo $$(date +%s) > $(COV_DIR)/$*/build.start
	verilator $(call COV_FLAGS,$*) --Mdir $(COV_DIR)/$* -o Vdwd_top \
	  $(abspath dv/harness/dwd_tb.cpp $(COV_DIR)/model/reference.a)
	+$(MAKE) --no-print-directory -C $(COV_DIR)/$* -f Vdwd_top.mk Vdwd_top \
	  OPT_FAST=$(COV_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2
	@echo "coverage build $*: $$(( $$(date +%s) - $$(cat $(COV_DIR)/$*/build.start) )) s wall"

# One test per case and build. The run leaves its exit code beside its counts,
# and only the counts of runs that pass are merged. Rated cases keep their
# utilization verdict.
COV_RUN_CASE = $(abspath dv/tests/cases/$(1).case)
COV_RUN_CMD  = cd $(COV_DIR)/$(2) && rm -f $(1).dat $(1).rc $(1).cpu && start=$$(date +%s) && \
  { $(if $(filter top_rate_% top_rtb_rate_%,$(1)),python3 $(abspath dv/scripts/utilization.py) run --case $(call COV_RUN_CASE,$(1)) -- )./Vdwd_top \
  --case $(call COV_RUN_CASE,$(1)) --coverage $(1).dat; rc=$$?; echo $$rc > $(1).rc; \
  echo "wall time: $$(( $$(date +%s) - start )) s"; times > $(1).cpu; \
  echo "processor time: $$(tail -n 1 $(1).cpu)"; exit $$rc; }

define COV_RUN
cov-$(1)_$(2): $(COV_DIR)/$(2)/Vdwd_top
	$$(call run_test,$(1)_$(2),$$(call COV_RUN_CMD,$(1),$(2)))
endef
$(foreach n,$(COV_NAMES),$(eval $(call COV_RUN,$(notdir $(n)),$(patsubst %/,%,$(dir $(n))))))

# Counts of the passing runs, per build. Each check then reads the run list,
# so a missing run or a missing file still fails it.
coverage-merge:
	@mkdir -p $(COV_DIR)
	@printf '%s\n' $(COV_NAMES) > $(COV_DIR)/runs.txt
	@for b in $(COV_BUILDS); do \
	  rm -f $(COV_DIR)/$$b/merged.dat $(COV_DIR)/$$b/merged.info; \
	  dats=$$(for n in $(COV_NAMES); do case $$n in $$b/*) \
	    test "$$(cat $(COV_DIR)/$$n.rc 2>/dev/null)" = 0 && test -f $(COV_DIR)/$$n.dat && echo $(COV_DIR)/$$n.dat;; \
	    esac; done); \
	  if [ -z "$$dats" ]; then echo "no passing coverage run on the $$b build"; continue; fi; \
	  echo "merging $$(echo $$dats | wc -w) runs of the $$b build"; \
	  verilator_coverage --write $(COV_DIR)/$$b/merged.dat --write-info $(COV_DIR)/$$b/merged.info $$dats || exit 1; \
	done

run-coverage_runs:
	$(call run_test,coverage_runs,$(COV_REPORT) --check runs)

run-coverage_line:
	$(call run_test,coverage_line,$(COV_REPORT) --check line)

run-coverage_branch:
	$(call run_test,coverage_branch,$(COV_REPORT) --check branch)

run-cover_%:
	$(call run_test,cover_$*,$(COV_REPORT) --check point:$*)
