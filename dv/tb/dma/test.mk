# Output DMA testbench: both builds, short and long bus latency, checkers bound

RTL_DIR     ?= rtl
DMA_SOURCES  = $(addprefix $(RTL_DIR)/,dwd_dma_pack.v dwd_dma_order.v dwd_dma.v dwd_dma_stage.v \
  dwd_fifo.v dwd_ram_1r1w.v) dv/checkers/dwd_fifo_checker.sv \
  dv/checkers/dwd_dma_checker.sv dv/tb/dma/tb_dma.sv

UNIT_TESTS += dma_large dma_small dma_large_slow

DMA_SIM = $(SIM) $(call SIM_SEED,$(SEED)) -I$(RTL_DIR)/include $(DMA_SOURCES) --top tb_dma \
  -GLANES=$(LANES_$(1)) -GUNITS=$(UNITS_$(1)) +latency=$(2)

run-dma_large:
	$(call run_test,dma_large,$(call DMA_SIM,large,64))

run-dma_small:
	$(call run_test,dma_small,$(call DMA_SIM,small,64))

run-dma_large_slow:
	$(call run_test,dma_large_slow,$(call DMA_SIM,large,480))

UNIT_TESTS += dma_drop_reuse_large dma_drop_reuse_small dma_send_hazard_large dma_send_hazard_small

run-dma_drop_reuse_%:
	$(call run_test,dma_drop_reuse_$*,$(call DMA_SIM,$*,64) +case=drop_reuse)

run-dma_send_hazard_%:
	$(call run_test,dma_send_hazard_$*,$(call DMA_SIM,$*,64) +case=send_hazard)
