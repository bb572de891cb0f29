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
lint_off -rule UNUSEDSIGNAL -file "*dwd_dma.v" -match "*'hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_dma.v" -match "*'line_addr'*"
// The low quotient bits of the output count are fraction
lint_off -rule UNUSEDSIGNAL -file "*dwd_dma.v" -match "*count_product*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_dma.v" -match "*output_count_m1*"

// The fire is watched by the checker only; container bits 15:14 and the
// upper table address bits are unused by design
lint_off -rule UNUSEDSIGNAL -file "*dwd_ingest.v" -match "*'tx_fire'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_ingest.v" -match "*'s_axis_tdata'*"
lint_off -rule UNUSEDSIGNAL -file "*dwd_ingest.v" -match "*'tbl_addr'*"
