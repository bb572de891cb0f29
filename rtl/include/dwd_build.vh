// Build-derived sizes, included inside modules that take LANES and UNITS
localparam integer GROUPS_MAX   = (LANES == 16) ? 16 : 8;
localparam integer CHANNELS_MAX = LANES * GROUPS_MAX;
localparam integer BEAMS_MAX    = UNITS * 4;
localparam integer SQRT_UNITS   = UNITS;
localparam integer GROUP_W      = (LANES == 16) ? 4 : 3;
localparam integer CHANNEL_W    = (LANES == 16) ? 8 : 6;
localparam integer LANE_W       = (LANES == 16) ? 4 : 3;
localparam integer UNIT_W       = (UNITS == 8) ? 3 : 2;
localparam integer BEAM_W       = (UNITS == 8) ? 5 : 4;
localparam integer STREAM_W     = LANES * 16;
localparam integer BANK_WORDS   = GROUPS_MAX * 512;
localparam integer BANK_ADDR_W  = (LANES == 16) ? 13 : 12;
localparam integer STAGE_SLOTS  = (LANES == 16) ? 64 : 32;
localparam integer PAIRS        = LANES * UNITS;
