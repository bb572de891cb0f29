// Event bookkeeping of the output DMA. Each of the four tags counts its
// delivered lines, staging slots, and outstanding writes and reads, and the
// event completes once all of them are settled. Header fields are latched a
// cycle after the hand-off, and bus errors are flagged to the sequencer.

`include "dwd_defs.vh"

module dwd_dma_events #(
    parameter integer SLOTS  = 64,
    parameter integer SLOT_W = 6
) (
    input wire clk,
    input wire rst_n,

    // Event hand-off and header
    input  wire             evt_accept,
    input  wire [      1:0] evt_accept_tag,
    output wire [      1:0] hdr_tag,
    input  wire [`DWD_HDR_W-1:0] hdr,

    // Abort of one event
    input wire       drop_valid,
    input wire [1:0] drop_tag,

    // Event fields seen by the pipeline
    output wire [ 3:0] event_open,
    output wire [ 3:0] event_dropped,
    output wire [ 3:0] event_iq,
    output wire [ 3:0] event_delivered,
    output wire [11:0] event_ages,
    input  wire [ 1:0] words_tag,
    output wire [12:0] words_m1,

    // Drop applied a cycle late
    output wire       drop_pending,
    output wire [1:0] drop_pending_tag,

    // Words written to staging
    input wire       word_write,
    input wire       word_allocate,
    input wire       word_line_last,
    input wire [1:0] word_tag,

    // Slots freed
    input wire             slot_read_free,
    input wire [      1:0] slot_read_free_tag,
    input wire             send_discard,
    input wire [      1:0] send_tag,
    input wire [SLOTS-1:0] drop_frees,
    input wire             skip_frees,
    input wire             land_frees,

    // Bursts and read-backs on the bus
    input wire       burst_start,
    input wire [1:0] burst_tag,
    input wire       m_wb_valid,
    input wire       m_wb_err,
    input wire [1:0] response_tag,
    input wire       m_rq_valid,
    input wire       m_rq_ready,
    input wire [1:0] read_tag,
    input wire       m_rd_valid,
    input wire       m_rd_last,
    input wire       m_rd_err,
    input wire       in_read_valid,
    input wire [1:0] landed_tag,

    // Completion and flags to the sequencer
    output wire                       lines_done,
    output wire [                1:0] lines_done_tag,
    output wire                       lines_done_err,
    output wire                       flag_valid,
    output wire [                1:0] flag_tag,
    output wire [`DWD_ST_FLAGS_W-1:0] flag_bits
);

  // Reciprocals for ceil(N / D), exact for N up to 16,384
  function [17:0] decimation_reciprocal;
    input [2:0] decimation_minus_one;
    begin
      case (decimation_minus_one)
        3'd0: decimation_reciprocal = 18'd131072;
        3'd1: decimation_reciprocal = 18'd65536;
        3'd2: decimation_reciprocal = 18'd43691;
        3'd3: decimation_reciprocal = 18'd32768;
        3'd4: decimation_reciprocal = 18'd26215;
        3'd5: decimation_reciprocal = 18'd21846;
        3'd6: decimation_reciprocal = 18'd18725;
        default: decimation_reciprocal = 18'd16384;
      endcase
    end
  endfunction

  // Per-event state
  reg  [     3:0] event_open_reg;
  reg  [     3:0] event_dropped_reg;
  reg  [     3:0] event_error_reg;
  reg  [     3:0] event_iq_reg;
  reg  [     5:0] event_beams_reg      [0:3];
  reg  [     5:0] event_lines_reg      [0:3];
  reg  [    12:0] event_words_m1_reg   [0:3];
  reg  [     2:0] event_age_reg        [0:3];
  reg  [SLOT_W:0] event_slots_reg      [0:3];
  reg  [     3:0] event_writes_reg     [0:3];
  reg  [     3:0] event_reads_reg      [0:3];
  reg  [     2:0] accept_count_reg;

  reg             accept_pending_reg;
  reg  [     1:0] accept_tag_reg;

  // A drop frees slots one cycle late, once the event's words are refused
  reg             drop_pending_reg;
  reg  [     1:0] drop_pending_tag_reg;

  wire [     3:0] event_finished;

  assign event_open       = event_open_reg;
  assign event_dropped    = event_dropped_reg;
  assign event_iq         = event_iq_reg;
  assign words_m1         = event_words_m1_reg[words_tag];
  assign drop_pending     = drop_pending_reg;
  assign drop_pending_tag = drop_pending_tag_reg;

  // Header fields
  wire [ 5:0] header_beams = hdr[`DWD_CTL_BEAMS];
  wire        header_iq = hdr[`DWD_CTL_IQ];
  wire [ 2:0] header_decimation = hdr[`DWD_CTL_DECIMATION];
  wire [13:0] header_count_m1 = hdr[32*`DWD_HDR_OUTPUT+:14];
  wire [ 2:0] header_step = header_iq ? header_decimation : 3'd0;
  wire [14:0] count_rounded = {1'b0, header_count_m1} + 15'd1 + {12'd0, header_step};
  wire [32:0] count_product = {18'd0, count_rounded} * {15'd0, decimation_reciprocal(header_step)};
  wire [15:0] output_count = count_product[32:17];
  wire [15:0] output_count_m1 = output_count - 16'd1;

  assign hdr_tag = accept_tag_reg;

  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 4; tag_index = tag_index + 1) begin : g_event
      // The beam count is latched a cycle after the hand-off, so that cycle
      // does not count as delivered
      assign event_delivered[tag_index] = event_dropped_reg[tag_index] ||
          ((event_lines_reg[tag_index] == event_beams_reg[tag_index]) &&
          !(accept_pending_reg && (accept_tag_reg == tag_index)));
      assign event_finished[tag_index] = event_open_reg[tag_index] &&
          !(accept_pending_reg && (accept_tag_reg == tag_index)) &&
          event_delivered[tag_index] && (event_slots_reg[tag_index] == {(SLOT_W + 1) {1'b0}}) &&
          (event_writes_reg[tag_index] == 4'd0) && (event_reads_reg[tag_index] == 4'd0);
      assign event_ages[3*tag_index+:3] = event_age_reg[tag_index];
    end
  endgenerate

  reg     [1:0] done_tag;
  reg           done_found;
  integer       done_scan;

  always @(*) begin
    done_tag   = 2'd0;
    done_found = 1'b0;
    for (done_scan = 3; done_scan >= 0; done_scan = done_scan - 1) begin
      if (event_finished[done_scan]) begin
        done_tag   = done_scan[1:0];
        done_found = 1'b1;
      end
    end
  end

  reg       lines_done_reg;
  reg [1:0] lines_done_tag_reg;
  reg       lines_done_err_reg;

  assign lines_done = lines_done_reg;
  assign lines_done_tag = lines_done_tag_reg;
  assign lines_done_err = lines_done_err_reg;

  // Slot counts per event
  integer            tag_scan;
  integer            index;
  reg     [SLOT_W:0] drop_freed;

  always @(*) begin
    drop_freed = {(SLOT_W + 1) {1'b0}};
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (drop_pending_reg && drop_frees[index]) begin
        drop_freed = drop_freed + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      event_open_reg       <= 4'd0;
      event_dropped_reg    <= 4'd0;
      event_error_reg      <= 4'd0;
      event_iq_reg         <= 4'd0;
      accept_count_reg     <= 3'd0;
      accept_pending_reg   <= 1'b0;
      accept_tag_reg       <= 2'd0;
      drop_pending_reg     <= 1'b0;
      drop_pending_tag_reg <= 2'd0;
      lines_done_reg       <= 1'b0;
      lines_done_tag_reg   <= 2'd0;
      lines_done_err_reg   <= 1'b0;
      for (tag_scan = 0; tag_scan < 4; tag_scan = tag_scan + 1) begin
        event_beams_reg[tag_scan]    <= 6'd0;
        event_lines_reg[tag_scan]    <= 6'd0;
        event_words_m1_reg[tag_scan] <= 13'd0;
        event_age_reg[tag_scan]      <= 3'd0;
        event_slots_reg[tag_scan]    <= {(SLOT_W + 1) {1'b0}};
        event_writes_reg[tag_scan]   <= 4'd0;
        event_reads_reg[tag_scan]    <= 4'd0;
      end
    end else begin
      // Latch the header one cycle after the hand-off
      accept_pending_reg <= evt_accept;
      if (evt_accept) begin
        accept_tag_reg                    <= evt_accept_tag;
        event_open_reg[evt_accept_tag]    <= 1'b1;
        event_dropped_reg[evt_accept_tag] <= 1'b0;
        event_error_reg[evt_accept_tag]   <= 1'b0;
        event_lines_reg[evt_accept_tag]   <= 6'd0;
        event_age_reg[evt_accept_tag]     <= accept_count_reg;
        accept_count_reg                  <= accept_count_reg + 3'd1;
      end
      if (accept_pending_reg) begin
        event_beams_reg[accept_tag_reg] <= header_beams;
        event_iq_reg[accept_tag_reg] <= header_iq;
        event_words_m1_reg[accept_tag_reg]   <= header_iq ? output_count_m1[13:1] :
            {1'b0, output_count_m1[13:2]};
      end

      // Lines delivered to staging
      if (word_write && word_line_last) begin
        event_lines_reg[word_tag] <= event_lines_reg[word_tag] + 6'd1;
      end

      // Slot, write and read counts. A burst counts from its start, because a
      // short one frees its slot before its address is accepted, and the
      // event must not complete with a burst still in the send register.
      for (tag_scan = 0; tag_scan < 4; tag_scan = tag_scan + 1) begin
        event_slots_reg[tag_scan] <= event_slots_reg[tag_scan] +
            {{SLOT_W{1'b0}}, (word_write && word_allocate && (word_tag == tag_scan[1:0]))} -
            {{SLOT_W{1'b0}}, (slot_read_free && (slot_read_free_tag == tag_scan[1:0]))} -
            {{SLOT_W{1'b0}}, (send_discard && (send_tag == tag_scan[1:0]))} -
            ((drop_pending_reg && (drop_pending_tag_reg == tag_scan[1:0])) ? drop_freed :
            {(SLOT_W + 1) {1'b0}}) -
            {{SLOT_W{1'b0}}, (skip_frees && (read_tag == tag_scan[1:0]))} -
            {{SLOT_W{1'b0}}, (land_frees && (landed_tag == tag_scan[1:0]))};
        event_writes_reg[tag_scan] <= event_writes_reg[tag_scan] +
            ((burst_start && (burst_tag == tag_scan[1:0])) ? 4'd1 : 4'd0) -
            ((m_wb_valid && (response_tag == tag_scan[1:0])) ? 4'd1 : 4'd0);
        event_reads_reg[tag_scan] <= event_reads_reg[tag_scan] +
            ((m_rq_valid && m_rq_ready && (read_tag == tag_scan[1:0])) ? 4'd1 : 4'd0) -
            ((m_rd_valid && m_rd_last && in_read_valid && (landed_tag == tag_scan[1:0])) ? 4'd1 : 4'd0);
      end

      // Errors
      if (m_wb_valid && m_wb_err) begin
        event_error_reg[response_tag] <= 1'b1;
      end
      if (m_rd_valid && m_rd_err && in_read_valid) begin
        event_error_reg[landed_tag] <= 1'b1;
      end

      drop_pending_reg <= drop_valid;
      if (drop_valid) begin
        event_dropped_reg[drop_tag] <= 1'b1;
        drop_pending_tag_reg        <= drop_tag;
      end

      // Completion, one event per cycle
      lines_done_reg <= 1'b0;
      if (done_found && !lines_done_reg) begin
        lines_done_reg           <= 1'b1;
        lines_done_tag_reg       <= done_tag;
        lines_done_err_reg       <= event_error_reg[done_tag];
        event_open_reg[done_tag] <= 1'b0;
      end
    end
  end

  // Bus errors go to the sequencer as they happen
  reg       flag_valid_reg;
  reg [1:0] flag_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flag_valid_reg <= 1'b0;
      flag_tag_reg   <= 2'd0;
    end else begin
      flag_valid_reg <= (m_wb_valid && m_wb_err) || (m_rd_valid && m_rd_err && in_read_valid);
      flag_tag_reg   <= (m_wb_valid && m_wb_err) ? response_tag : landed_tag;
    end
  end

  assign flag_valid = flag_valid_reg;
  assign flag_tag = flag_tag_reg;
  assign flag_bits = {
    {(`DWD_ST_FLAGS_W - `DWD_ST_BUS_ERROR - 1) {1'b0}}, 1'b1, {`DWD_ST_BUS_ERROR{1'b0}}
  };

endmodule
