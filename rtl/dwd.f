+incdir+include
dwd_ram_sp.v
dwd_ram_1r1w.v
dwd_fifo.v
dwd_tag_fifo.v
dwd_compressor_4to2.v
dwd_sqrt_unit.v
dwd_regs.v
dwd_seq_fetch.v
dwd_seq_flags.v
dwd_seq_status.v
dwd_seq.v
dwd_ingest_trim.v
dwd_ingest_pack.v
dwd_ingest.v
dwd_arrival_tracker.v
dwd_chmem_bank.v
dwd_chmem.v
dwd_planner_rows.v
dwd_planner_virtual.v
dwd_planner_issue.v
dwd_block_planner.v
dwd_add_select.v
dwd_span_step.v
dwd_span_queue.v
dwd_delay_pair.v
dwd_near_store.v
dwd_span_scheduler.v
dwd_delay_stepper.v
dwd_focus_convert.v
dwd_focus_delay.v
dwd_focus_divider.v
dwd_focus_mult.v
dwd_focus_eval.v
dwd_sqrt_pool.v
dwd_focus.v
dwd_apod_conv.v
dwd_apod_recip.v
dwd_apod_bit_length.v
dwd_apod_beam.v
dwd_apod_tx.v
dwd_apod_beam_sets.v
dwd_apod_pair.v
dwd_apod_stepper.v
dwd_apod_tables.v
dwd_apod_walk.v
dwd_apod.v
dwd_window_lane.v
dwd_window_prep.v
dwd_window_header.v
dwd_window_bank.v
dwd_coef_table.v
dwd_lane.v
dwd_lane_sum.v
dwd_tile_acc.v
dwd_drain_weight.v
dwd_beam_unit.v
dwd_iq_saturate.v
dwd_sine_table.v
dwd_iq_fir_table.v
dwd_iq_demod.v
dwd_dma_queue.v
dwd_dma_bank.v
dwd_dma_stage.v
dwd_dma_pack.v
dwd_dma_hazard.v
dwd_dma_order.v
dwd_dma_send.v
dwd_dma_events.v
dwd_dma.v
dwd_axi_master.v
dwd_event_fields.v
dwd_top.v
