# Mutation runs of the unit tests

RTL_DIR      ?= rtl
MUTANTS_DIR  ?= $(BUILD_DIR)/mutants
MUTANTS_JOBS ?= 4
MUTANTS_ARGS ?=

mutants:
	$(if $(SIM_BUILD),,$(error SIM_BUILD, a simulator command that only builds, is not set))
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --waivers dv/mutants/waivers.tsv \
	  --proofs dv/mutants/equivalence/proofs.tsv --added dv/mutants/added_tests.tsv --rtl $(RTL_DIR) --build $(MUTANTS_DIR) \
	  --build-sim "$(SIM_BUILD)" --rtl-list $(notdir $(RTL_LIST)) --top $(TOP) --jobs $(MUTANTS_JOBS) $(MUTANTS_ARGS)

# Draws, one per unit, each run once when the unit's own tests first pass.
# A later draw for the same unit takes a new seed and --add.
MUTANTS_SHARE_tile_acc   := 1
MUTANTS_CONTROL_tile_acc := 0
MUTANTS_SEED_tile_acc    := 1
MUTANTS_TESTS_tile_acc   := tile_acc_large tile_acc_small
MUTANTS_FILES_tile_acc   := rtl/dwd_tile_acc.v rtl/dwd_drain_weight.v

MUTANTS_SHARE_seq   := 5
MUTANTS_CONTROL_seq := 3
MUTANTS_SEED_seq    := 1
MUTANTS_TESTS_seq   := seq_large seq_small
MUTANTS_FILES_seq   := rtl/dwd_seq.v rtl/dwd_seq_fetch.v rtl/dwd_seq_flags.v rtl/dwd_seq_status.v \
  rtl/dwd_regs.v rtl/dwd_axi_master.v

MUTANTS_SHARE_chmem   := 1
MUTANTS_CONTROL_chmem := 1
MUTANTS_SEED_chmem    := 1
MUTANTS_TESTS_chmem   := chmem_large chmem_small
MUTANTS_FILES_chmem   := rtl/dwd_chmem.v rtl/dwd_chmem_bank.v rtl/dwd_arrival_tracker.v

MUTANTS_SHARE_dma   := 2
MUTANTS_CONTROL_dma := 1
MUTANTS_SEED_dma    := 1
# Redrawn once for one control row with seed 2 when the line of M008 went
MUTANTS_TESTS_dma   := dma_large dma_small dma_large_slow
MUTANTS_FILES_dma   := rtl/dwd_dma.v rtl/dwd_dma_stage.v rtl/dwd_dma_pack.v rtl/dwd_dma_order.v \
  rtl/dwd_dma_events.v rtl/dwd_dma_bank.v rtl/dwd_dma_queue.v rtl/dwd_dma_hazard.v rtl/dwd_dma_send.v

MUTANTS_SHARE_ingest   := 2
MUTANTS_CONTROL_ingest := 1
MUTANTS_SEED_ingest    := 1
MUTANTS_TESTS_ingest   := chmem_large chmem_small
MUTANTS_FILES_ingest   := rtl/dwd_ingest.v rtl/dwd_ingest_trim.v rtl/dwd_ingest_pack.v

MUTANTS_SHARE_window_bank   := 3
MUTANTS_CONTROL_window_bank := 2
MUTANTS_SEED_window_bank    := 1
# Redrawn once for one datapath row with seed 2 when the line of M014 went,
# and with seed 3 when the line of M037 went
MUTANTS_TESTS_window_bank   := $(foreach s,random utilization overrun,$(foreach b,large small,window_$(s)_$(b)))
MUTANTS_FILES_window_bank   := rtl/dwd_window_prep.v rtl/dwd_window_lane.v rtl/dwd_window_header.v rtl/dwd_window_bank.v

MUTANTS_SHARE_apod   := 6
MUTANTS_CONTROL_apod := 3
MUTANTS_SEED_apod    := 1
# Redrawn once for one control row with seed 2 when the line of M016 went,
# and with seed 3 when the line of M015 went
MUTANTS_TESTS_apod   := apod_large apod_small
MUTANTS_FILES_apod   := rtl/dwd_apod.v rtl/dwd_apod_beam.v rtl/dwd_apod_beam_sets.v \
  rtl/dwd_apod_conv.v rtl/dwd_apod_pair.v rtl/dwd_apod_recip.v rtl/dwd_apod_stepper.v \
  rtl/dwd_apod_tables.v rtl/dwd_apod_walk.v rtl/dwd_apod_tx.v rtl/dwd_apod_bit_length.v

