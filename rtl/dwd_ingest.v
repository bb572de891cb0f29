// Channel ingest. Beats of the capturing event are trimmed, muted and packed
// four samples of a channel per 64-bit word, and each word goes to its lane's
// bank for one group. Every group of a sample time gets one turn, in order, and
// a turn that completes a word writes it at once. Words that are not complete
// when the beat that should finish them is missing, or when the capture
// closes, wait in a small per-group queue and are written in the next free
// write cycle, so every word of a capture is written in sequence.

`include "dwd_defs.vh"

module dwd_ingest #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // sample stream, bits 15:14 of every sample are ignored
    input wire [                 16*LANES-1:0] s_axis_tdata,
    input wire [((LANES == 16) ? 4 : 3) - 1:0] s_axis_tuser,
    input wire                                 s_axis_tvalid,

    // The ingest learns of a fire from cap_valid one cycle later, so tx_fire
    // itself is only watched by the checker.
    input wire tx_fire,

    // capture control
    input wire                  cap_valid,
    input wire                  cap_start,
    input wire [`DWD_TAG_W-1:0] cap_tag,
    input wire [          15:0] cap_offset,
    input wire [          15:0] cap_length,
    input wire [           4:0] cap_groups,
    input wire                  cap_bank,

    // table bus
    input  wire                         tbl_valid,
    input  wire [                  2:0] tbl_table,
    input  wire                         tbl_bank,
    input  wire [`DWD_TABLE_ADDR_W-1:0] tbl_addr,
    input  wire                         tbl_write,
    input  wire [                 31:0] tbl_wdata,
    output reg                          tbl_ready_ingest,
    output reg  [                 31:0] tbl_rdata_ingest,

    // words to the channel memory
    output reg                                 wr_valid,
    output reg [((LANES == 16) ? 4 : 3) - 1:0] wr_group,
    output reg [                          8:0] wr_slot,
    output reg [               `DWD_TAG_W-1:0] wr_tag,
    output reg [                 64*LANES-1:0] wr_data,

    // capture reports
    output reg                  cap_begin,
    output reg                  cap_end,
    output reg [`DWD_TAG_W-1:0] cap_report_tag,
    output reg [           4:0] cap_report_groups,
    output reg [          15:0] cap_end_samples,
    output reg                  cap_end_early,
    output reg                  cap_framing,
    output reg                  framing_beat
);

  `include "dwd_build.vh"

  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer EVENTS = `DWD_EVENTS;
  localparam integer ADC_W = `DWD_ADC_W;
  localparam integer SAMPLE_W = `DWD_SAMPLE_W;
  localparam integer DIFF_W = 17;
  localparam integer PRODUCT_W = 34;
  localparam integer MUTE_WORD_W = (LANES == 16) ? 3 : 1;

  localparam [2:0] TABLE_TRIM = `DWD_TABLE_TRIM;
  localparam [2:0] TABLE_MUTE = `DWD_TABLE_MUTE;
  localparam [2:0] TABLE_SATURATION = 3'd6;

  // kinds of pending words
  localparam [1:0] KIND_HOLD = 2'd0;
  localparam [1:0] KIND_DEFER = 2'd1;
  localparam [1:0] KIND_ZERO = 2'd2;

  integer g;
  integer c;
  genvar lane;
  genvar bank;

  // stream delay, two stages
  reg                    in_valid_reg;
  reg  [    GROUP_W-1:0] in_user_reg;
  reg  [ADC_W*LANES-1:0] in_data_reg;
  reg                    beat_valid_reg;
  reg  [    GROUP_W-1:0] beat_user_reg;
  reg  [ADC_W*LANES-1:0] beat_data_reg;

  wire [ADC_W*LANES-1:0] stream_samples;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_extract
      assign stream_samples[ADC_W*lane+:ADC_W] = s_axis_tdata[16*lane+:ADC_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      in_valid_reg   <= s_axis_tvalid;
      beat_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    in_user_reg   <= s_axis_tuser;
    in_data_reg   <= stream_samples;
    beat_user_reg <= in_user_reg;
    beat_data_reg <= in_data_reg;
  end

  // capture control, one cycle late to line up with the fire-cycle beat
  reg             cut_reg;
  reg             cut_start_reg;
  reg [TAG_W-1:0] cut_tag_reg;
  reg [     15:0] cut_offset_reg;
  reg [     15:0] cut_length_reg;
  reg [      4:0] cut_groups_reg;
  reg             cut_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_reg        <= 1'b0;
      cut_start_reg  <= 1'b0;
      cut_tag_reg    <= {TAG_W{1'b0}};
      cut_offset_reg <= 16'd0;
      cut_length_reg <= 16'd0;
      cut_groups_reg <= 5'd0;
      cut_bank_reg   <= 1'b0;
    end else begin
      cut_reg        <= cap_valid;
      cut_start_reg  <= cap_start;
      cut_tag_reg    <= cap_tag;
      cut_offset_reg <= cap_offset;
      cut_length_reg <= cap_length;
      cut_groups_reg <= cap_groups;
      cut_bank_reg   <= cap_bank;
    end
  end

  // framing state
  reg run_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [4:0] groups_reg;
  reg bank_reg;
  reg [15:0] length_reg;
  reg [15:0] wait_reg;
  reg window_reg;
  reg [15:0] sample_reg;
  reg [15:0] started_reg;
  reg [4:0] expect_reg;
  reg framing_reg;

  wire [4:0] beat_group = {{(5 - GROUP_W) {1'b0}}, beat_user_reg};
  wire beat = beat_valid_reg && run_reg && !cut_reg;
  wire group_zero = beat && (beat_user_reg == {GROUP_W{1'b0}});
  wire group_active = (beat_group < groups_reg);
  wire next_in_window = (wait_reg == 16'd0) && (started_reg != length_reg);
  wire later_beat = beat && window_reg && group_active && !group_zero;
  wire in_order = later_beat && (beat_group == expect_reg);
  wire out_of_order = later_beat && !in_order;
  wire incomplete = window_reg && (expect_reg != groups_reg);
  wire zero_missing = group_zero && incomplete;
  wire start_turn = group_zero && next_in_window;
  wire turn = start_turn || in_order;
  wire [15:0] turn_sample = start_turn ? started_reg : sample_reg;
  wire last_turn = turn && (beat_group == groups_reg - 5'd1) && (turn_sample == length_reg - 16'd1);
  wire close_late = group_zero && (wait_reg == 16'd0) && (started_reg == length_reg);
  wire close_fire = cut_reg && run_reg;
  wire close = last_turn || close_late || close_fire;
  wire sample_close = (group_zero || close_fire) && incomplete;
  wire [15:0] close_samples = last_turn ? length_reg : started_reg;
  wire begin_now = cut_reg && cut_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg     <= 1'b0;
      tag_reg     <= {TAG_W{1'b0}};
      groups_reg  <= 5'd0;
      bank_reg    <= 1'b0;
      length_reg  <= 16'd0;
      wait_reg    <= 16'd0;
      window_reg  <= 1'b0;
      sample_reg  <= 16'd0;
      started_reg <= 16'd0;
      expect_reg  <= 5'd0;
      framing_reg <= 1'b0;
    end else if (cut_reg) begin
      run_reg     <= cut_start_reg;
      tag_reg     <= cut_tag_reg;
      groups_reg  <= cut_groups_reg;
      bank_reg    <= cut_bank_reg;
      length_reg  <= cut_length_reg;
      wait_reg    <= cut_offset_reg;
      window_reg  <= 1'b0;
      started_reg <= 16'd0;
      expect_reg  <= 5'd0;
      framing_reg <= 1'b0;
    end else if (group_zero) begin
      if (zero_missing) begin
        framing_reg <= 1'b1;
      end
      if (close_late) begin
        run_reg    <= 1'b0;
        window_reg <= 1'b0;
      end else if (wait_reg != 16'd0) begin
        wait_reg   <= wait_reg - 16'd1;
        window_reg <= 1'b0;
      end else begin
        window_reg  <= 1'b1;
        sample_reg  <= started_reg;
        started_reg <= started_reg + 16'd1;
        expect_reg  <= 5'd1;
        if (last_turn) begin
          run_reg <= 1'b0;
        end
      end
    end else if (in_order) begin
      expect_reg <= expect_reg + 5'd1;
      if (last_turn) begin
        run_reg <= 1'b0;
      end
    end else if (out_of_order) begin
      framing_reg <= 1'b1;
    end
  end

  // closed captures waiting for their last words
  reg  [ TAG_W-1:0] end_tag_reg     [0:EVENTS-1];
  reg  [      15:0] end_samples_reg [0:EVENTS-1];
  reg  [EVENTS-1:0] end_early_reg;
  reg  [EVENTS-1:0] end_framing_reg;
  reg  [       1:0] end_write_reg;
  reg  [       1:0] end_read_reg;
  reg  [       2:0] end_count_reg;
  wire              end_report;

  always @(posedge clk) begin
    if (close) begin
      end_tag_reg[end_write_reg]     <= tag_reg;
      end_samples_reg[end_write_reg] <= close_samples;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      end_early_reg   <= {EVENTS{1'b0}};
      end_framing_reg <= {EVENTS{1'b0}};
      end_write_reg   <= 2'd0;
      end_read_reg    <= 2'd0;
      end_count_reg   <= 3'd0;
    end else begin
      if (close) begin
        end_early_reg[end_write_reg]   <= close_fire;
        end_framing_reg[end_write_reg] <= framing_reg || zero_missing || out_of_order;
        end_write_reg                  <= end_write_reg + 2'd1;
      end
      if (end_report) begin
        end_read_reg <= end_read_reg + 2'd1;
      end
      end_count_reg <= end_count_reg + {2'd0, close} - {2'd0, end_report};
    end
  end

  // trim tables, one small RAM per bank and lane
  wire               table_mine = tbl_valid && ((tbl_table == TABLE_TRIM) ||
      (tbl_table == TABLE_MUTE) || (tbl_table == TABLE_SATURATION));
  reg table_wait_reg;
  wire table_go = table_mine && !table_wait_reg && !tbl_ready_ingest;
  wire [LANE_W-1:0] table_lane = tbl_addr[LANE_W-1:0];
  wire [GROUP_W-1:0] table_group = tbl_addr[CHANNEL_W-1:LANE_W];
  wire [CHANNEL_W-1:0] table_channel = tbl_addr[CHANNEL_W-1:0];
  wire [MUTE_WORD_W-1:0] table_mute_word = tbl_addr[MUTE_WORD_W-1:0];
  wire trim_write = table_go && tbl_write && (tbl_table == TABLE_TRIM);
  wire [1:0] datapath_read;
  wire [1:0] table_read;
  wire [32*LANES-1:0] trim_data[0:1];

  assign datapath_read[0] = turn && !bank_reg;
  assign datapath_read[1] = turn && bank_reg;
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
            .rd_addr(datapath_read[bank] ? beat_user_reg : table_group),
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
  reg                    t1_turn_reg;
  reg  [    GROUP_W-1:0] t1_group_reg;
  reg  [            1:0] t1_position_reg;
  reg                    t1_first_reg;
  reg  [      TAG_W-1:0] t1_tag_reg;
  reg  [            4:0] t1_groups_reg;
  reg                    t1_bank_reg;
  reg  [ADC_W*LANES-1:0] t1_data_reg;
  reg                    t1_sample_close_reg;
  reg  [            1:0] t1_close_phase_reg;
  reg  [            4:0] t1_expect_reg;
  reg                    t1_close_reg;
  reg                    t1_close_some_reg;
  reg  [            1:0] t1_close_last_reg;

  wire [            1:0] turn_position = turn_sample[1:0] + ~beat_user_reg[1:0];
  wire [            1:0] last_phase = close_samples[1:0] - 2'd1;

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
    t1_group_reg       <= beat_user_reg;
    t1_position_reg    <= turn_position;
    t1_first_reg       <= (turn_sample == 16'd0);
    t1_tag_reg         <= tag_reg;
    t1_groups_reg      <= groups_reg;
    t1_bank_reg        <= bank_reg;
    t1_data_reg        <= beat_data_reg;
    t1_close_phase_reg <= sample_reg[1:0];
    t1_expect_reg      <= expect_reg;
    t1_close_some_reg  <= (close_samples != 16'd0);
    t1_close_last_reg  <= last_phase;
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

  reg                       t4_turn_reg;
  reg  [       GROUP_W-1:0] t4_group_reg;
  reg  [               1:0] t4_position_reg;
  reg                       t4_first_reg;
  reg  [         TAG_W-1:0] t4_tag_reg;
  reg  [               4:0] t4_groups_reg;
  reg  [SAMPLE_W*LANES-1:0] t4_value_reg;
  reg  [         LANES-1:0] t4_clip_reg;
  reg                       t4_sample_close_reg;
  reg  [               1:0] t4_close_phase_reg;
  reg  [               4:0] t4_expect_reg;
  reg                       t4_close_reg;
  reg                       t4_close_some_reg;
  reg  [               1:0] t4_close_last_reg;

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
      t4_turn_reg         <= 1'b0;
      t4_sample_close_reg <= 1'b0;
      t4_close_reg        <= 1'b0;
    end else begin
      t4_turn_reg         <= t3_turn_reg;
      t4_sample_close_reg <= t3_sample_close_reg;
      t4_close_reg        <= t3_close_reg;
    end
  end

  always @(posedge clk) begin
    t4_group_reg       <= t3_group_reg;
    t4_position_reg    <= t3_position_reg;
    t4_first_reg       <= t3_first_reg;
    t4_tag_reg         <= t3_tag_reg;
    t4_groups_reg      <= t3_groups_reg;
    t4_value_reg       <= t3_value;
    t4_clip_reg        <= t3_clip;
    t4_close_phase_reg <= t3_close_phase_reg;
    t4_expect_reg      <= t3_expect_reg;
    t4_close_some_reg  <= t3_close_some_reg;
    t4_close_last_reg  <= t3_close_last_reg;
  end

  // packing: holding registers and pending words per group
  reg [SAMPLE_W*LANES-1:0] hold0_reg[0:GROUPS_MAX-1];
  reg [SAMPLE_W*LANES-1:0] hold1_reg[0:GROUPS_MAX-1];
  reg [SAMPLE_W*LANES-1:0] hold2_reg[0:GROUPS_MAX-1];
  reg [3*GROUPS_MAX-1:0] held_reg;
  reg [2*GROUPS_MAX-1:0] pending_reg;
  reg [2*GROUPS_MAX-1:0] kind0_reg;
  reg [2*GROUPS_MAX-1:0] kind1_reg;
  reg [2*GROUPS_MAX-1:0] owner0_reg;
  reg [2*GROUPS_MAX-1:0] owner1_reg;
  reg [9*GROUPS_MAX-1:0] slot_reg;

  reg [3*GROUPS_MAX-1:0] held_next;
  reg [2*GROUPS_MAX-1:0] pending_next;
  reg [2*GROUPS_MAX-1:0] kind0_next;
  reg [2*GROUPS_MAX-1:0] kind1_next;
  reg [2*GROUPS_MAX-1:0] owner0_next;
  reg [2*GROUPS_MAX-1:0] owner1_next;

  wire [1:0] turn_pending_count = pending_reg[2*t4_group_reg+:2];
  wire turn_completes = t4_turn_reg && (t4_position_reg == 2'd3);
  wire turn_with_pending = t4_turn_reg && (turn_pending_count != 2'd0);
  wire own_emit = turn_completes && (turn_pending_count == 2'd0);
  wire turn_emit = turn_with_pending || own_emit;

  reg drain_any;
  reg [GROUP_W-1:0] drain_group;

  always @* begin
    drain_any   = 1'b0;
    drain_group = {GROUP_W{1'b0}};
    for (g = GROUPS_MAX - 1; g >= 0; g = g - 1) begin
      if (pending_reg[2*g+:2] != 2'd0) begin
        drain_any   = 1'b1;
        drain_group = g[GROUP_W-1:0];
      end
    end
  end

  wire drain_emit = !turn_emit && drain_any;
  wire emit = turn_emit || drain_emit;
  wire [GROUP_W-1:0] emit_group = turn_emit ? t4_group_reg : drain_group;
  wire head_emit = turn_with_pending || drain_emit;
  wire [1:0] head_kind = kind0_reg[2*emit_group+:2];
  wire [TAG_W-1:0] head_owner = owner0_reg[2*emit_group+:2];
  wire [2:0] emit_held = held_reg[3*emit_group+:3];

  // word assembly
  wire [SAMPLE_W*LANES-1:0] emit_hold0 = hold0_reg[emit_group];
  wire [SAMPLE_W*LANES-1:0] emit_hold1 = hold1_reg[emit_group];
  wire [SAMPLE_W*LANES-1:0] emit_hold2 = hold2_reg[emit_group];
  wire [64*LANES-1:0] emit_data;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_word
      wire [15:0] sample0 = emit_held[0] ? emit_hold0[16*lane+:16] : 16'd0;
      wire [15:0] sample1 = emit_held[1] ? emit_hold1[16*lane+:16] : 16'd0;
      wire [15:0] sample2 = emit_held[2] ? emit_hold2[16*lane+:16] : 16'd0;
      wire [15:0] sample3 = t4_value_reg[16*lane+:16];
      assign emit_data[64*lane+:64] =
          own_emit ? {sample3, sample2, sample1, sample0} :
          (head_kind == KIND_HOLD) ? {16'd0, sample2, sample1, sample0} :
          (head_kind == KIND_DEFER) ? {emit_hold0[16*lane+:16], 48'd0} : 64'd0;
    end
  endgenerate

  // queue and holding state per group
  wire [2:0] turn_onehot = (t4_position_reg == 2'd0) ? 3'b001 :
      ((t4_position_reg == 2'd1) ? 3'b010 : 3'b100);
  reg pack_overflow;
  reg turn_store;
  reg turn_defer;

  always @* begin : pack_next
    reg       pop;
    reg [1:0] count;
    reg [1:0] kind_a0;
    reg [1:0] kind_a1;
    reg [1:0] owner_a0;
    reg [1:0] owner_a1;
    reg       hold_busy;
    reg       missed;
    reg       open_word;
    reg       push;
    reg [1:0] push_kind;
    reg [1:0] push_owner;
    reg [1:0] distance;

    held_next     = held_reg;
    pending_next  = pending_reg;
    kind0_next    = kind0_reg;
    kind1_next    = kind1_reg;
    owner0_next   = owner0_reg;
    owner1_next   = owner1_reg;
    pack_overflow = 1'b0;
    turn_store    = 1'b0;
    turn_defer    = 1'b0;

    for (g = 0; g < GROUPS_MAX; g = g + 1) begin
      pop      = head_emit && (emit_group == g[GROUP_W-1:0]);
      count    = pending_reg[2*g+:2];
      kind_a0  = kind0_reg[2*g+:2];
      kind_a1  = kind1_reg[2*g+:2];
      owner_a0 = owner0_reg[2*g+:2];
      owner_a1 = owner1_reg[2*g+:2];
      if (pop) begin
        if (kind_a0 != KIND_ZERO) begin
          held_next[3*g+:3] = 3'b000;
        end
        kind_a0  = kind_a1;
        owner_a0 = owner_a1;
        count    = count - 2'd1;
      end
      if (own_emit && (t4_group_reg == g[GROUP_W-1:0])) begin
        held_next[3*g+:3] = 3'b000;
      end
      hold_busy = ((count != 2'd0) && (kind_a0 != KIND_ZERO)) ||
          ((count == 2'd2) && (kind_a1 != KIND_ZERO));

      push = 1'b0;
      push_kind = KIND_ZERO;
      push_owner = t4_tag_reg;

      // turn of this group
      if (t4_turn_reg && (t4_group_reg == g[GROUP_W-1:0])) begin
        if (t4_position_reg != 2'd3) begin
          if (hold_busy) begin
            pack_overflow = 1'b1;
          end else begin
            turn_store = 1'b1;
            held_next[3*g+:3] = held_next[3*g+:3] | turn_onehot;
          end
        end else if (turn_with_pending) begin
          // The first word of a capture may finish while the last word of the
          // previous one still waits. It is kept in hold0 and written later.
          if (t4_first_reg && !hold_busy && (count != 2'd2)) begin
            turn_defer = 1'b1;
            push       = 1'b1;
            push_kind  = KIND_DEFER;
          end else begin
            pack_overflow = 1'b1;
          end
        end
      end

      // words left open by a missing beat or by the capture close
      distance = t4_close_last_reg - g[1:0];
      missed = t4_sample_close_reg && (g >= t4_expect_reg) && (g < t4_groups_reg) &&
          (g[1:0] == t4_close_phase_reg);
      open_word = t4_close_reg && t4_close_some_reg && (g < t4_groups_reg) && (distance != 2'd0);
      if (missed || open_word) begin
        push      = 1'b1;
        push_kind = hold_busy ? KIND_ZERO : KIND_HOLD;
      end

      if (push) begin
        if (count == 2'd0) begin
          kind_a0  = push_kind;
          owner_a0 = push_owner;
          count    = 2'd1;
        end else if (count == 2'd1) begin
          kind_a1  = push_kind;
          owner_a1 = push_owner;
          count    = 2'd2;
        end else begin
          pack_overflow = 1'b1;
        end
      end

      pending_next[2*g+:2] = count;
      kind0_next[2*g+:2]   = kind_a0;
      kind1_next[2*g+:2]   = kind_a1;
      owner0_next[2*g+:2]  = owner_a0;
      owner1_next[2*g+:2]  = owner_a1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg    <= {3 * GROUPS_MAX{1'b0}};
      pending_reg <= {2 * GROUPS_MAX{1'b0}};
      kind0_reg   <= {2 * GROUPS_MAX{1'b0}};
      kind1_reg   <= {2 * GROUPS_MAX{1'b0}};
      owner0_reg  <= {2 * GROUPS_MAX{1'b0}};
      owner1_reg  <= {2 * GROUPS_MAX{1'b0}};
      slot_reg    <= {9 * GROUPS_MAX{1'b0}};
    end else begin
      held_reg    <= held_next;
      pending_reg <= pending_next;
      kind0_reg   <= kind0_next;
      kind1_reg   <= kind1_next;
      owner0_reg  <= owner0_next;
      owner1_reg  <= owner1_next;
      if (emit) begin
        slot_reg[9*emit_group+:9] <= slot_reg[9*emit_group+:9] + 9'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (turn_store) begin
      case (t4_position_reg)
        2'd0: hold0_reg[t4_group_reg] <= t4_value_reg;
        2'd1: hold1_reg[t4_group_reg] <= t4_value_reg;
        default: hold2_reg[t4_group_reg] <= t4_value_reg;
      endcase
    end
    if (turn_defer) begin
      hold0_reg[t4_group_reg] <= t4_value_reg;
    end
  end

  // write port
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_group <= {GROUP_W{1'b0}};
      wr_slot  <= 9'd0;
      wr_tag   <= {TAG_W{1'b0}};
      wr_data  <= {64 * LANES{1'b0}};
    end else begin
      wr_valid <= emit;
      if (emit) begin
        wr_group <= emit_group;
        wr_slot  <= slot_reg[9*emit_group+:9];
        wr_tag   <= own_emit ? t4_tag_reg : head_owner;
        wr_data  <= emit_data;
      end
    end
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
          end else if (t4_turn_reg && (t4_group_reg == g[GROUP_W-1:0]) && t4_clip_reg[c] &&
                       (saturation_reg[16*(g*LANES+c)+:16] != 16'hFFFF)) begin
            saturation_reg[16*(g*LANES+c)+:16] <= saturation_reg[16*(g*LANES+c)+:16] + 16'd1;
          end
        end
      end
    end
  end

  // capture reports
  reg [EVENTS-1:0] closing_reg;
  reg [EVENTS-1:0] owner_busy;

  always @* begin
    owner_busy = {EVENTS{1'b0}};
    for (g = 0; g < GROUPS_MAX; g = g + 1) begin
      if (pending_reg[2*g+:2] != 2'd0) begin
        owner_busy[owner0_reg[2*g+:2]] = 1'b1;
      end
      if (pending_reg[2*g+:2] == 2'd2) begin
        owner_busy[owner1_reg[2*g+:2]] = 1'b1;
      end
    end
  end

  wire [TAG_W-1:0] end_head_tag = end_tag_reg[end_read_reg];
  assign end_report = (end_count_reg != 3'd0) && closing_reg[end_head_tag] &&
      !owner_busy[end_head_tag] && !begin_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      closing_reg <= {EVENTS{1'b0}};
    end else begin
      if (end_report) begin
        closing_reg[end_head_tag] <= 1'b0;
      end
      if (t4_close_reg) begin
        closing_reg[t4_tag_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_begin         <= 1'b0;
      cap_end           <= 1'b0;
      cap_report_tag    <= {TAG_W{1'b0}};
      cap_report_groups <= 5'd0;
      cap_end_samples   <= 16'd0;
      cap_end_early     <= 1'b0;
      cap_framing       <= 1'b0;
      framing_beat      <= 1'b0;
    end else begin
      cap_begin    <= begin_now;
      cap_end      <= end_report;
      framing_beat <= out_of_order || zero_missing || pack_overflow;
      if (begin_now) begin
        cap_report_tag    <= cut_tag_reg;
        cap_report_groups <= cut_groups_reg;
      end else if (end_report) begin
        cap_report_tag  <= end_head_tag;
        cap_end_samples <= end_samples_reg[end_read_reg];
        cap_end_early   <= end_early_reg[end_read_reg];
        cap_framing     <= end_framing_reg[end_read_reg];
      end
    end
  end

endmodule
