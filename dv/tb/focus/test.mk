# Focusing generator: bit-exact study and the unit testbench on both builds

RTL_DIR ?= rtl

UNIT_TESTS += focus-study focus-small focus-large focus-behind-small focus-behind-large

# Drops with every queue full or the tag handed straight back, consumer
# stalls and the densest near block, one case file each
# (dv/tests/cases/focus_NAME.json with the dashes of NAME as underscores)
FOCUS_CASES = purge header-room drop-hold drop-rounds drop-behind drop-stalled drop-twice hold-stalled near-most rtb
UNIT_TESTS += $(foreach c,$(FOCUS_CASES),focus-$(c)-small focus-$(c)-large)

FOCUS_MODULES = dwd_focus dwd_block_planner dwd_planner_rows dwd_planner_virtual dwd_planner_issue dwd_sqrt_pool \
  dwd_sqrt_unit dwd_add_select dwd_span_step dwd_span_queue dwd_delay_pair dwd_near_store dwd_span_scheduler dwd_delay_stepper \
  dwd_focus_eval dwd_focus_mult dwd_focus_delay dwd_focus_divider dwd_focus_convert dwd_fifo \
  dwd_tag_fifo dwd_ram_sp dwd_ram_1r1w

# The unit starts from a random state, so a register that reset misses shows
FOCUS_SIM = $(SIM) --top tb_focus -GLANES=$(LANES_$(1)) -GUNITS=$(UNITS_$(1)) \
  $(call SIM_SEED,$(SEED)) $(call SIM_RANDOM_STATE,$(SEED),$(FOCUS_MODULES))

run-focus-study:
	$(call run_test,focus-study,python3 dv/scripts/focus_study.py)

# Transmit model 3 and the transmit weight of retrospective transmit
# focusing, a few minutes, outside the test suite
run-rtb-study:
	$(call run_test,rtb-study,python3 dv/scripts/rtb_study.py)

run-focus-small run-focus-large: run-focus-%:
	$(call run_test,focus-$*,FOCUS_SIM="$(call FOCUS_SIM,$*)" FOCUS_RTL=$(abspath $(RTL_DIR)) bash dv/tb/focus/run.sh $* $(BUILD_DIR)/focus/$*)

# A short event right behind a long one, with its first header and idle
# cycles bounded
run-focus-behind-small run-focus-behind-large: run-focus-behind-%:
	$(call run_test,focus-behind-$*,FOCUS_SIM="$(call FOCUS_SIM,$*)" FOCUS_RTL=$(abspath $(RTL_DIR)) bash dv/tb/focus/run.sh $* $(BUILD_DIR)/focus/behind-$* $(abspath dv/tests/cases/focus_behind.json))

define focus_case_rule
run-focus-$(1)-small run-focus-$(1)-large: run-focus-$(1)-%:
	$$(call run_test,focus-$(1)-$$*,FOCUS_SIM="$$(call FOCUS_SIM,$$*)" FOCUS_RTL=$$(abspath $$(RTL_DIR)) bash dv/tb/focus/run.sh $$* $$(BUILD_DIR)/focus/$(1)-$$* $$(abspath dv/tests/cases/focus_$(subst -,_,$(1)).json))
endef
$(foreach c,$(FOCUS_CASES),$(eval $(call focus_case_rule,$(c))))

# Direct run with a non-zero exit on any mismatch
focus: run-focus-study run-focus-small run-focus-large run-focus-behind-small run-focus-behind-large \
  $(foreach c,$(FOCUS_CASES),run-focus-$(c)-small run-focus-$(c)-large)
	@! ls $(BUILD_DIR)/results/focus-*.fail 2>/dev/null