MUTANTS_SHARE_focus   := 6
MUTANTS_CONTROL_focus := 3
MUTANTS_SEED_focus    := 1
# Redrawn once for two datapath rows with seed 2 when the lines of M026 and
# M031 went
MUTANTS_TESTS_focus   := focus-small focus-large
MUTANTS_FILES_focus   := rtl/dwd_focus.v rtl/dwd_block_planner.v rtl/dwd_planner_issue.v \
  rtl/dwd_planner_rows.v rtl/dwd_sqrt_pool.v rtl/dwd_sqrt_unit.v rtl/dwd_delay_stepper.v \
  rtl/dwd_focus_eval.v rtl/dwd_focus_mult.v rtl/dwd_focus_delay.v rtl/dwd_focus_divider.v \
  rtl/dwd_focus_convert.v rtl/dwd_tag_fifo.v rtl/dwd_span_scheduler.v rtl/dwd_span_queue.v \
  rtl/dwd_near_store.v rtl/dwd_span_step.v rtl/dwd_add_select.v rtl/dwd_delay_pair.v \
  rtl/dwd_planner_virtual.v

# Lane, beam unit and IQ demodulator are reached only through the top-level
# cases. Their lines do not change with the build, so one build is run.
MUTANTS_SHARE_lane   := 1
MUTANTS_CONTROL_lane := 0
MUTANTS_SEED_lane    := 1
MUTANTS_TESTS_lane   := top_plane_rf_small
MUTANTS_FILES_lane   := rtl/dwd_lane.v rtl/dwd_coef_table.v

# The beam unit has no datapath line of its own, so its one row is control
MUTANTS_SHARE_beam_unit   := 1
MUTANTS_CONTROL_beam_unit := 1
MUTANTS_SEED_beam_unit    := 1
MUTANTS_TESTS_beam_unit   := top_plane_rf_small
MUTANTS_FILES_beam_unit   := rtl/dwd_beam_unit.v

MUTANTS_SHARE_iq_demod   := 2
MUTANTS_CONTROL_iq_demod := 1
MUTANTS_SEED_iq_demod    := 1
MUTANTS_TESTS_iq_demod   := top_iq_compound_small
MUTANTS_FILES_iq_demod   := rtl/dwd_iq_demod.v rtl/dwd_iq_saturate.v rtl/dwd_iq_fir_table.v

mutants-draw-%:
	python3 dv/mutants/draw.py --unit $* --share $(MUTANTS_SHARE_$*) \
	  --control $(MUTANTS_CONTROL_$*) --seed $(MUTANTS_SEED_$*) --tests "$(MUTANTS_TESTS_$*)" \
	  --table dv/mutants/mutants.tsv $(MUTANTS_FILES_$*)

# Draws on the lines that retrospective transmit focusing added or changed
# since the release tree, one per unit with --add, run against the tests
# written for the feature
MUTANTS_RTB_BASE           := 52e7e66
MUTANTS_RTB_SEED           := 11
MUTANTS_RTB_SHARE_focus    := 3
MUTANTS_RTB_CONTROL_focus  := 2
MUTANTS_RTB_TESTS_focus    := focus-rtb-small focus-rtb-large focus_virtual-small focus_virtual-large
MUTANTS_RTB_SHARE_apod     := 3
MUTANTS_RTB_CONTROL_apod   := 2
MUTANTS_RTB_TESTS_apod     := apod_rtb_large apod_rtb_small
MUTANTS_RTB_SHARE_tile_acc    := 2
MUTANTS_RTB_CONTROL_tile_acc  := 1
MUTANTS_RTB_TESTS_tile_acc    := tile_acc_large tile_acc_small
MUTANTS_RTB_SHARE_window_bank   := 1
MUTANTS_RTB_CONTROL_window_bank := 1
MUTANTS_RTB_TESTS_window_bank   := window_random_large window_random_small
# The DMA's changed lines hold no datapath arithmetic
MUTANTS_RTB_SHARE_dma      := 2
MUTANTS_RTB_CONTROL_dma    := 2
MUTANTS_RTB_TESTS_dma      := $(foreach t,per_beam write_after_write partial_overlap drop_chain,dma_$(t)_large dma_$(t)_small)
MUTANTS_RTB_SHARE_seq      := 2
MUTANTS_RTB_CONTROL_seq    := 1
MUTANTS_RTB_TESTS_seq      := seq_large seq_small

mutants-draw-rtb-%:
	python3 dv/mutants/draw.py --unit $* --share $(MUTANTS_RTB_SHARE_$*) \
	  --control $(MUTANTS_RTB_CONTROL_$*) --seed $(MUTANTS_RTB_SEED) --tests "$(MUTANTS_RTB_TESTS_$*)" \
	  --changed-since $(MUTANTS_RTB_BASE) --add --table dv/mutants/mutants.tsv $(MUTANTS_FILES_$*)

.PHONY: mutants
