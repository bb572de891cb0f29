// Trim stage of the channel ingest. Each turn reads the trim words of its
// group, subtracts the offset, scales by the gain with rounding and saturates
// to 16 bits, and muted channels give zero. The capture fields of the turn
// travel with it, so the packing stage sees them four cycles later. We also
// keep the trim, mute and saturation tables here and answer the table bus.

`include "dwd_defs.vh"

module dwd_ingest_trim #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // table bus, channel part of the address
    input  wire                                 tbl_valid,
    input  wire [                          2:0] tbl_table,
    input  wire                                 tbl_bank,
    input  wire [((LANES == 16) ? 8 : 6) - 1:0] tbl_channel,
    input  wire                                 tbl_write,
    input  wire [                         31:0] tbl_wdata,
    output reg                                  tbl_ready_ingest,
    output reg  [                         31:0] tbl_rdata_ingest,

    // turn from the framing stage
    input wire                                 turn,
    input wire                                 turn_bank,
    input wire [((LANES == 16) ? 4 : 3) - 1:0] turn_group,
    input wire [         `DWD_ADC_W*LANES-1:0] turn_data,
    input wire [                          1:0] turn_position,
    input wire                                 turn_first,
    input wire [               `DWD_TAG_W-1:0] turn_tag,
    input wire [                          4:0] turn_groups,
    input wire [                          4:0] turn_expect,
    input wire                                 sample_close,
    input wire [                          1:0] close_phase,
    input wire                                 close,
    input wire                                 close_some,
    input wire [                          1:0] close_last,

    // trimmed turn to the packing stage
    output reg                                 t4_turn,
    output reg [((LANES == 16) ? 4 : 3) - 1:0] t4_group,
    output reg [                          1:0] t4_position,
    output reg                                 t4_first,
    output reg [               `DWD_TAG_W-1:0] t4_tag,
    output reg [                          4:0] t4_groups,
    output reg [      `DWD_SAMPLE_W*LANES-1:0] t4_value,
    output reg                                 t4_sample_close,
    output reg [                          1:0] t4_close_phase,
    output reg [                          4:0] t4_expect,
    output reg                                 t4_close,
    output reg                                 t4_close_some,
    output reg [                          1:0] t4_close_last
);

  `include "dwd_build.vh"

  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer ADC_W = `DWD_ADC_W;
  localparam integer SAMPLE_W = `DWD_SAMPLE_W;
  localparam integer DIFF_W = 17;
  localparam integer PRODUCT_W = 34;
  localparam integer MUTE_WORD_W = (LANES == 16) ? 3 : 1;

  localparam [2:0] TABLE_TRIM = `DWD_TABLE_TRIM;
  localparam [2:0] TABLE_MUTE = `DWD_TABLE_MUTE;
  localparam [2:0] TABLE_SATURATION = `DWD_TABLE_SATURATION;

  integer g;
  integer c;
  genvar lane;
  genvar bank;

  // trim tables, one small RAM per bank and lane
  wire               table_mine = tbl_valid && ((tbl_table == TABLE_TRIM) ||
      (tbl_table == TABLE_MUTE) || (tbl_table == TABLE_SATURATION));
  reg table_wait_reg;
  wire table_go = table_mine && !table_wait_reg && !tbl_ready_ingest;
  wire [LANE_W-1:0] table_lane = tbl_channel[LANE_W-1:0];
  wire [GROUP_W-1:0] table_group = tbl_channel[CHANNEL_W-1:LANE_W];
  wire [CHANNEL_W-1:0] table_channel = tbl_channel;
  wire [MUTE_WORD_W-1:0] table_mute_word = tbl_channel[MUTE_WORD_W-1:0];
  wire trim_write = table_go && tbl_write && (tbl_table == TABLE_TRIM);
  wire [1:0] datapath_read;
  wire [1:0] table_read;
  wire [32*LANES-1:0] trim_data[0:1];

  assign datapath_read[0] = turn && !turn_bank;
  assign datapath_read[1] = turn && turn_bank;
  assign table_read[0] = table_go && !tbl_write && (tbl_table == TABLE_TRIM) && !tbl_bank &&
      !datapath_read[0];
  assign table_read[1] = table_go && !tbl_write && (tbl_table == TABLE_TRIM) && tbl_bank &&
      !datapath_read[1];

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_trim_bank
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_trim_lane
        dwd_ram_1r1w #(
            .WIDTH (32),
            .DEPTH (GROUPS_MAX),
            .ADDR_W(GROUP_W)
        ) u_trim (
            .clk    (clk),
            .rd_en  (datapath_read[bank] || table_read[bank]),
            .rd_addr(datapath_read[bank] ? turn_group : table_group),
            .rd_data(trim_data[bank][32*lane+:32]),
            .wr_en  (trim_write && (tbl_bank == bank) && (table_lane == lane)),
            .wr_addr(table_group),
            .wr_data(tbl_wdata)
        );
      end
    end
  endgenerate

  // mute map and saturation counters
  reg [CHANNELS_MAX-1:0] mute_reg[0:1];
  reg [16*CHANNELS_MAX-1:0] saturation_reg;
  wire mute_write = table_go && tbl_write && (tbl_table == TABLE_MUTE);
  wire saturation_clear = table_go && tbl_write && (tbl_table == TABLE_SATURATION);

  always @(posedge clk) begin
    if (mute_write) begin
      mute_reg[tbl_bank][32*table_mute_word+:32] <= tbl_wdata;
    end
  end

  // table bus answers
  reg table_read_bank_reg;
  reg [LANE_W-1:0] table_read_lane_reg;
  wire [31:0] trim_answer = trim_data[table_read_bank_reg][32*table_read_lane_reg+:32];

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_ready_ingest    <= 1'b0;
      tbl_rdata_ingest    <= 32'd0;
      table_wait_reg      <= 1'b0;
      table_read_bank_reg <= 1'b0;
      table_read_lane_reg <= {LANE_W{1'b0}};
    end else begin
      tbl_ready_ingest <= 1'b0;
      if (table_wait_reg) begin
        table_wait_reg   <= 1'b0;
        tbl_ready_ingest <= 1'b1;
        tbl_rdata_ingest <= trim_answer;
      end else if (table_go) begin
        if (tbl_write) begin
          tbl_ready_ingest <= 1'b1;
          tbl_rdata_ingest <= 32'd0;
        end else if (tbl_table == TABLE_MUTE) begin
          tbl_ready_ingest <= 1'b1;
          tbl_rdata_ingest <= mute_reg[tbl_bank][32*table_mute_word+:32];
        end else if (tbl_table == TABLE_SATURATION) begin
          tbl_ready_ingest <= 1'b1;
          tbl_rdata_ingest <= {16'd0, saturation_reg[16*table_channel+:16]};
        end else if (table_read[tbl_bank]) begin
          table_wait_reg      <= 1'b1;
          table_read_bank_reg <= tbl_bank;
          table_read_lane_reg <= table_lane;
        end
      end
    end
  end

  // turn pipeline: trim read, difference, product, round and saturate
  reg                   t1_turn_reg;
  reg [    GROUP_W-1:0] t1_group_reg;
  reg [            1:0] t1_position_reg;
  reg                   t1_first_reg;
  reg [      TAG_W-1:0] t1_tag_reg;
  reg [            4:0] t1_groups_reg;
  reg                   t1_bank_reg;
  reg [ADC_W*LANES-1:0] t1_data_reg;
  reg                   t1_sample_close_reg;
  reg [            1:0] t1_close_phase_reg;
  reg [            4:0] t1_expect_reg;
  reg                   t1_close_reg;
  reg                   t1_close_some_reg;
  reg [            1:0] t1_close_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_turn_reg         <= 1'b0;
      t1_sample_close_reg <= 1'b0;
      t1_close_reg        <= 1'b0;
    end else begin
      t1_turn_reg         <= turn;
      t1_sample_close_reg <= sample_close;
      t1_close_reg        <= close;
    end
  end

  always @(posedge clk) begin
    t1_group_reg       <= turn_group;
    t1_position_reg    <= turn_position;
    t1_first_reg       <= turn_first;
    t1_tag_reg         <= turn_tag;
    t1_groups_reg      <= turn_groups;
    t1_bank_reg        <= turn_bank;
    t1_data_reg        <= turn_data;
    t1_close_phase_reg <= close_phase;
    t1_expect_reg      <= turn_expect;
    t1_close_some_reg  <= close_some;
    t1_close_last_reg  <= close_last;
  end

  reg                     t2_turn_reg;
  reg  [     GROUP_W-1:0] t2_group_reg;
  reg  [             1:0] t2_position_reg;
  reg                     t2_first_reg;
  reg  [       TAG_W-1:0] t2_tag_reg;
  reg  [             4:0] t2_groups_reg;
  reg  [DIFF_W*LANES-1:0] t2_diff_reg;
  reg  [    16*LANES-1:0] t2_gain_reg;
  reg  [       LANES-1:0] t2_mute_reg;
  reg                     t2_sample_close_reg;
  reg  [             1:0] t2_close_phase_reg;
  reg  [             4:0] t2_expect_reg;
  reg                     t2_close_reg;
  reg                     t2_close_some_reg;
  reg  [             1:0] t2_close_last_reg;

  wire [    32*LANES-1:0] t1_trim = trim_data[t1_bank_reg];
  wire [CHANNELS_MAX-1:0] t1_mute_map = mute_reg[t1_bank_reg];
  wire [       LANES-1:0] t1_mute = t1_mute_map[LANES*t1_group_reg+:LANES];
  wire [DIFF_W*LANES-1:0] t1_diff;
  wire [    16*LANES-1:0] t1_gain;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_diff
      wire signed [DIFF_W-1:0] sample = {
        {(DIFF_W - ADC_W) {t1_data_reg[ADC_W*lane+ADC_W-1]}}, t1_data_reg[ADC_W*lane+:ADC_W]
      };
      wire signed [DIFF_W-1:0] offset = {t1_trim[32*lane+15], t1_trim[32*lane+:16]};
      assign t1_diff[DIFF_W*lane+:DIFF_W] = sample - offset;
      assign t1_gain[16*lane+:16] = t1_trim[32*lane+16+:16];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      t2_turn_reg         <= 1'b0;
      t2_sample_close_reg <= 1'b0;
      t2_close_reg        <= 1'b0;
    end else begin
      t2_turn_reg         <= t1_turn_reg;
      t2_sample_close_reg <= t1_sample_close_reg;
      t2_close_reg        <= t1_close_reg;
    end
  end

  always @(posedge clk) begin
    t2_group_reg       <= t1_group_reg;
    t2_position_reg    <= t1_position_reg;
    t2_first_reg       <= t1_first_reg;
    t2_tag_reg         <= t1_tag_reg;
    t2_groups_reg      <= t1_groups_reg;
    t2_diff_reg        <= t1_diff;
    t2_gain_reg        <= t1_gain;
    t2_mute_reg        <= t1_mute;
    t2_close_phase_reg <= t1_close_phase_reg;
    t2_expect_reg      <= t1_expect_reg;
    t2_close_some_reg  <= t1_close_some_reg;
    t2_close_last_reg  <= t1_close_last_reg;
  end

  reg                        t3_turn_reg;
  reg  [        GROUP_W-1:0] t3_group_reg;
  reg  [                1:0] t3_position_reg;
  reg                        t3_first_reg;
  reg  [          TAG_W-1:0] t3_tag_reg;
  reg  [                4:0] t3_groups_reg;
  reg  [PRODUCT_W*LANES-1:0] t3_product_reg;
  reg  [          LANES-1:0] t3_mute_reg;
  reg                        t3_sample_close_reg;
  reg  [                1:0] t3_close_phase_reg;
  reg  [                4:0] t3_expect_reg;
  reg                        t3_close_reg;
  reg                        t3_close_some_reg;
  reg  [                1:0] t3_close_last_reg;

  wire [PRODUCT_W*LANES-1:0] t2_product;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_product
      wire signed [DIFF_W-1:0] diff = t2_diff_reg[DIFF_W*lane+:DIFF_W];
      wire signed [16:0] gain = {1'b0, t2_gain_reg[16*lane+:16]};
      assign t2_product[PRODUCT_W*lane+:PRODUCT_W] = diff * gain;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      t3_turn_reg         <= 1'b0;
      t3_sample_close_reg <= 1'b0;
      t3_close_reg        <= 1'b0;
    end else begin
      t3_turn_reg         <= t2_turn_reg;
      t3_sample_close_reg <= t2_sample_close_reg;
      t3_close_reg        <= t2_close_reg;
    end
  end

  always @(posedge clk) begin
    t3_group_reg       <= t2_group_reg;
    t3_position_reg    <= t2_position_reg;
    t3_first_reg       <= t2_first_reg;
    t3_tag_reg         <= t2_tag_reg;
    t3_groups_reg      <= t2_groups_reg;
    t3_product_reg     <= t2_product;
    t3_mute_reg        <= t2_mute_reg;
    t3_close_phase_reg <= t2_close_phase_reg;
    t3_expect_reg      <= t2_expect_reg;
    t3_close_some_reg  <= t2_close_some_reg;
    t3_close_last_reg  <= t2_close_last_reg;
  end

  reg  [         LANES-1:0] t4_clip;

  wire [SAMPLE_W*LANES-1:0] t3_value;
  wire [         LANES-1:0] t3_clip;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round
      wire signed [PRODUCT_W-1:0] rounded = $signed(
          t3_product_reg[PRODUCT_W*lane+:PRODUCT_W]
      ) + $signed(
          {{(PRODUCT_W - 12) {1'b0}}, 12'd2048}
      );
      wire signed [PRODUCT_W-1:0] shifted = rounded >>> 12;
      wire high = (shifted > $signed(34'sd32767));
      wire low = (shifted < $signed(-34'sd32768));
      wire [SAMPLE_W-1:0] saturated = high ? 16'h7FFF : (low ? 16'h8000 : shifted[15:0]);
      assign t3_value[SAMPLE_W*lane+:SAMPLE_W] = t3_mute_reg[lane] ? 16'd0 : saturated;
      assign t3_clip[lane] = (high || low) && !t3_mute_reg[lane];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      t4_turn         <= 1'b0;
      t4_sample_close <= 1'b0;
      t4_close        <= 1'b0;
    end else begin
      t4_turn         <= t3_turn_reg;
      t4_sample_close <= t3_sample_close_reg;
      t4_close        <= t3_close_reg;
    end
  end

  always @(posedge clk) begin
    t4_group       <= t3_group_reg;
    t4_position    <= t3_position_reg;
    t4_first       <= t3_first_reg;
    t4_tag         <= t3_tag_reg;
    t4_groups      <= t3_groups_reg;
    t4_value       <= t3_value;
    t4_clip        <= t3_clip;
    t4_close_phase <= t3_close_phase_reg;
    t4_expect      <= t3_expect_reg;
    t4_close_some  <= t3_close_some_reg;
    t4_close_last  <= t3_close_last_reg;
  end

  // saturation counters
  always @(posedge clk) begin
    if (!rst_n) begin
      saturation_reg <= {16 * CHANNELS_MAX{1'b0}};
    end else begin
      for (g = 0; g < GROUPS_MAX; g = g + 1) begin
        for (c = 0; c < LANES; c = c + 1) begin
          if (saturation_clear && (table_group == g[GROUP_W-1:0]) &&
              (table_lane == c[LANE_W-1:0])) begin
            saturation_reg[16*(g*LANES+c)+:16] <= 16'd0;
          end else if (t4_turn && (t4_group == g[GROUP_W-1:0]) && t4_clip[c] &&
                       (saturation_reg[16*(g*LANES+c)+:16] != 16'hFFFF)) begin
            saturation_reg[16*(g*LANES+c)+:16] <= saturation_reg[16*(g*LANES+c)+:16] + 16'd1;
          end
        end
      end
    end
  end

endmodule
