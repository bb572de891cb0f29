# Apodization generator testbench: the events of apod_events.case against the
# bit-exact model, on both builds with a random register start state

RTL_DIR      ?= rtl
APOD_SOURCES  = $(addprefix $(RTL_DIR)/,dwd_ram_1r1w.v dwd_apod_conv.v dwd_apod_recip.v \
  dwd_apod_beam.v dwd_apod_beam_sets.v dwd_apod_pair.v dwd_apod_stepper.v dwd_apod_tables.v \
  dwd_apod.v) dv/checkers/dwd_apod_checker.sv dv/tb/apod/tb_apod.sv
APOD_MODULES := dwd_apod_conv dwd_apod_recip dwd_apod_beam dwd_apod_beam_sets dwd_apod_pair \
  dwd_apod_stepper dwd_apod_tables
APOD_CASE    := dv/tests/cases/apod_events.case

UNIT_TESTS += apod_large apod_small

# The expected vectors are written by the model into the build folder first
run-apod_%:
	$(call run_test,apod_$*,rm -rf $(BUILD_DIR)/apod_$* && \
	  python3 dv/scripts/apod_study.py --lanes $(LANES_$*) --units $(UNITS_$*) \
	    --case $(APOD_CASE) --vectors $(BUILD_DIR)/apod_$* && \
	  $(SIM) $(call SIM_SEED,$(SEED)) $(call SIM_RANDOM_STATE,$(SEED),dwd_apod) \
	    $(addprefix --two-state-module ,$(APOD_MODULES)) -I$(RTL_DIR)/include $(APOD_SOURCES) \
	    --top tb_apod -GLANES=$(LANES_$*) -GUNITS=$(UNITS_$*) +dir=$(BUILD_DIR)/apod_$*)
