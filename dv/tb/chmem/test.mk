# Channel memory testbench: ingest and channel memory against the model,
# both builds, random register start state, checkers bound

RTL_DIR    ?= rtl
CHMEM_TB   := dv/tb/chmem
CHMEM_RTL   = $(addprefix $(RTL_DIR)/,dwd_ram_sp.v dwd_ram_1r1w.v dwd_ingest_trim.v dwd_ingest_pack.v dwd_ingest.v \
  dwd_arrival_tracker.v dwd_chmem_bank.v dwd_chmem.v)
CHMEM_SIM   = $(SIM) -I$(RTL_DIR)/include $(CHMEM_RTL) dv/checkers/dwd_ingest_checker.sv \
  dv/checkers/dwd_chmem_checker.sv dv/checkers/dwd_tracker_properties.sv $(CHMEM_TB)/tb_chmem.sv \
  --top tb_chmem -GLANES=$(LANES_$(1)) -GUNITS=$(UNITS_$(1)) -GEVENTS=60 $(call SIM_SEED,$(2)) \
  $(call SIM_RANDOM_STATE,$(2),dwd_chmem dwd_ingest dwd_ingest_trim dwd_ingest_pack)

UNIT_TESTS += chmem_large chmem_small

run-chmem_%:
	$(call run_test,chmem_$*,$(call CHMEM_SIM,$*,$(SEED)))

# Direct run with a non-zero exit on the first failing build or seed
CHMEM_SEEDS ?= 1 2 3
chmem:
	@mkdir -p $(BUILD_DIR)/logs
	@for s in $(CHMEM_SEEDS); do \
	  $(call CHMEM_SIM,large,$$s) > $(BUILD_DIR)/logs/chmem_large_$$s.log 2>&1 || \
	    { tail -n 20 $(BUILD_DIR)/logs/chmem_large_$$s.log; exit 1; }; \
	  tail -n 1 $(BUILD_DIR)/logs/chmem_large_$$s.log; \
	  $(call CHMEM_SIM,small,$$s) > $(BUILD_DIR)/logs/chmem_small_$$s.log 2>&1 || \
	    { tail -n 20 $(BUILD_DIR)/logs/chmem_small_$$s.log; exit 1; }; \
	  tail -n 1 $(BUILD_DIR)/logs/chmem_small_$$s.log; \
	done
