# Span converter of the focusing pool: random, extreme and near-equal anchor
# pairs against the chapter's forward differences, worked out by gen_vectors.py

RTL_DIR ?= rtl

UNIT_TESTS += focus_convert

run-focus_convert:
	$(call run_test,focus_convert,rm -rf $(BUILD_DIR)/focus_convert && \
	  python3 dv/tb/focus_convert/gen_vectors.py --seed $(SEED) --out $(BUILD_DIR)/focus_convert && \
	  $(SIM) $(call SIM_SEED,$(SEED)) $(call SIM_RANDOM_STATE,$(SEED),dwd_focus_convert) \
	    $(RTL_DIR)/dwd_focus_convert.v dv/tb/focus_convert/tb_focus_convert.sv --top tb_focus_convert \
	    +dir=$(BUILD_DIR)/focus_convert)
