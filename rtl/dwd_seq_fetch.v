// Descriptor fetch for the sequencer. One descriptor is read at a time into the
// event table entry named by alloc_tag: the header burst first, then the beam
// entries once the beam count is known. Fields are checked as the beats arrive,
// the directions of transmit model 3 through a two-stage multiply pipeline,
// and the entry is handed to the sequencer with a one-cycle commit. A read
// error ends the fetch without a commit and halts the ring. A stop drops the
// fetch, while an abort lets it finish and marks its commit aborted.

`include "dwd_defs.vh"

module dwd_seq_fetch #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // control from the sequencer
    input wire                       fetch_enable,
    input wire                       fetch_cancel,
    input wire                       fetch_abort,
    input wire                       fetch_load,
    input wire [`DWD_AXI_ADDR_W-1:0] ring_base,
    input wire [               12:0] ring_size,
    input wire [               11:0] ring_tail,
    input wire [               11:0] ring_head,
    input wire [     `DWD_TAG_W-1:0] alloc_tag,

    // results
    output wire        fetch_idle,
    output wire        commit,
    output reg         commit_ok,
    output wire        commit_aborted,
    output reg  [11:0] commit_index,
    output reg  [28:0] commit_slot,
    output reg         read_error,
    output reg         fetch_bank_valid,
    output reg         fetch_bank,

    // read client 0 of the AXI master
    output reg                        desc_rq_valid,
    input  wire                       desc_rq_ready,
    output reg  [`DWD_AXI_ADDR_W-1:0] desc_rq_addr,
    output reg  [                7:0] desc_rq_len,
    input  wire                       desc_rd_valid,
    input  wire [`DWD_AXI_DATA_W-1:0] desc_rd_data,
    input  wire                       desc_rd_last,
    input  wire                       desc_rd_err,

    // event table contents
    output reg [4*`DWD_HDR_W-1:0] hdr_table,

    input  wire                            focus_beam_rd,
    input  wire [          `DWD_TAG_W-1:0] focus_beam_tag,
    input  wire [(UNITS == 8 ? 5 : 4)-1:0] focus_beam_index,
    output wire [                5*32-1:0] focus_beam_words,
    input  wire                            apod_beam_rd,
    input  wire [          `DWD_TAG_W-1:0] apod_beam_tag,
    input  wire [(UNITS == 8 ? 5 : 4)-1:0] apod_beam_index,
    output wire [                5*32-1:0] apod_beam_words,
    input  wire [          `DWD_TAG_W-1:0] dma_line_tag,
    input  wire [(UNITS == 8 ? 5 : 4)-1:0] dma_line_beam,
    output wire [     `DWD_AXI_ADDR_W-1:0] dma_line_addr,
    output wire                            dma_line_accumulate
);

  // verilator lint_off UNUSEDPARAM
  `include "dwd_build.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HDR_W = `DWD_HDR_W;
  localparam integer LINE_W = `DWD_AXI_ADDR_W - 4;
  localparam integer BEAM_WORDS_W = 5 * 32;
  localparam integer BEAM_ADDR_W = `DWD_TAG_W + BEAM_W;
  localparam integer BEAM_DEPTH = `DWD_EVENTS * BEAMS_MAX;
  localparam signed [15:0] SIN_LIMIT = 16'sd23170;
  localparam [5:0] BEAMS_LIMIT = BEAMS_MAX[5:0];
  localparam [4:0] GROUPS_LIMIT = GROUPS_MAX[4:0];
  localparam [6:0] UNITS_M1 = UNITS[6:0] - 7'd1;
  localparam [7:0] HEADER_BEATS_M1 = 8'd7;
  localparam [5:0] LINES_LIMIT = 6'd32;

  // A direction is no longer than one when sin^2 + cos^2 <= 2^30, and a beam
  // is within 8 degrees of the transmit axis when d.u >= cos(8 deg) in Q30.
  localparam [31:0] NORM_LIMIT = 32'h4000_0000;
  localparam signed [32:0] AXIS_COS_LIMIT = 33'sd1063283884;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HDR_REQ = 3'd1;
  localparam [2:0] ST_HDR_DATA = 3'd2;
  localparam [2:0] ST_BEAM_REQ = 3'd3;
  localparam [2:0] ST_BEAM_DATA = 3'd4;
  localparam [2:0] ST_CHECK = 3'd5;
  localparam [2:0] ST_COMMIT = 3'd6;

  reg [2:0] state_reg;
  reg [11:0] index_reg;
  reg [28:0] slot_reg;
  reg [6:0] beat_reg;
  reg cancel_reg;
  reg abort_reg;
  reg error_reg;
  reg beams_ok_reg;
  reg beam_fields_ok_reg;
  reg [5:0] beams_reg;
  reg [127:0] beam_first_reg;

  reg [LINE_W*`DWD_EVENTS*BEAMS_MAX-1:0] line_table;
  reg [`DWD_EVENTS*BEAMS_MAX-1:0] accumulate_table;

  assign fetch_idle = state_reg == ST_IDLE;
  assign commit = (state_reg == ST_COMMIT) && !fetch_cancel;
  assign commit_aborted = abort_reg || fetch_abort;

  wire [12:0] index_plus = {1'b0, index_reg} + 13'd1;
  wire [11:0] index_next = (index_plus >= ring_size) ? 12'd0 : index_plus[11:0];
  wire ring_has_work = index_reg != ring_tail;
  wire [`DWD_AXI_ADDR_W-1:0] slot_addr = ring_base + {17'd0, index_reg, 11'd0};
  wire data_beat = desc_rd_valid;
  wire [BEAM_W-1:0] beam_index = beat_reg[BEAM_W:1];

  // header fields of the entry being fetched
  // verilator lint_off UNUSEDSIGNAL
  wire [HDR_W-1:0] hdr = hdr_table[alloc_tag*HDR_W+:HDR_W];
  wire [31:0] control = hdr[`DWD_HDR_CONTROL*32+:32];
  wire [31:0] capture = hdr[`DWD_HDR_CAPTURE*32+:32];
  wire [31:0] timing = hdr[`DWD_HDR_TIMING*32+:32];
  wire [31:0] scale = hdr[`DWD_HDR_SCALE*32+:32];
  wire [31:0] tx_direction = hdr[`DWD_HDR_TX_DIRECTION*32+:32];
  wire [31:0] aperture = hdr[`DWD_HDR_APERTURE*32+:32];
  wire [31:0] focus = hdr[`DWD_HDR_FOCUS*32+:32];
  wire [31:0] zone = hdr[`DWD_HDR_ZONE*32+:32];
  wire [31:0] tx_aperture = hdr[`DWD_HDR_TX_APERTURE*32+:32];
  // verilator lint_on UNUSEDSIGNAL

  // beam count from the first header beat
  wire [5:0] beat_beams = desc_rd_data[`DWD_CTL_BEAMS];
  wire beat_beams_ok = (beat_beams != 6'd0) && (beat_beams <= BEAMS_LIMIT);

  // header checks
  wire [4:0] groups = control[`DWD_CTL_GROUPS];
  wire [5:0] cycles = timing[`DWD_TIM_CYCLES];
  // verilator lint_off UNUSEDSIGNAL
  wire [6:0] beams_round = {1'b0, beams_reg} + UNITS_M1;
  // verilator lint_on UNUSEDSIGNAL
  wire [3:0] passes = (UNITS == 8) ? {1'b0, beams_round[5:3]} : beams_round[5:2];
  wire [8:0] cost = groups * passes;
  wire signed [15:0] tx_sin = tx_direction[15:0];
  wire header_ok =
      (groups != 5'd0) && (groups <= GROUPS_LIMIT) &&
      (capture[`DWD_CAP_LENGTH] != 16'd0) &&
      (cycles >= 6'd8) && (cycles <= 6'd48) &&
      (cost <= {3'd0, cycles}) &&
      (scale[`DWD_SCALE_W-1:0] != {`DWD_SCALE_W{1'b0}}) &&
      (aperture[`DWD_AP_SLOPE] != 16'd0) &&
      (tx_sin >= -SIN_LIMIT) && (tx_sin <= SIN_LIMIT);

  // beam entry checks, on the second beat of each entry
  wire signed [15:0] beam_sin = beam_first_reg[`DWD_BEAM_DIRECTION*32+:16];
  wire [31:0] line_lo = desc_rd_data[(`DWD_BEAM_LINE_LO-4)*32+:32];
  wire [7:0] line_hi = desc_rd_data[(`DWD_BEAM_LINE_HI-4)*32+:8];
  wire beam_ok = (line_lo[3:0] == 4'd0) && (beam_sin >= -SIN_LIMIT) && (beam_sin <= SIN_LIMIT);
  wire beam_second = (state_reg == ST_BEAM_DATA) && data_beat && beat_reg[0];
  wire beam_first = (state_reg == ST_BEAM_DATA) && data_beat && !beat_reg[0];
  wire header_direction = (state_reg == ST_HDR_DATA) && data_beat && (beat_reg == 7'd1);

  // transmit model 3 fields
  wire virtual_model = control[`DWD_CTL_TX_MODEL] == `DWD_TX_VIRTUAL;
  wire [5:0] lines = tx_aperture[`DWD_TXA_LINES];
  wire virtual_fields_ok = (lines != 6'd0) && (lines <= LINES_LIMIT) &&
      (focus[`DWD_POS_W-1:0] != {`DWD_POS_W{1'b0}}) && (zone[`DWD_POS_W-1:0] != {`DWD_POS_W{1'b0}});

  // Direction checks of model 3. The transmit direction enters the pipeline at
  // header beat 1 and each beam direction at the first beat of its entry.
  reg [31:0] tx_dir_reg;
  reg [31:0] dir_reg;
  reg dir_valid_reg;
  reg dir_beam_reg;
  reg [31:0] square_sin_reg;
  reg [31:0] square_cos_reg;
  reg signed [31:0] dot_sin_reg;
  reg signed [31:0] dot_cos_reg;
  reg square_valid_reg;
  reg square_beam_reg;
  reg dirs_ok_reg;

  wire signed [15:0] dir_sin = dir_reg[15:0];
  wire signed [15:0] dir_cos = dir_reg[31:16];
  wire signed [15:0] tx_dir_sin = tx_dir_reg[15:0];
  wire signed [15:0] tx_dir_cos = tx_dir_reg[31:16];
  wire signed [31:0] square_sin = dir_sin * dir_sin;
  wire signed [31:0] square_cos = dir_cos * dir_cos;

  wire [32:0] norm = {1'b0, square_sin_reg} + {1'b0, square_cos_reg};
  wire signed [32:0] axis_cos = {dot_sin_reg[31], dot_sin_reg} + {dot_cos_reg[31], dot_cos_reg};
  wire dir_ok = (norm <= {1'b0, NORM_LIMIT}) && (!square_beam_reg || (axis_cos >= AXIS_COS_LIMIT));
  wire dirs_ok = dirs_ok_reg && !(square_valid_reg && !dir_ok);
  wire virtual_ok = !virtual_model || (virtual_fields_ok && dirs_ok);

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_valid_reg <= 1'b0;
      square_valid_reg <= 1'b0;
      dirs_ok_reg <= 1'b1;
    end else begin
      dir_valid_reg <= header_direction || beam_first;
      square_valid_reg <= dir_valid_reg;
      if (state_reg == ST_IDLE) begin
        dirs_ok_reg <= 1'b1;
      end else if (square_valid_reg && !dir_ok) begin
        dirs_ok_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (header_direction) begin
      tx_dir_reg <= desc_rd_data[(`DWD_HDR_TX_DIRECTION-4)*32+:32];
      dir_reg <= desc_rd_data[(`DWD_HDR_TX_DIRECTION-4)*32+:32];
    end else if (beam_first) begin
      dir_reg <= desc_rd_data[`DWD_BEAM_DIRECTION*32+:32];
    end
    dir_beam_reg <= beam_first;
    square_sin_reg <= square_sin;
    square_cos_reg <= square_cos;
    dot_sin_reg <= dir_sin * tx_dir_sin;
    dot_cos_reg <= dir_cos * tx_dir_cos;
    square_beam_reg <= dir_beam_reg;
  end

  // fetch sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      index_reg <= 12'd0;
      slot_reg <= 29'd0;
      beat_reg <= 7'd0;
      cancel_reg <= 1'b0;
      abort_reg <= 1'b0;
      error_reg <= 1'b0;
      beams_ok_reg <= 1'b0;
      beam_fields_ok_reg <= 1'b0;
      beams_reg <= 6'd0;
      desc_rq_valid <= 1'b0;
      desc_rq_addr <= {`DWD_AXI_ADDR_W{1'b0}};
      desc_rq_len <= 8'd0;
      commit_ok <= 1'b0;
      commit_index <= 12'd0;
      commit_slot <= 29'd0;
      read_error <= 1'b0;
      fetch_bank_valid <= 1'b0;
      fetch_bank <= 1'b0;
    end else begin
      read_error <= 1'b0;
      if (fetch_cancel && !fetch_idle) begin
        cancel_reg <= 1'b1;
      end
      if (fetch_abort && !fetch_idle) begin
        abort_reg <= 1'b1;
      end
      if (data_beat) begin
        error_reg <= error_reg || desc_rd_err;
      end
      case (state_reg)
        ST_IDLE: begin
          cancel_reg <= 1'b0;
          abort_reg <= 1'b0;
          error_reg <= 1'b0;
          fetch_bank_valid <= 1'b0;
          if (fetch_load) begin
            index_reg <= ring_head;
          end else if (fetch_enable && !fetch_cancel && ring_has_work) begin
            slot_reg <= slot_addr[`DWD_AXI_ADDR_W-1:11];
            desc_rq_valid <= 1'b1;
            desc_rq_addr <= slot_addr;
            desc_rq_len <= HEADER_BEATS_M1;
            state_reg <= ST_HDR_REQ;
          end
        end
        ST_HDR_REQ: begin
          if (desc_rq_ready) begin
            desc_rq_valid <= 1'b0;
            beat_reg <= 7'd0;
            state_reg <= ST_HDR_DATA;
          end
        end
        ST_HDR_DATA: begin
          if (data_beat) begin
            beat_reg <= beat_reg + 7'd1;
            if (beat_reg == 7'd0) begin
              beams_reg <= beat_beams;
              beams_ok_reg <= beat_beams_ok;
              fetch_bank_valid <= 1'b1;
              fetch_bank <= desc_rd_data[`DWD_CTL_BANK];
            end
            if (desc_rd_last) begin
              beat_reg <= 7'd0;
              beam_fields_ok_reg <= 1'b1;
              if (error_reg || desc_rd_err || cancel_reg || fetch_cancel) begin
                read_error <= (error_reg || desc_rd_err) && !(cancel_reg || fetch_cancel);
                state_reg  <= ST_IDLE;
              end else if (beams_ok_reg) begin
                desc_rq_valid <= 1'b1;
                desc_rq_addr <= {slot_reg, 11'd0} + `DWD_BEAM_BASE;
                desc_rq_len <= {1'b0, beams_reg, 1'b0} - 8'd1;
                state_reg <= ST_BEAM_REQ;
              end else begin
                state_reg <= ST_CHECK;
              end
            end
          end
        end
        ST_BEAM_REQ: begin
          if (desc_rq_ready) begin
            desc_rq_valid <= 1'b0;
            state_reg <= ST_BEAM_DATA;
          end
        end
        ST_BEAM_DATA: begin
          if (data_beat) begin
            beat_reg <= beat_reg + 7'd1;
            if (beam_second && !beam_ok) begin
              beam_fields_ok_reg <= 1'b0;
            end
            if (desc_rd_last) begin
              if (error_reg || desc_rd_err || cancel_reg || fetch_cancel) begin
                read_error <= (error_reg || desc_rd_err) && !(cancel_reg || fetch_cancel);
                state_reg  <= ST_IDLE;
              end else begin
                state_reg <= ST_CHECK;
              end
            end
          end
        end
        ST_CHECK: begin
          commit_ok <= header_ok && beams_ok_reg && beam_fields_ok_reg && virtual_ok;
          commit_index <= index_reg;
          commit_slot <= slot_reg;
          state_reg <= (cancel_reg || fetch_cancel) ? ST_IDLE : ST_COMMIT;
        end
        ST_COMMIT: begin
          if (!fetch_cancel) begin
            index_reg <= index_next;
          end
          state_reg <= ST_IDLE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Header words land in the entry directly and beats 6 and 7 are dropped. The
  // tables hold data only, so they are not reset.
  always @(posedge clk) begin
    if ((state_reg == ST_HDR_DATA) && data_beat && (beat_reg < 7'd6)) begin
      hdr_table[alloc_tag*HDR_W+beat_reg[2:0]*128+:128] <= desc_rd_data;
    end
  end

  // beam entries
  always @(posedge clk) begin
    if ((state_reg == ST_BEAM_DATA) && data_beat && !beat_reg[0]) begin
      beam_first_reg <= desc_rd_data;
    end
  end

  wire [BEAM_ADDR_W-1:0] beam_wr_addr = {alloc_tag, beam_index};
  wire [BEAM_WORDS_W-1:0] beam_wr_data = {desc_rd_data[31:0], beam_first_reg};

  // The line's write or accumulate is settled at the fetch, because the header
  // is already in the entry when the beam entries arrive.
  wire beam_mode = desc_rd_data[(`DWD_BEAM_MODE-4)*32+`DWD_BEAM_ACCUMULATE];
  wire line_accumulate = control[`DWD_CTL_PER_BEAM] ? beam_mode :
      (control[`DWD_CTL_COMPOUND] != 8'd0);

  always @(posedge clk) begin
    if (beam_second) begin
      line_table[beam_wr_addr*LINE_W+:LINE_W] <= {line_hi, line_lo[31:4]};
      accumulate_table[beam_wr_addr] <= line_accumulate;
    end
  end

  assign dma_line_addr = {line_table[{dma_line_tag, dma_line_beam}*LINE_W+:LINE_W], 4'd0};
  assign dma_line_accumulate = accumulate_table[{dma_line_tag, dma_line_beam}];

  dwd_ram_1r1w #(
      .WIDTH (BEAM_WORDS_W),
      .DEPTH (BEAM_DEPTH),
      .ADDR_W(BEAM_ADDR_W)
  ) u_focus_beams (
      .clk    (clk),
      .rd_en  (focus_beam_rd),
      .rd_addr({focus_beam_tag, focus_beam_index}),
      .rd_data(focus_beam_words),
      .wr_en  (beam_second),
      .wr_addr(beam_wr_addr),
      .wr_data(beam_wr_data)
  );

  dwd_ram_1r1w #(
      .WIDTH (BEAM_WORDS_W),
      .DEPTH (BEAM_DEPTH),
      .ADDR_W(BEAM_ADDR_W)
  ) u_apod_beams (
      .clk    (clk),
      .rd_en  (apod_beam_rd),
      .rd_addr({apod_beam_tag, apod_beam_index}),
      .rd_data(apod_beam_words),
      .wr_en  (beam_second),
      .wr_addr(beam_wr_addr),
      .wr_data(beam_wr_data)
  );

endmodule
