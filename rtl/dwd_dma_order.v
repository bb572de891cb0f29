// Read-back issue of the output DMA in accumulate mode. Slots queue here for
// the read of their old frame memory contents, and a slot stays allocated
// while its entry is queued, so an entry always names its own allocation. A
// read is held back while an older event still owes outputs, or while a
// staged, pending or outstanding write of an older event touches the same
// 2 KiB block. We keep the table of outstanding write bursts here for that
// check, in response order. The queue head sits in a register, and its hazard
// is registered too, so the request leaves from registers.

`include "dwd_defs.vh"

module dwd_dma_order #(
    parameter integer SLOTS   = 64,
    parameter integer SLOT_W  = 6,
    parameter integer BLOCK_W = 29
) (
    input wire clk,
    input wire rst_n,

    // slots waiting for their read
    input  wire              read_push,
    output wire              read_queue_ready,
    input  wire [SLOT_W-1:0] read_slot,

    // slot table
    input wire [        SLOTS-1:0] slot_used,
    input wire [      2*SLOTS-1:0] slot_tags,
    input wire [BLOCK_W*SLOTS-1:0] slot_blocks,
    input wire [      7*SLOTS-1:0] slot_firsts,
    input wire [      7*SLOTS-1:0] slot_ends,

    // head of the queue and its word range
    output wire [SLOT_W-1:0] read_head,
    output wire [       1:0] read_tag,
    input  wire [       6:0] read_first,
    input  wire [       6:0] read_end,
    output wire              read_skip,

    // event state
    input wire [ 3:0] event_open,
    input wire [ 3:0] event_dropped,
    input wire [ 3:0] event_delivered,
    input wire [11:0] event_ages,

    // write bursts
    input  wire               sending,
    input  wire [BLOCK_W-1:0] aw_block,
    input  wire [        6:0] aw_first,
    input  wire [        6:0] aw_last,
    input  wire [        1:0] aw_tag,
    input  wire               aw_accept,
    input  wire               m_wb_valid,
    output wire               writes_room,
    output wire [        1:0] response_tag,
    output wire [        7:0] writes_used,
    output wire [8*BLOCK_W-1:0] writes_blocks,
    output wire [         55:0] writes_firsts,
    output wire [         55:0] writes_lasts,
    output wire [       15:0] writes_tags,

    // read client
    output wire        m_rq_valid,
    input  wire        m_rq_ready,
    output wire [39:0] m_rq_addr,
    output wire [ 7:0] m_rq_len,
    input  wire        m_rd_valid,
    input  wire        m_rd_last,

    // old words landing in staging
    output wire              in_read_valid,
    output wire [SLOT_W-1:0] in_read_slot,
    output wire [       1:0] landed_tag,
    output wire              old_write,
    output wire [       6:0] old_word
);

  localparam integer WRITES_MAX = 8;

  // read queue
  wire                 queue_valid;
  wire    [SLOT_W-1:0] queue_slot;
  wire                 queue_pop;

  dwd_fifo #(
      .WIDTH  (SLOT_W),
      .DEPTH  (SLOTS),
      .LEVEL_W(7)
  ) u_read_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_push),
      .s_ready(read_queue_ready),
      .s_data (read_slot),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_slot),
      .level  ()
  );

  // outstanding write bursts
  reg [   BLOCK_W-1:0] write_block_reg[0:WRITES_MAX-1];
  reg [           1:0] write_tag_reg  [0:WRITES_MAX-1];
  reg [           6:0] write_first_reg[0:WRITES_MAX-1];
  reg [           6:0] write_last_reg [0:WRITES_MAX-1];
  reg [WRITES_MAX-1:0] write_used_reg;
  reg [           2:0] write_head_reg;
  reg [           2:0] write_tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_used_reg <= {WRITES_MAX{1'b0}};
      write_head_reg <= 3'd0;
      write_tail_reg <= 3'd0;
    end else begin
      if (aw_accept) begin
        write_used_reg[write_tail_reg]  <= 1'b1;
        write_block_reg[write_tail_reg] <= aw_block;
        write_tag_reg[write_tail_reg]   <= aw_tag;
        write_first_reg[write_tail_reg] <= aw_first;
        write_last_reg[write_tail_reg]  <= aw_last;
        write_tail_reg                  <= write_tail_reg + 3'd1;
      end
      if (m_wb_valid) begin
        write_used_reg[write_head_reg] <= 1'b0;
        write_head_reg                 <= write_head_reg + 3'd1;
      end
    end
  end

  // A burst may start as the one in the send register is accepted, and then
  // needs the entry after it
  assign writes_room  = sending ? !write_used_reg[write_tail_reg+3'd1] : !write_used_reg[write_tail_reg];
  assign response_tag = write_tag_reg[write_head_reg];
  assign writes_used  = write_used_reg;

  genvar write_index;
  generate
    for (write_index = 0; write_index < WRITES_MAX; write_index = write_index + 1) begin : g_write_view
      assign writes_blocks[BLOCK_W*write_index+:BLOCK_W] = write_block_reg[write_index];
      assign writes_tags[2*write_index+:2] = write_tag_reg[write_index];
      assign writes_firsts[7*write_index+:7] = write_first_reg[write_index];
      assign writes_lasts[7*write_index+:7] = write_last_reg[write_index];
    end
  endgenerate

  // head register
  reg                head_valid_reg;
  reg                head_checked_reg;
  reg                head_blocked_reg;
  reg  [ SLOT_W-1:0] head_slot_reg;
  reg  [        1:0] head_tag_reg;
  reg  [BLOCK_W-1:0] head_block_reg;
  reg                head_loaded_reg;
  reg  [BLOCK_W-1:0] head_address_reg;
  reg  [        6:0] head_first_reg;
  reg  [        6:0] head_length_reg;
  wire               head_done;

  assign queue_pop = queue_valid && (!head_valid_reg || head_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg   <= 1'b0;
      head_checked_reg <= 1'b0;
    end else if (queue_pop) begin
      head_valid_reg   <= 1'b1;
      head_checked_reg <= 1'b0;
    end else if (head_done) begin
      head_valid_reg   <= 1'b0;
      head_checked_reg <= 1'b0;
    end else begin
      head_checked_reg <= head_valid_reg;
    end
  end

  // The slot's block, tag and word range are written when it is queued and
  // stay while it waits, so they are copied here once. The port takes its own
  // copy of the block, away from the fan-out of the hazard compares.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_loaded_reg <= 1'b0;
    end else begin
      head_loaded_reg <= queue_pop;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      head_slot_reg  <= queue_slot;
      head_tag_reg   <= slot_tags[2*queue_slot+:2];
      head_block_reg <= slot_blocks[BLOCK_W*queue_slot+:BLOCK_W];
    end
    if (head_loaded_reg) begin
      head_address_reg <= head_block_reg;
      head_first_reg   <= read_first;
      head_length_reg  <= read_end - read_first;
    end
  end

  assign read_head = head_slot_reg;
  assign read_tag  = head_tag_reg;

  // A read gives the whole block as its range, so it waits for any earlier
  // write to the block, as it always has. The hazard is registered, so a read
  // goes out on the state of the cycle before. That is safe because a hazard
  // never appears for a waiting head. An older event adds a slot only before
  // it has delivered, and a write moves from its slot to the send register
  // and on to the table with one of them always showing it.
  wire read_blocked;

  dwd_dma_hazard #(
      .SLOTS  (SLOTS),
      .BLOCK_W(BLOCK_W),
      .HEADS  (1)
  ) u_hazard (
      .head_blocks    (head_block_reg),
      .head_firsts    (7'd0),
      .head_lasts     (7'd127),
      .head_ages      (event_ages[3*head_tag_reg+:3]),
      .slot_used      (slot_used),
      .slot_tags      (slot_tags),
      .slot_blocks    (slot_blocks),
      .slot_firsts    (slot_firsts),
      .slot_ends      (slot_ends),
      .event_open     (event_open),
      .event_delivered(event_delivered),
      .event_ages     (event_ages),
      .sending        (sending),
      .aw_block       (aw_block),
      .aw_first       (aw_first),
      .aw_last        (aw_last),
      .aw_tag         (aw_tag),
      .writes_used    (writes_used),
      .writes_blocks  (writes_blocks),
      .writes_firsts  (writes_firsts),
      .writes_lasts   (writes_lasts),
      .writes_tags    (writes_tags),
      .blocked        (read_blocked)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      head_blocked_reg <= 1'b1;
    end else begin
      head_blocked_reg <= read_blocked;
    end
  end

  // read issue
  // A request already shown to the master is held through a drop of its
  // event, and its words land in the dropped slot, which is freed then.
  wire [3:0] in_reads_level;
  wire       read_head_valid = head_valid_reg && head_checked_reg;
  reg        request_held_reg;

  assign read_skip = head_valid_reg && event_dropped[head_tag_reg] && !request_held_reg;
  assign m_rq_valid = read_head_valid && !head_blocked_reg &&
      (!event_dropped[head_tag_reg] || request_held_reg) && (in_reads_level != 4'd8);
  assign m_rq_addr = {head_address_reg, head_first_reg, 4'd0};
  assign m_rq_len = {1'b0, head_length_reg};
  assign head_done = read_skip || (m_rq_valid && m_rq_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      request_held_reg <= 1'b0;
    end else begin
      request_held_reg <= m_rq_valid && !m_rq_ready;
    end
  end

  // reads in flight, in order
  wire [6:0] in_read_first;
  reg  [6:0] read_beat_reg;

  dwd_fifo #(
      .WIDTH  (SLOT_W + 7),
      .DEPTH  (8),
      .LEVEL_W(4)
  ) u_reads_in_flight (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_rq_valid && m_rq_ready),
      .s_ready(),
      .s_data ({head_first_reg, head_slot_reg}),
      .m_valid(in_read_valid),
      .m_ready(m_rd_valid && m_rd_last),
      .m_data ({in_read_first, in_read_slot}),
      .level  (in_reads_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_beat_reg <= 7'd0;
    end else if (m_rd_valid) begin
      read_beat_reg <= m_rd_last ? 7'd0 : read_beat_reg + 7'd1;
    end
  end

  assign old_write  = m_rd_valid && in_read_valid;
  assign old_word   = in_read_first + read_beat_reg;
  assign landed_tag = slot_tags[2*in_read_slot+:2];

endmodule
