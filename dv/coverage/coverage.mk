# Line, branch and cover-point coverage of the top-level tests

COV_DIR    := $(BUILD_DIR)/coverage
COV_POINTS := dv/coverage/cover_points.txt
COV_EXCL   := dv/coverage/exclusions.txt
COV_JOBS   ?= 4
COV_ROWS   := $(shell sed -e 's/\#.*//' $(COV_POINTS) 2>/dev/null | awk '/^[a-z]/ { print $$1 }')
# Every top-level case that make test runs, the short rated ones included
COV_CASES   = $(DV_TOP_$(1)) $(filter $(patsubst %_$(1),dv/tests/cases/%.case,$(RATE_CI_TESTS)),$(DV_RATE_$(1)))
COV_NAMES  := $(foreach b,$(BUILDS),$(patsubst dv/tests/cases/%.case,$(b)/%,$(call COV_CASES,$(b))))
COV_RUNS   := $(addprefix $(COV_DIR)/,$(addsuffix .rc,$(COV_NAMES)))
COV_REPORT  = python3 dv/scripts/coverage_report.py --dir $(COV_DIR) --rtl-list $(DV_TOP_LIST) \
  --exclusions $(COV_EXCL) --points $(COV_POINTS) --builds "$(BUILDS)" --runs $(COV_DIR)/runs.txt

COVERAGE_TESTS := coverage_runs coverage_line coverage_branch $(addprefix cover_,$(COV_ROWS))

.PHONY: coverage coverage-top coverage-data coverage-report
coverage coverage-top: coverage-data
	-@$(MAKE) -k --no-print-directory $(addprefix run-,$(COVERAGE_TESTS))
	python3 dv/scripts/summarize.py $(BUILD_DIR)/results dv/tests/known_failures.txt $(COVERAGE_TESTS)

coverage-data: $(COV_DIR)/merged.dat

# Full report with every figure, for reading
coverage-report: $(COV_DIR)/merged.dat
	-$(COV_REPORT) --check all

# Same sources and flags as the testbench, plus the cover points and line
# coverage. Modules are not inlined and the model is compiled at -O0. With
# every instance inlined, the coverage counters grow the largest clocked
# functions past what the compiler handles in reasonable time (over half an
# hour each at -O2), and a single always block cannot be split.
#
# Every checker of make test is bound on both builds, with the cover points.
COV_CHECKS = $(DV_TOP_CHECKS) dv/checkers/dwd_cover.sv

$(COV_DIR)/%/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(DV_TOP_LIST) dv/sim.f \
    $(wildcard dv/checkers/*.sv)
	@mkdir -p $(COV_DIR)/$*
	verilator $(call DV_TOP_FLAGS,$*,bare) $(COV_CHECKS) --coverage-line --coverage-user -fno-inline \
	  -CFLAGS -O0 --build-jobs $(COV_JOBS) --Mdir $(COV_DIR)/$* -o Vdwd_top $(DV_TOP_SOURCES)

# One run per case and build. A failing run still gets its exit code written,
# and the report then fails on it.
.SECONDEXPANSION:
$(COV_DIR)/%.rc: $$(dir $$@)Vdwd_top dv/tests/cases/$$(notdir $$*).case
	@rm -f $(COV_DIR)/$*.dat
	@cd $(dir $@) && { ./Vdwd_top --case $(abspath dv/tests/cases/$(notdir $*).case) \
	  --coverage $(notdir $*).dat > $(notdir $*).log 2>&1; echo $$? > $(notdir $*).rc; }
	@echo "coverage run $* exit $$(cat $@)"

# Counts of the runs that left them, per build and over both builds. The
# report checks the run list, so a missing or failed run still fails it.
$(COV_DIR)/merged.dat: $(COV_RUNS)
	@printf '%s\n' $(COV_NAMES) > $(COV_DIR)/runs.txt
	for b in $(BUILDS); do \
	  dats=$$(for n in $(COV_NAMES); do case $$n in $$b/*) test -f $(COV_DIR)/$$n.dat && echo $(COV_DIR)/$$n.dat;; esac; done); \
	  test -n "$$dats" || { echo "no coverage data for the $$b build"; exit 1; }; \
	  verilator_coverage --write $(COV_DIR)/$$b/merged.dat --write-info $(COV_DIR)/$$b/merged.info $$dats || exit 1; \
	done
	verilator_coverage --write $@ --write-info $(COV_DIR)/merged.info \
	  --annotate $(COV_DIR)/annotated $(foreach b,$(BUILDS),$(COV_DIR)/$(b)/merged.dat)

run-coverage_runs: $(COV_DIR)/merged.dat
	$(call run_test,coverage_runs,$(COV_REPORT) --check runs)

run-coverage_line: $(COV_DIR)/merged.dat
	$(call run_test,coverage_line,$(COV_REPORT) --check line)

run-coverage_branch: $(COV_DIR)/merged.dat
	$(call run_test,coverage_branch,$(COV_REPORT) --check branch)

run-cover_%: $(COV_DIR)/merged.dat
	$(call run_test,cover_$*,$(COV_REPORT) --check point:$*)
