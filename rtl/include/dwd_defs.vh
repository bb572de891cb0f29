// Dwight-DAS shared widths, fields and codes
`ifndef DWD_DEFS_VH
`define DWD_DEFS_VH

// Sample path
`define DWD_ADC_W              14
`define DWD_SAMPLE_W           16
`define DWD_WORD_W             64
`define DWD_SAMPLES_PER_WORD   4
`define DWD_RING_WORDS         512
`define DWD_RING_WORD_W        9
`define DWD_RING_SAMPLES       2048
`define DWD_WORD_SEQ_W         16
`define DWD_SAMPLE_INDEX_W     17

// Geometry and coefficients
`define DWD_DELAY_W            20
`define DWD_DELAY_FRAC_W       4
`define DWD_DELAY_INT_W        16
`define DWD_WEIGHT_W           16
`define DWD_COEF_W             16
`define DWD_FIR_TAPS           8
`define DWD_FIR_PHASES         16
`define DWD_WINDOW_SAMPLES     32
`define DWD_MAX_TAP_OFFSET     24
`define DWD_FIR_OUT_W          20
`define DWD_PRODUCT_W          20
`define DWD_SUM_W              28
`define DWD_OUT_W              24
`define DWD_TILE_OUTPUTS       64
`define DWD_TILE_INDEX_W       8
`define DWD_OUTPUT_INDEX_W     14
`define DWD_OUTPUTS_MAX        16384
`define DWD_PASSES_MAX         4
`define DWD_PASS_W             2

// Events
`define DWD_TAG_W              2
`define DWD_EVENTS             4

// External buses
`define DWD_APB_ADDR_W         18
`define DWD_APB_DATA_W         32
`define DWD_AXI_ADDR_W         40
`define DWD_AXI_DATA_W         128
`define DWD_AXI_ID_W           4
`define DWD_AXI_OUTSTANDING    8

// Descriptor slot, bytes
`define DWD_SLOT_BYTES         2048
`define DWD_SLOT_SHIFT         11
`define DWD_HEADER_BYTES       128
`define DWD_BEAM_BYTES         32
`define DWD_BEAM_BASE          'h080
`define DWD_STATUS_OFFSET      'h070

// Descriptor header words (word index within the slot)
`define DWD_HDR_CONTROL        0
`define DWD_HDR_CAPTURE        1
`define DWD_HDR_OUTPUT         2
`define DWD_HDR_TIMING         3
`define DWD_HDR_SCALE          4
`define DWD_HDR_TX_DIRECTION   5
`define DWD_HDR_TX_ORIGIN_X    6
`define DWD_HDR_TX_ORIGIN_Z    7
`define DWD_HDR_TX_SOURCE_X    8
`define DWD_HDR_TX_SOURCE_Z    9
`define DWD_HDR_DELAY_ADJUST   10
`define DWD_HDR_APERTURE       11
`define DWD_HDR_APERTURE_MIN   12
`define DWD_HDR_NCO            13
`define DWD_HDR_GAIN           14
`define DWD_HDR_FOCUS          15
`define DWD_HDR_ZONE           16
`define DWD_HDR_TX_APERTURE    17
`define DWD_HDR_FOCAL_WIDTH    18
`define DWD_HDR_LINE_SPACING   19
`define DWD_HDR_SPACING_GROWTH 20
`define DWD_HDR_WORDS_FETCHED  24
`define DWD_HDR_W              (`DWD_HDR_WORDS_FETCHED * 32)

// CONTROL word fields
`define DWD_CTL_BEAMS          5:0
`define DWD_CTL_GROUPS         10:6
`define DWD_CTL_TX_MODEL       12:11
`define DWD_CTL_IQ             13
`define DWD_CTL_BANK           14
`define DWD_CTL_IRQ            15
`define DWD_CTL_DECIMATION     18:16
`define DWD_CTL_PER_BEAM       19
`define DWD_CTL_SET            21:20
`define DWD_CTL_COMPOUND       31:24

// CAPTURE word fields
`define DWD_CAP_OFFSET         15:0
`define DWD_CAP_LENGTH         31:16

// OUTPUT word fields
`define DWD_OUT_COUNT          13:0
`define DWD_OUT_START          31:16

// TIMING word fields
`define DWD_TIM_CYCLES         5:0
`define DWD_TIM_HOLD           31:16

// GAIN word fields
`define DWD_GAIN_RF            15:0
`define DWD_GAIN_IQ            31:16

// APERTURE word fields
`define DWD_AP_SLOPE           15:0
`define DWD_AP_ACCEPT_COS      31:16

// TX_APERTURE word fields
`define DWD_TXA_SLOPE          15:0
`define DWD_TXA_LINES          21:16

// Transmit models
`define DWD_TX_PLANE           2'd0
`define DWD_TX_FOCUSED         2'd1
`define DWD_TX_DIVERGING       2'd2
`define DWD_TX_VIRTUAL         2'd3

// Beam entry words
`define DWD_BEAM_ORIGIN_X      0
`define DWD_BEAM_ORIGIN_Z      1
`define DWD_BEAM_DIRECTION     2
`define DWD_BEAM_AP_CENTRE     3
`define DWD_BEAM_AP_DRIFT      4
`define DWD_BEAM_LINE_LO       5
`define DWD_BEAM_LINE_HI       6
`define DWD_BEAM_MODE          7
`define DWD_BEAM_ACCUMULATE    0

// Position formats: signed Q7.12 millimetres in 20 bits, direction Q1.15
`define DWD_POS_W              20
`define DWD_POS_FRAC_W         12
`define DWD_DIR_W              16
`define DWD_SCALE_W            26
`define DWD_SCALE_FRAC_W       20

// Event status flags (status record word 0)
`define DWD_ST_DONE            0
`define DWD_ST_INVALID         1
`define DWD_ST_MISSED          2
`define DWD_ST_OVERRUN         3
`define DWD_ST_BUS_ERROR       4
`define DWD_ST_ABORTED         5
`define DWD_ST_FIRE_EARLY      6
`define DWD_ST_RANGE           7
`define DWD_ST_SPREAD          8
`define DWD_ST_COMPOUND_BROKEN 9
`define DWD_ST_FRAMING         10
`define DWD_ST_FLAGS_W         11

// Channel memory read answers
`define DWD_RD_ARRIVED         2'd0
`define DWD_RD_OUTSIDE         2'd1
`define DWD_RD_OVERWRITTEN     2'd2

// Tables and banks
`define DWD_TABLE_ELEMENT      3'd0
`define DWD_TABLE_WINDOW       3'd1
`define DWD_TABLE_FIR          3'd2
`define DWD_TABLE_IQ_FIR       3'd3
`define DWD_TABLE_TRIM         3'd4
`define DWD_TABLE_MUTE         3'd5
`define DWD_TABLE_TX_WINDOW    3'd6
`define DWD_TABLE_SATURATION   3'd7
`define DWD_TABLE_ADDR_W       11
`define DWD_APOD_WINDOW_ENTRIES 256
`define DWD_IQ_TAPS            16
`define DWD_SINE_INDEX_W       10

// Build-derived widths for port lists, where localparams are not yet visible
`define DWD_GROUP_W(lanes)     (((lanes) == 16) ? 4 : 3)
`define DWD_LANE_W(lanes)      (((lanes) == 16) ? 4 : 3)
`define DWD_UNIT_W(units)      (((units) == 8) ? 3 : 2)
`define DWD_BEAM_W(units)      (((units) == 8) ? 5 : 4)

`endif
