`verilator_config
// Waivers for the lint target. Each carries its reason.

// Build sizes are shared by every module, and each module uses only some
lint_off -rule UNUSEDPARAM -file "*" -match "*'GROUPS_MAX'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'CHANNELS_MAX'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'BEAMS_MAX'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'SQRT_UNITS'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'GROUP_W'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'CHANNEL_W'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'LANE_W'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'UNIT_W'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'BEAM_W'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'STREAM_W'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'BANK_WORDS'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'BANK_ADDR_W'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'STAGE_SLOTS'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*'PAIRS'*"

// Status outputs of shared leaf modules (FIFO level, ready of a queue sized
// never to fill) are left open where the user has no need for them
lint_off -rule PINCONNECTEMPTY

// Header and address ports carry whole words, and each reader uses some fields
lint_off -rule UNUSEDSIGNAL -file "*dwd_dma_events.v" -match "*'hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_dma.v" -match "*'line_addr'*"
// The low quotient bits of the output count are fraction
lint_off -rule UNUSEDSIGNAL -file "*dwd_dma_events.v" -match "*count_product*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_dma_events.v" -match "*output_count_m1*"

// The fire is watched by the checker only; container bits 15:14 and the
// upper table address bits are unused by design
lint_off -rule UNUSEDSIGNAL -file "*dwd_ingest.v" -match "*'tx_fire'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_ingest.v" -match "*'s_axis_tdata'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_ingest.v" -match "*'tbl_addr'*"
// Focusing generator: words and products of which only some bits are used
lint_off -rule UNUSEDSIGNAL -file "*dwd_block_planner.v" -match "*'hdr_*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_block_planner.v" -match "*'beam_words'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_block_planner.v" -match "*'beams_m1'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_block_planner.v" -match "*'groups_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_planner_issue.v" -match "*'hdr_*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_planner_issue.v" -match "*'beam_words'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_planner_issue.v" -match "*'beam_index'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_focus.v" -match "*'tbl_wdata'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_focus.v" -match "*'table_element'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_focus.v" -match "*'elem_group'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_focus.v" -match "*'beam_index_wide'*"
// Fraction bits dropped by the rounding and scaling the chapter defines
lint_off -rule UNUSEDSIGNAL -file "*dwd_focus_eval.v"
lint_off -rule UNUSEDSIGNAL -file "*dwd_focus_convert.v" -match "*'x?_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_focus_mult.v"
lint_off -rule UNUSEDSIGNAL -file "*dwd_span_step.v" -match "*'biased'*"
// Read by the bound checker and the stepper's monitor only
lint_off -rule UNUSEDSIGNAL -file "*dwd_span_scheduler.v" -match "*'flight_full'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_span_scheduler.v" -match "*'head_rounds_in'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_near_store.v" -match "*'extension_room'*"
// Pool units run in step, unit 0 speaks for all
lint_off -rule UNUSEDSIGNAL -file "*dwd_sqrt_pool.v"

// Apodization generator. Header, beam and table words arrive whole, and the
// generator reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod.v" -match "*'hdr_*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_beam_sets.v" -match "*'beam_rd_data'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_tables.v" -match "*'tbl_addr'*"
// Counts and indices are declared for the large build and the small build
// reads fewer bits, and the converted minimum half-width is never negative
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod.v" -match "*'groups_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_walk.v" -match "*'last_beam'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_walk.v" -match "*'pair_group_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod.v" -match "*'min_half12'*"
// Products and sums are formed at full width and the fixed-point result is a
// slice of them, as in the arithmetic of the apodization chapter
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_conv.v" -match "*'full_product'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_beam.v" -match "*'point_*_3_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_beam.v" -match "*'normal_*'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_pair.v" -match "*'turn*'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_pair.v" -match "*'element_h*'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_pair.v" -match "*'step_sum*'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_pair.v" -match "*'shifted_scaled'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_pair.v" -match "*'rounded'*"
// Only the sign of the acceptance sum at the block end is needed
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_pair.v" -match "*'accept_end'*"
// The last divider stage passes on only its quotient, and the remainder of a
// restoring step fits 18 bits
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_recip.v" -match "*'divisor_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_recip.v" -match "*'remainder_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_recip.v" -match "*'quotient_in'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_apod_recip.v" -match "*_rest'*"
