# Tile accumulator and drain weight testbench, one run per build

RTL_DIR ?= rtl
TILE_ACC_SOURCES = $(RTL_DIR)/dwd_tile_acc.v $(RTL_DIR)/dwd_drain_weight.v \
  dv/checkers/dwd_tile_acc_checker.sv dv/checkers/dwd_tile_acc_properties.sv \
  dv/checkers/dwd_drain_weight_checker.sv \
  dv/tb/tile_acc/tb_tile_acc.sv

UNIT_TESTS += tile_acc_large tile_acc_small

run-tile_acc_%:
	$(call run_test,tile_acc_$*,$(SIM) $(call SIM_SEED,$(SEED)) -I$(RTL_DIR)/include $(TILE_ACC_SOURCES) \
	  --top tb_tile_acc -GUNITS=$(UNITS_$*))
