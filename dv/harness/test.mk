# Top-level testbench: one binary per build, one test per case and build

DV_TOP_DIR     := $(BUILD_DIR)/dv_top
DV_TOP_CASES   := $(sort $(wildcard dv/tests/cases/top_*.case))
DV_TOP_SOURCES := $(abspath dv/harness/dwd_tb.cpp dv/harness/dwd_case.cpp dv/model/dwd_model.cpp \
                    dv/model/dwd_focus.cpp dv/model/dwd_apod.cpp)
DV_TOP_HEADERS := $(wildcard dv/harness/*.h dv/model/*.h)
DV_TOP_RTL     := $(addprefix $(dir $(RTL_LIST)),$(filter %.v %.sv,$(shell sed -e "s/\#.*//" $(RTL_LIST) 2>/dev/null)))

# Cases name their builds with "builds = large" or "builds = small", both by default
DV_TOP_large := $(shell grep -L '^builds *= *small' $(DV_TOP_CASES) /dev/null 2>/dev/null | grep -v /dev/null)
DV_TOP_small := $(shell grep -L '^builds *= *large' $(DV_TOP_CASES) /dev/null 2>/dev/null | grep -v /dev/null)
DV_TOP_TESTS := $(foreach b,$(BUILDS),$(patsubst dv/tests/cases/%.case,%_$(b),$(DV_TOP_$(b))))

DV_TOP_FLAGS = --cc --exe --build -j 0 --top-module $(TOP) -Irtl/include -F dv/sim.f \
  -GLANES=$(LANES_$(1)) -GUNITS=$(UNITS_$(1)) --assert --x-assign unique --x-initial unique -Wno-fatal \
  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/harness) -DDWD_LANES=$(LANES_$(1)) -DDWD_UNITS=$(UNITS_$(1))"

TOP_TESTS += $(DV_TOP_TESTS) model_selftest

.PHONY: dv-top-large dv-top-small coverage-top phantom-top
dv-top-large: $(DV_TOP_DIR)/large/Vdwd_top
dv-top-small: $(DV_TOP_DIR)/small/Vdwd_top

$(DV_TOP_DIR)/%/Vdwd_top: $(DV_TOP_SOURCES) $(DV_TOP_HEADERS) $(DV_TOP_RTL) $(RTL_LIST) dv/sim.f $(wildcard dv/checkers/*.sv)
	@mkdir -p $(DV_TOP_DIR)/$*
	$(SIM_VERILATE) $(call DV_TOP_FLAGS,$*) --Mdir $(DV_TOP_DIR)/$* -o Vdwd_top $(DV_TOP_SOURCES)

$(DV_TOP_DIR)/model_selftest: $(wildcard dv/model/*.cpp) $(wildcard dv/model/*.h)
	@mkdir -p $(DV_TOP_DIR)
	$(CXX) -std=c++17 -O2 -Idv/model -o $@ $(wildcard dv/model/*.cpp)

run-model_selftest: $(DV_TOP_DIR)/model_selftest
	$(call run_test,model_selftest,$(DV_TOP_DIR)/model_selftest)

define DV_TOP_RUN
run-$(1)_$(2): $(DV_TOP_DIR)/$(2)/Vdwd_top
	$$(call run_test,$(1)_$(2),cd $(DV_TOP_DIR)/$(2) && ./Vdwd_top --case $(abspath dv/tests/cases/$(1).case))
endef
$(foreach b,$(BUILDS),$(foreach c,$(DV_TOP_$(b)),$(eval $(call DV_TOP_RUN,$(patsubst dv/tests/cases/%.case,%,$(c)),$(b)))))

# Line and branch coverage of the top-level tests, built by Verilator from the same sources
coverage-top: $(foreach b,$(BUILDS),coverage-top-$(b))

coverage-top-%:
	@mkdir -p $(DV_TOP_DIR)/coverage-$*
	verilator $(call DV_TOP_FLAGS,$*) --coverage-line --Mdir $(DV_TOP_DIR)/coverage-$* -o Vdwd_top $(DV_TOP_SOURCES)
	rm -f $(DV_TOP_DIR)/coverage-$*/*.dat
	for c in $(DV_TOP_$*); do \
	  ( cd $(DV_TOP_DIR)/coverage-$* && ./Vdwd_top --case $(abspath .)/$$c --coverage $$(basename $$c .case).dat ) || true; \
	done
	verilator_coverage --annotate $(DV_TOP_DIR)/coverage-$*/annotated --write-info $(DV_TOP_DIR)/coverage-$*/top.info \
	  $(DV_TOP_DIR)/coverage-$*/*.dat | tail -n 3

# Phantom folders through the testbench: each run leaves lines.txt and delays.txt in its folder
DV_PHANTOM_CASES := $(sort $(wildcard dv/tests/cases/phantom_*.case))

phantom-top: dv-top-large dv-top-small
	python3 dv/scripts/phantom.py $(DV_PHANTOM_CASES) --out $(BUILD_DIR)/phantom
	status=0; for d in $(BUILD_DIR)/phantom/phantom_*; do \
	  b=$$(sed -n 's/^build = //p' $$d/setup.txt); folder=$$(cd $$d && pwd); \
	  ( cd $(DV_TOP_DIR)/$$b && ./Vdwd_top --phantom $$folder ) || status=1; \
	done; exit $$status
