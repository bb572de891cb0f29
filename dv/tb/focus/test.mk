# Focusing generator: bit-exact study and the unit testbench on both builds

UNIT_TESTS += focus-study focus-small focus-large

FOCUS_SIM = $(SIM) --top tb_focus -GLANES=$(LANES_$(1)) -GUNITS=$(UNITS_$(1)) \
  $(call SIM_SEED,$(SEED))

run-focus-study:
	$(call run_test,focus-study,python3 dv/scripts/focus_study.py)

run-focus-small run-focus-large: run-focus-%:
	$(call run_test,focus-$*,FOCUS_SIM="$(call FOCUS_SIM,$*)" bash dv/tb/focus/run.sh $* $(BUILD_DIR)/focus/$*)

# Direct run with a non-zero exit on any mismatch
focus: run-focus-study run-focus-small run-focus-large
	@! ls $(BUILD_DIR)/results/focus-*.fail 2>/dev/null
