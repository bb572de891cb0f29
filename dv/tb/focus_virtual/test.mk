# Model 3 fields, zone tile search and branches of the block planner, against
# the chapter's arithmetic worked out by gen_vectors.py, on both builds

RTL_DIR ?= rtl
FOCUS_VIRTUAL_SOURCES = $(addprefix $(RTL_DIR)/,dwd_focus_mult.v dwd_planner_virtual.v) \
  dv/tb/focus_virtual/tb_focus_virtual.sv
FOCUS_VIRTUAL_MODULES := dwd_planner_virtual dwd_focus_mult

UNIT_TESTS += focus_virtual-small focus_virtual-large

run-focus_virtual-small run-focus_virtual-large: run-focus_virtual-%:
	$(call run_test,focus_virtual-$*,rm -rf $(BUILD_DIR)/focus_virtual/$* && \
	  python3 dv/tb/focus_virtual/gen_vectors.py --seed $(SEED) --out $(BUILD_DIR)/focus_virtual/$* && \
	  $(SIM) $(call SIM_SEED,$(SEED)) $(call SIM_RANDOM_STATE,$(SEED),$(FOCUS_VIRTUAL_MODULES)) \
	    -GUNITS=$(UNITS_$*) +incdir+$(RTL_DIR)/include $(FOCUS_VIRTUAL_SOURCES) --top tb_focus_virtual \
	    +dir=$(BUILD_DIR)/focus_virtual/$*)
