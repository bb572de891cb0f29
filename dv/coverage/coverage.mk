# Line, branch and cover-point coverage of the top-level tests

COV_DIR    := $(BUILD_DIR)/coverage
COV_POINTS := dv/coverage/cover_points.txt
COV_EXCL   := dv/coverage/exclusions.txt
COV_ROWS   := $(shell sed -e 's/\#.*//' $(COV_POINTS) 2>/dev/null | awk '/^[a-z]/ { print $$1 }')
COV_RUNS   := $(foreach b,$(BUILDS),$(patsubst dv/tests/cases/%.case,$(COV_DIR)/$(b)/%.rc,$(DV_TOP_$(b))))
COV_REPORT  = python3 dv/scripts/coverage_report.py --dir $(COV_DIR) --rtl-list $(DV_TOP_LIST) \
  --exclusions $(COV_EXCL) --points $(COV_POINTS) --builds "$(BUILDS)"

COVERAGE_TESTS := coverage_line coverage_branch $(addprefix cover_,$(COV_ROWS))

.PHONY: coverage coverage-top coverage-data
coverage coverage-top: coverage-data
	-@$(MAKE) -k --no-print-directory $(addprefix run-,$(COVERAGE_TESTS))
	python3 dv/scripts/summarize.py $(BUILD_DIR)/results dv/tests/known_failures.txt $(COVERAGE_TESTS)

coverage-data: $(COV_DIR)/merged.dat

# Same sources and flags as the testbench, plus the cover points and Verilator coverage
$(COV_DIR)/%/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(DV_TOP_LIST) dv/sim.f \
    $(wildcard dv/checkers/*.sv)
	@mkdir -p $(COV_DIR)/$*
	verilator $(call DV_TOP_FLAGS,$*) dv/checkers/dwd_cover.sv --coverage-line --coverage-user \
	  --Mdir $(COV_DIR)/$* -o Vdwd_top $(DV_TOP_SOURCES)

# One run per case and build. A failing run still leaves its counts, and its
# exit code goes to the report, which then fails.
.SECONDEXPANSION:
$(COV_DIR)/%.rc: $$(dir $$@)Vdwd_top dv/tests/cases/$$(notdir $$*).case
	@rm -f $(COV_DIR)/$*.dat
	@cd $(dir $@) && { ./Vdwd_top --case $(abspath dv/tests/cases/$(notdir $*).case) \
	  --coverage $(notdir $*).dat > $(notdir $*).log 2>&1; echo $$? > $(notdir $*).rc; }
	@echo "coverage run $* exit $$(cat $@)"

$(COV_DIR)/merged.dat: $(COV_RUNS)
	for b in $(BUILDS); do \
	  verilator_coverage --write $(COV_DIR)/$$b/merged.dat $(COV_DIR)/$$b/top_*.dat || exit 1; \
	done
	verilator_coverage --write $@ --write-info $(COV_DIR)/merged.info \
	  --annotate $(COV_DIR)/annotated $(foreach b,$(BUILDS),$(COV_DIR)/$(b)/merged.dat)

run-coverage_line: $(COV_DIR)/merged.dat
	$(call run_test,coverage_line,$(COV_REPORT) --check line)

run-coverage_branch: $(COV_DIR)/merged.dat
	$(call run_test,coverage_branch,$(COV_REPORT) --check branch)

run-cover_%: $(COV_DIR)/merged.dat
	$(call run_test,cover_$*,$(COV_REPORT) --check point:$*)
