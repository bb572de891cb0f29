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
    input wire                  cap_drop,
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
    output wire                         tbl_ready_ingest,
    output wire [                 31:0] tbl_rdata_ingest,

    // words to the channel memory
    output wire                                 wr_valid,
    output wire [((LANES == 16) ? 4 : 3) - 1:0] wr_group,
    output wire [                          8:0] wr_slot,
    output wire [               `DWD_TAG_W-1:0] wr_tag,
    output wire [                 64*LANES-1:0] wr_data,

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

  genvar lane;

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
  reg             cut_drop_reg;
  reg [TAG_W-1:0] cut_tag_reg;
  reg [     15:0] cut_offset_reg;
  reg [     15:0] cut_length_reg;
  reg [      4:0] cut_groups_reg;
  reg             cut_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_reg        <= 1'b0;
      cut_start_reg  <= 1'b0;
      cut_drop_reg   <= 1'b0;
      cut_tag_reg    <= {TAG_W{1'b0}};
      cut_offset_reg <= 16'd0;
      cut_length_reg <= 16'd0;
      cut_groups_reg <= 5'd0;
      cut_bank_reg   <= 1'b0;
    end else begin
      cut_reg        <= cap_valid;
      cut_start_reg  <= cap_start;
      cut_drop_reg   <= cap_drop;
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
  reg follow_reg;
  reg [15:0] sample_reg;
  reg [15:0] started_reg;
  reg [4:0] expect_reg;
  reg framing_reg;

  wire [4:0] beat_group = {{(5 - GROUP_W) {1'b0}}, beat_user_reg};
  wire beat = beat_valid_reg && run_reg && !cut_reg;
  wire group_zero = beat && (beat_user_reg == {GROUP_W{1'b0}});
  wire group_active = (beat_group < groups_reg);
  wire next_in_window = (wait_reg == 16'd0) && (started_reg != length_reg);

  // Framing is followed from the first group-0 beat after the fire, the wait
  // included, while turns and zero words come only from the window. The two
  // gates stay separate registers to keep the turn path as short as before.
  wire later_beat = beat && follow_reg && group_active && !group_zero;
  wire in_order = later_beat && (beat_group == expect_reg);
  wire out_of_order = later_beat && !in_order;
  wire incomplete = follow_reg && (expect_reg != groups_reg);
  wire zero_missing = group_zero && incomplete;
  wire stored_beat = beat && window_reg && group_active && !group_zero;
  wire in_order_turn = stored_beat && (beat_group == expect_reg);
  wire window_incomplete = window_reg && (expect_reg != groups_reg);
  wire start_turn = group_zero && next_in_window;
  wire turn = start_turn || in_order_turn;
  wire [15:0] turn_sample = start_turn ? started_reg : sample_reg;
  wire last_turn = turn && (beat_group == groups_reg - 5'd1) && (turn_sample == length_reg - 16'd1);
  wire close_late = group_zero && (wait_reg == 16'd0) && (started_reg == length_reg);
  wire close_fire = cut_reg && run_reg;
  wire close = last_turn || close_late || close_fire;
  wire sample_close = (group_zero || close_fire) && window_incomplete;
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
      follow_reg  <= 1'b0;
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
      follow_reg  <= 1'b0;
      started_reg <= 16'd0;
      expect_reg  <= 5'd0;
      framing_reg <= 1'b0;
    end else if (group_zero) begin
      if (zero_missing) begin
        framing_reg <= 1'b1;
      end
      follow_reg <= 1'b1;
      expect_reg <= 5'd1;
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
      // No close comes with a beat out of order (a fire cuts the beat, and the
      // other closes take group 0 or the expected group), so that term is left
      // off this path.
      if (close) begin
        end_early_reg[end_write_reg]   <= close_fire && !cut_drop_reg;
        end_framing_reg[end_write_reg] <= framing_reg || zero_missing;
        end_write_reg                  <= end_write_reg + 2'd1;
      end
      if (end_report) begin
        end_read_reg <= end_read_reg + 2'd1;
      end
      end_count_reg <= end_count_reg + {2'd0, close} - {2'd0, end_report};
    end
  end

  // trim stage
  wire [               1:0] turn_position = turn_sample[1:0] + ~beat_user_reg[1:0];
  wire [               1:0] last_phase = close_samples[1:0] - 2'd1;

  wire                      t4_turn;
  wire [       GROUP_W-1:0] t4_group;
  wire [               1:0] t4_position;
  wire                      t4_first;
  wire [         TAG_W-1:0] t4_tag;
  wire [               4:0] t4_groups;
  wire [SAMPLE_W*LANES-1:0] t4_value;
  wire                      t4_sample_close;
  wire [               1:0] t4_close_phase;
  wire [               4:0] t4_expect;
  wire                      t4_close;
  wire                      t4_close_some;
  wire [               1:0] t4_close_last;

  dwd_ingest_trim #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_trim (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_valid       (tbl_valid),
      .tbl_table       (tbl_table),
      .tbl_bank        (tbl_bank),
      .tbl_channel     (tbl_addr[CHANNEL_W-1:0]),
      .tbl_write       (tbl_write),
      .tbl_wdata       (tbl_wdata),
      .tbl_ready_ingest(tbl_ready_ingest),
      .tbl_rdata_ingest(tbl_rdata_ingest),
      .turn            (turn),
      .turn_bank       (bank_reg),
      .turn_group      (beat_user_reg),
      .turn_data       (beat_data_reg),
      .turn_position   (turn_position),
      .turn_first      (turn_sample == 16'd0),
      .turn_tag        (tag_reg),
      .turn_groups     (groups_reg),
      .turn_expect     (expect_reg),
      .sample_close    (sample_close),
      .close_phase     (sample_reg[1:0]),
      .close           (close),
      .close_some      (close_samples != 16'd0),
      .close_last      (last_phase),
      .t4_turn         (t4_turn),
      .t4_group        (t4_group),
      .t4_position     (t4_position),
      .t4_first        (t4_first),
      .t4_tag          (t4_tag),
      .t4_groups       (t4_groups),
      .t4_value        (t4_value),
      .t4_sample_close (t4_sample_close),
      .t4_close_phase  (t4_close_phase),
      .t4_expect       (t4_expect),
      .t4_close        (t4_close),
      .t4_close_some   (t4_close_some),
      .t4_close_last   (t4_close_last)
  );

  // packing stage
  wire              pack_overflow;
  wire [EVENTS-1:0] owner_busy;

  dwd_ingest_pack #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .t4_turn        (t4_turn),
      .t4_group       (t4_group),
      .t4_position    (t4_position),
      .t4_first       (t4_first),
      .t4_tag         (t4_tag),
      .t4_groups      (t4_groups),
      .t4_value       (t4_value),
      .t4_sample_close(t4_sample_close),
      .t4_close_phase (t4_close_phase),
      .t4_expect      (t4_expect),
      .t4_close       (t4_close),
      .t4_close_some  (t4_close_some),
      .t4_close_last  (t4_close_last),
      .wr_valid       (wr_valid),
      .wr_group       (wr_group),
      .wr_slot        (wr_slot),
      .wr_tag         (wr_tag),
      .wr_data        (wr_data),
      .pack_overflow  (pack_overflow),
      .owner_busy     (owner_busy)
  );

  // capture reports
  reg  [EVENTS-1:0] closing_reg;

  wire [ TAG_W-1:0] end_head_tag = end_tag_reg[end_read_reg];
  assign end_report = (end_count_reg != 3'd0) && closing_reg[end_head_tag] &&
      !owner_busy[end_head_tag] && !begin_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      closing_reg <= {EVENTS{1'b0}};
    end else begin
      if (end_report) begin
        closing_reg[end_head_tag] <= 1'b0;
      end
      if (t4_close) begin
        closing_reg[t4_tag] <= 1'b1;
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
