# Output DMA testbench: both builds, short and long bus latency, checkers bound

RTL_DIR     ?= rtl
# Emptied, the testbench runs on its own checks alone
DMA_CHECKERS ?= dv/checkers/dwd_fifo_checker.sv dv/checkers/dwd_dma_checker.sv
DMA_SOURCES  = $(addprefix $(RTL_DIR)/,dwd_dma_pack.v dwd_dma_hazard.v dwd_dma_order.v dwd_dma_send.v dwd_dma_events.v dwd_dma.v dwd_dma_stage.v dwd_add_select.v \
  dwd_dma_bank.v dwd_dma_queue.v dwd_fifo.v dwd_ram_sp.v) $(DMA_CHECKERS) dv/tb/dma/tb_dma.sv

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

UNIT_TESTS += dma_segments_in_step_large dma_segments_in_step_small dma_full_rate_large dma_full_rate_small \
  dma_half_words_large dma_half_words_small

run-dma_segments_in_step_%:
	$(call run_test,dma_segments_in_step_$*,$(call DMA_SIM,$*,480) +case=segments_in_step)

run-dma_full_rate_%:
	$(call run_test,dma_full_rate_$*,$(call DMA_SIM,$*,480) +case=full_rate)

run-dma_half_words_%:
	$(call run_test,dma_half_words_$*,$(call DMA_SIM,$*,64) +case=half_words)

# The staging banks as the platform's macros, through the RAM wrapper's
# tiling and read-data hold, with the macro models of the gate-level tests
UNIT_TESTS += dma_macros_large dma_macros_small

run-dma_macros_%:
	$(call run_test,dma_macros_$*,$(call DMA_SIM,$*,64) -DDWD_RAM_MACROS dv/gate/macros/fakeram7_256x256.v \
	  dv/gate/macros/dwd_gate_ram_sp.v +case=mixed)

UNIT_TESTS += dma_drop_in_flight_large dma_drop_in_flight_small

run-dma_drop_in_flight_%:
	$(call run_test,dma_drop_in_flight_$*,$(call DMA_SIM,$*,480) +case=drop_in_flight)

# Per-beam modes and the write-after-write hold
UNIT_TESTS += dma_per_beam_large dma_per_beam_small dma_write_after_write_large dma_write_after_write_small \
  dma_partial_overlap_large dma_partial_overlap_small dma_drop_chain_large dma_drop_chain_small

run-dma_per_beam_%:
	$(call run_test,dma_per_beam_$*,$(call DMA_SIM,$*,64) +case=per_beam)

run-dma_write_after_write_%:
	$(call run_test,dma_write_after_write_$*,$(call DMA_SIM,$*,480) +case=write_after_write)

run-dma_partial_overlap_%:
	$(call run_test,dma_partial_overlap_$*,$(call DMA_SIM,$*,64) +case=partial_overlap)

run-dma_drop_chain_%:
	$(call run_test,dma_drop_chain_$*,$(call DMA_SIM,$*,480) +case=drop_chain)

# Backlog of events fired back to back at the cost limit, on either side of
# the output rule's burst term and of the compounding chain, at 480 cycles of
# latency. Arguments: name, build, beams, outputs, groups, rated, options.
define DMA_BACKLOG_CASE
UNIT_TESTS += dma_backlog_$(1)

run-dma_backlog_$(1):
	$$(call run_test,dma_backlog_$(1),$$(SIM) $$(call SIM_SEED,$$(SEED)) -I$$(RTL_DIR)/include \
	  $$(filter-out dv/tb/dma/tb_dma.sv,$$(DMA_SOURCES)) dv/tb/dma/tb_dma_backlog.sv --top tb_dma_backlog \
	  -GLANES=$$(LANES_$(2)) -GUNITS=$$(UNITS_$(2)) +latency=480 +events=12 +beams=$(3) +outputs=$(4) \
	  +groups=$(5) +rated=$(6) $(7))
endef

$(eval $(call DMA_BACKLOG_CASE,32x288_large,large,32,288,2,1,))
$(eval $(call DMA_BACKLOG_CASE,32x200_large,large,32,200,2,0,))
$(eval $(call DMA_BACKLOG_CASE,16x144_small,small,16,144,2,1,))
$(eval $(call DMA_BACKLOG_CASE,16x112_small,small,16,112,2,0,))
$(eval $(call DMA_BACKLOG_CASE,sum_32x288_large,large,32,288,2,1,+accumulate))
$(eval $(call DMA_BACKLOG_CASE,sum_32x200_large,large,32,200,2,0,+accumulate))
$(eval $(call DMA_BACKLOG_CASE,sum_16x144_small,small,16,144,2,1,+accumulate))
$(eval $(call DMA_BACKLOG_CASE,sum_16x112_small,small,16,112,2,0,+accumulate))
$(eval $(call DMA_BACKLOG_CASE,sum_8x136_large,large,8,136,8,1,+accumulate))
$(eval $(call DMA_BACKLOG_CASE,sum_8x112_large,large,8,112,8,0,+accumulate))

# Reads and bursts leave right after the response they wait for, and a plain
# event is not held behind an earlier event's waiting reads
UNIT_TESTS += dma_prompt_release_large dma_prompt_release_small

run-dma_prompt_release_%:
	$(call run_test,dma_prompt_release_$*,$(call DMA_SIM,$*,480) +case=prompt_release)

# Around the completion of a segment, checked at the ports: drops swept over
# the cycles after an event's last output, a later event's bursts held behind
# an earlier write of the same words, and segments of one word or one value
UNIT_TESTS += dma_drop_sweep_large dma_drop_sweep_small dma_drop_together_large dma_drop_together_small \
  dma_hold_sweep_large dma_hold_sweep_small dma_one_word_segments_large dma_one_word_segments_small

run-dma_drop_sweep_%:
	$(call run_test,dma_drop_sweep_$*,$(call DMA_SIM,$*,480) +case=drop_sweep)

run-dma_drop_together_%:
	$(call run_test,dma_drop_together_$*,$(call DMA_SIM,$*,480) +case=drop_together)

run-dma_hold_sweep_%:
	$(call run_test,dma_hold_sweep_$*,$(call DMA_SIM,$*,64) +case=hold_sweep)

run-dma_one_word_segments_%:
	$(call run_test,dma_one_word_segments_$*,$(call DMA_SIM,$*,64) +case=one_word_segments)
