-F ../rtl/dwd.f
checkers/dwd_seq_checker.sv
checkers/dwd_regs_checker.sv
checkers/dwd_ingest_checker.sv
checkers/dwd_chmem_checker.sv
checkers/dwd_focus_checker.sv
checkers/dwd_drop_monitor.sv
checkers/dwd_stepper_checker.sv
checkers/dwd_apod_checker.sv
checkers/dwd_window_bank_checker.sv
checkers/dwd_lane_checker.sv
checkers/dwd_beam_unit_checker.sv
checkers/dwd_tile_acc_checker.sv
checkers/dwd_tile_acc_properties.sv
checkers/dwd_drain_weight_checker.sv
checkers/dwd_tracker_properties.sv
checkers/dwd_iq_demod_checker.sv
checkers/dwd_axi_master_checker.sv
checkers/dwd_dma_checker.sv
checkers/dwd_fifo_checker.sv
checkers/dwd_top_checker.sv
checkers/dwd_perf_monitor.sv
checkers/dwd_planner_perf_monitor.sv
checkers/dwd_stepper_perf_monitor.sv
