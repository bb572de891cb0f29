# Evaluation pipeline of the focusing pool: random and edge operands against
# the chapter's integer arithmetic, worked out by gen_vectors.py

RTL_DIR ?= rtl
FOCUS_EVAL_SOURCES = $(addprefix $(RTL_DIR)/,dwd_ram_1r1w.v dwd_sqrt_unit.v dwd_focus_delay.v \
  dwd_focus_divider.v dwd_focus_mult.v dwd_focus_eval.v) dv/tb/focus_eval/tb_focus_eval.sv
FOCUS_EVAL_MODULES := dwd_focus_eval dwd_focus_delay dwd_focus_divider dwd_focus_mult \
  dwd_sqrt_unit dwd_ram_1r1w

UNIT_TESTS += focus_eval

run-focus_eval:
	$(call run_test,focus_eval,rm -rf $(BUILD_DIR)/focus_eval && \
	  python3 dv/tb/focus_eval/gen_vectors.py --seed $(SEED) --out $(BUILD_DIR)/focus_eval && \
	  $(SIM) $(call SIM_SEED,$(SEED)) $(call SIM_RANDOM_STATE,$(SEED),$(FOCUS_EVAL_MODULES)) \
	    $(FOCUS_EVAL_SOURCES) --top tb_focus_eval +dir=$(BUILD_DIR)/focus_eval)
