// Output DMA with compounding
//
// Each beam unit's samples are packed into 16-byte words, which an arbiter
// takes one per cycle into staging slots of 2 KiB. A slot holds one segment
// of a line, ending on a 2 KiB address boundary, and goes out as one burst
// once it is complete. A line that accumulates, as the sequencer says for
// each line, first reads its bytes back from frame memory. That read, and
// every burst, waits until every earlier event has delivered its last output
// to staging and no staged or outstanding write of an earlier event touches
// its bytes (for a read, its 2 KiB block), which keeps reads and writes behind
// the writes they depend on.
`include "dwd_defs.vh"

module dwd_dma #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // Samples from the IQ demodulators
    input  wire [                   UNITS-1:0] s_ot_valid,
    output wire [                   UNITS-1:0] s_ot_ready,
    input  wire [                 2*UNITS-1:0] s_ot_tag,
    input  wire [`DWD_BEAM_W(UNITS)*UNITS-1:0] s_ot_beam,
    input  wire [                14*UNITS-1:0] s_ot_sample,
    input  wire [                   UNITS-1:0] s_ot_line_last,
    input  wire [                64*UNITS-1:0] s_ot_data,

    // Event handed to the engine
    input wire       evt_accept,
    input wire [1:0] evt_accept_tag,

    // Event header and line addresses
    output wire [                   1:0] hdr_tag,
    input  wire [             `DWD_HDR_W-1:0] hdr,
    output wire [                   1:0] line_tag,
    output wire [`DWD_BEAM_W(UNITS)-1:0] line_beam,
    input  wire [                  39:0] line_addr,
    input  wire                          line_accumulate,

    // Abort of one event
    input wire       drop_valid,
    input wire [1:0] drop_tag,

    // Write client
    output wire         m_wq_valid,
    input  wire         m_wq_ready,
    output wire [ 39:0] m_wq_addr,
    output wire [  7:0] m_wq_len,
    output wire         m_wd_valid,
    input  wire         m_wd_ready,
    output wire [127:0] m_wd_data,
    output wire [ 15:0] m_wd_strb,
    output wire         m_wd_last,
    input  wire         m_wb_valid,
    input  wire         m_wb_err,

    // Read client
    output wire         m_rq_valid,
    input  wire         m_rq_ready,
    output wire [ 39:0] m_rq_addr,
    output wire [  7:0] m_rq_len,
    input  wire         m_rd_valid,
    input  wire [127:0] m_rd_data,
    input  wire         m_rd_last,
    input  wire         m_rd_err,

    // Completion and flags to the sequencer
    output wire                       lines_done,
    output wire [                1:0] lines_done_tag,
    output wire                       lines_done_err,
    output wire                       flag_valid,
    output wire [                1:0] flag_tag,
    output wire [`DWD_ST_FLAGS_W-1:0] flag_bits
);

  `include "dwd_build.vh"

  localparam integer SLOTS = STAGE_SLOTS;
  localparam integer SLOT_W = (SLOTS == 64) ? 6 : 5;
  localparam integer BLOCK_W = 29;
  localparam integer WORD_INFO_W = 2 + BEAM_W + 13 + 128 + 16 + 1;

  // Event fields, kept by the event bookkeeping below
  wire [                  3:0] event_open;
  wire [                  3:0] event_dropped;
  wire [                  3:0] event_iq;
  wire [                  3:0] event_delivered;
  wire [                 11:0] event_ages;
  wire [                 12:0] event_words_m1;
  wire                         drop_pending;
  wire [                  1:0] drop_pending_tag;

  // ------------------------------------------------------------------
  // Per-unit word assembly
  // ------------------------------------------------------------------
  wire [            UNITS-1:0] out_valid;
  wire [            UNITS-1:0] out_ready;
  wire [WORD_INFO_W*UNITS-1:0] out_info;

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      dwd_dma_pack #(
          .LANES(LANES),
          .UNITS(UNITS)
      ) u_pack (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_ot_valid    (s_ot_valid[unit]),
          .s_ot_ready    (s_ot_ready[unit]),
          .s_ot_tag      (s_ot_tag[2*unit+:2]),
          .s_ot_beam     (s_ot_beam[BEAM_W*unit+:BEAM_W]),
          .s_ot_sample   (s_ot_sample[14*unit+:14]),
          .s_ot_line_last(s_ot_line_last[unit]),
          .s_ot_data     (s_ot_data[64*unit+:64]),
          .event_iq      (event_iq),
          .m_word_valid  (out_valid[unit]),
          .m_word_ready  (out_ready[unit]),
          .m_word_info   (out_info[WORD_INFO_W*unit+:WORD_INFO_W])
      );
    end
  endgenerate

  // ------------------------------------------------------------------
  // Round-robin pick of one word per cycle
  // ------------------------------------------------------------------
  reg     [     UNIT_W-1:0] rr_last_reg;
  reg     [     UNIT_W-1:0] pick;
  reg     [     UNIT_W-1:0] candidate;
  reg                       pick_valid;
  integer                   scan;

  // Stage A: line lookup, stage B: slot and staging write
  reg                       a_valid_reg;
  reg     [WORD_INFO_W-1:0] a_info_reg;
  reg                       b_valid_reg;
  reg     [WORD_INFO_W-1:0] b_info_reg;
  reg     [           35:0] b_line_reg;
  reg     [           12:0] b_words_m1_reg;
  reg                       b_accumulate_reg;
  wire                      b_advance;
  wire                      a_ready;

  always @(*) begin
    pick       = rr_last_reg;
    pick_valid = 1'b0;
    for (scan = UNITS; scan >= 1; scan = scan - 1) begin
      candidate = rr_last_reg + scan[UNIT_W-1:0];
      if (out_valid[candidate]) begin
        pick       = candidate;
        pick_valid = 1'b1;
      end
    end
  end

  assign a_ready = !a_valid_reg || !b_valid_reg || b_advance;

  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_pick
      assign out_ready[unit] = a_ready && pick_valid && (pick == unit);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_last_reg <= {UNIT_W{1'b0}};
      a_valid_reg <= 1'b0;
    end else if (a_ready) begin
      a_valid_reg <= pick_valid;
      if (pick_valid) begin
        rr_last_reg <= pick;
      end
    end
  end

  always @(posedge clk) begin
    if (a_ready && pick_valid) begin
      a_info_reg <= out_info[WORD_INFO_W*pick+:WORD_INFO_W];
    end
  end

  // Fields of the stage A word
  wire [       1:0] a_tag = a_info_reg[1:0];
  wire [BEAM_W-1:0] a_beam = a_info_reg[2+:BEAM_W];

  assign line_tag  = a_tag;
  assign line_beam = a_beam;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (!b_valid_reg || b_advance) begin
      b_valid_reg <= a_valid_reg;
    end
  end

  // The looked-up line address is registered as it is and the word address
  // is summed in stage B. Adding it here would put the sequencer's table
  // lookup and a 36-bit carry chain into one cycle.
  always @(posedge clk) begin
    if (a_valid_reg && (!b_valid_reg || b_advance)) begin
      b_info_reg       <= a_info_reg;
      b_line_reg       <= line_addr[39:4];
      b_words_m1_reg   <= event_words_m1;
      b_accumulate_reg <= line_accumulate;
    end
  end

  // Fields of the stage B word
  wire [        1:0] b_tag = b_info_reg[1:0];
  wire [ BEAM_W-1:0] b_beam = b_info_reg[2+:BEAM_W];
  wire [       12:0] b_offset = b_info_reg[2+BEAM_W+:13];
  wire [      127:0] b_data = b_info_reg[2+BEAM_W+13+:128];
  wire [       15:0] b_strb = b_info_reg[2+BEAM_W+13+128+:16];
  wire               b_line_last = b_info_reg[WORD_INFO_W-1];

  // Word address and line end
  wire [        7:0] b_word_sum = {1'b0, b_line_reg[6:0]} + {1'b0, b_offset[6:0]};
  wire [BLOCK_W-1:0] b_block_base = b_line_reg[35:7];
  wire [BLOCK_W-1:0] b_block_step = {23'd0, b_offset[12:7]};
  wire [BLOCK_W-1:0] b_block = b_block_base + b_block_step + {28'd0, b_word_sum[7]};
  wire [        6:0] b_word = b_word_sum[6:0];
  wire [       35:0] b_line_end = b_line_reg + {23'd0, b_words_m1_reg};

  // ------------------------------------------------------------------
  // Slot table
  // ------------------------------------------------------------------
  localparam [1:0] READ_NONE = 2'd0;
  localparam [1:0] READ_QUEUED = 2'd1;
  localparam [1:0] READ_ISSUED = 2'd2;
  localparam [1:0] READ_LANDED = 2'd3;

  reg     [    SLOTS-1:0] slot_used_reg;
  reg     [    SLOTS-1:0] slot_complete_reg;
  reg     [    SLOTS-1:0] slot_accumulate_reg;
  reg     [          1:0] slot_tag_reg        [    0:SLOTS-1];
  reg     [  BLOCK_W-1:0] slot_block_reg      [    0:SLOTS-1];
  reg     [          6:0] slot_first_reg      [    0:SLOTS-1];
  reg     [          6:0] slot_end_reg        [    0:SLOTS-1];
  reg     [          6:0] slot_last_reg       [    0:SLOTS-1];
  reg     [         15:0] slot_last_strb_reg  [    0:SLOTS-1];
  reg     [          1:0] slot_read_reg       [    0:SLOTS-1];
  reg     [          2:0] slot_rotation_reg   [    0:SLOTS-1];

  // Current slot of each beam
  reg     [BEAMS_MAX-1:0] beam_open_reg;
  reg     [   SLOT_W-1:0] beam_slot_reg       [0:BEAMS_MAX-1];

  reg     [   SLOT_W-1:0] free_slot;
  reg                     free_found;
  integer                 slot_scan;

  always @(*) begin
    free_slot  = {SLOT_W{1'b0}};
    free_found = 1'b0;
    for (slot_scan = SLOTS - 1; slot_scan >= 0; slot_scan = slot_scan - 1) begin
      if (!slot_used_reg[slot_scan]) begin
        free_slot  = slot_scan[SLOT_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  // We compare the open slot's block with the unresolved sum. A sum equals a
  // block exactly when every bit agrees with the carry that the block
  // implies, so no carry chain lies on the stage A ready path.
  wire [BLOCK_W-1:0] open_block = slot_block_reg[beam_slot_reg[b_beam]];
  wire [BLOCK_W-1:0] open_carry = {
    (b_block_base[BLOCK_W-2:0] & b_block_step[BLOCK_W-2:0]) |
        ((b_block_base[BLOCK_W-2:0] ^ b_block_step[BLOCK_W-2:0]) & ~open_block[BLOCK_W-2:0]),
    b_word_sum[7]
  };
  wire open_block_match = ((b_block_base ^ b_block_step ^ open_block ^ open_carry) == {BLOCK_W{1'b0}});

  wire b_dropped = event_dropped[b_tag];
  wire               b_hit = beam_open_reg[b_beam] && (slot_tag_reg[beam_slot_reg[b_beam]] == b_tag) &&
      open_block_match;
  wire b_allocate = b_valid_reg && !b_dropped && !b_hit;
  wire [SLOT_W-1:0] b_slot = b_hit ? beam_slot_reg[b_beam] : free_slot;
  wire read_queue_ready;
  wire send_queue_ready;
  wire stage_new_ready;
  // Two 7-bit values sum to 127 exactly when they are complements, so the
  // last word of a block is found without the carry chain of b_word
  wire b_block_last = &(b_line_reg[6:0] ^ b_offset[6:0]);
  wire b_complete = b_line_last || b_block_last;

  assign b_advance = b_valid_reg && (b_dropped || ((b_hit || free_found) && read_queue_ready &&
      send_queue_ready && stage_new_ready));

  wire                     b_write = b_advance && !b_dropped;
  wire                     b_end_here = (b_line_end[35:7] == b_block);
  // ------------------------------------------------------------------
  // Read-back issue (accumulate mode)
  // ------------------------------------------------------------------
  wire                     read_push = b_write && b_allocate && b_accumulate_reg;
  wire [       SLOT_W-1:0] read_head;
  wire [              1:0] read_tag;
  wire                     read_skip;
  wire                     in_read_valid;
  wire [       SLOT_W-1:0] in_read_slot;
  wire [              1:0] landed_tag;
  wire                     old_write;
  wire [              6:0] old_word;
  wire                     writes_room;
  wire [              1:0] response_tag;
  wire [              7:0] writes_used;
  wire [    8*BLOCK_W-1:0] writes_blocks;
  wire [             55:0] writes_firsts;
  wire [             55:0] writes_lasts;
  wire [             15:0] writes_tags;

  // Burst whose address is not yet accepted
  reg                      sending_reg;
  reg  [      BLOCK_W-1:0] aw_block_reg;
  reg  [              1:0] aw_tag_reg;
  reg  [              6:0] aw_first_reg;
  reg  [              7:0] aw_len_reg;
  reg  [              6:0] aw_last_reg;
  wire                     aw_accept = m_wq_valid && m_wq_ready;

  // Slot and event tables seen by the ordering check
  wire [      2*SLOTS-1:0] slot_tags;
  wire [BLOCK_W*SLOTS-1:0] slot_blocks;
  wire [      7*SLOTS-1:0] slot_firsts;
  wire [      7*SLOTS-1:0] slot_ends;
  wire [      7*SLOTS-1:0] slot_lasts;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_view
      assign slot_tags[2*slot+:2] = slot_tag_reg[slot];
      assign slot_blocks[BLOCK_W*slot+:BLOCK_W] = slot_block_reg[slot];
      assign slot_firsts[7*slot+:7] = slot_first_reg[slot];
      assign slot_ends[7*slot+:7] = slot_end_reg[slot];
      assign slot_lasts[7*slot+:7] = slot_last_reg[slot];
    end
  endgenerate

  dwd_dma_order #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .BLOCK_W(BLOCK_W)
  ) u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_push       (read_push),
      .read_queue_ready(read_queue_ready),
      .read_slot       (b_slot),
      .slot_used       (slot_used_reg),
      .slot_tags       (slot_tags),
      .slot_blocks     (slot_blocks),
      .slot_firsts     (slot_firsts),
      .slot_ends       (slot_ends),
      .read_head       (read_head),
      .read_tag        (read_tag),
      .read_first      (slot_first_reg[read_head]),
      .read_end        (slot_end_reg[read_head]),
      .read_skip       (read_skip),
      .event_open      (event_open),
      .event_dropped   (event_dropped),
      .event_delivered (event_delivered),
      .event_ages      (event_ages),
      .sending         (sending_reg),
      .aw_block        (aw_block_reg),
      .aw_first        (aw_first_reg),
      .aw_last         (aw_last_reg),
      .aw_tag          (aw_tag_reg),
      .aw_accept       (aw_accept),
      .m_wb_valid      (m_wb_valid),
      .writes_room     (writes_room),
      .response_tag    (response_tag),
      .writes_used     (writes_used),
      .writes_blocks   (writes_blocks),
      .writes_firsts   (writes_firsts),
      .writes_lasts    (writes_lasts),
      .writes_tags     (writes_tags),
      .m_rq_valid      (m_rq_valid),
      .m_rq_ready      (m_rq_ready),
      .m_rq_addr       (m_rq_addr),
      .m_rq_len        (m_rq_len),
      .m_rd_valid      (m_rd_valid),
      .m_rd_last       (m_rd_last),
      .in_read_valid   (in_read_valid),
      .in_read_slot    (in_read_slot),
      .landed_tag      (landed_tag),
      .old_write       (old_write),
      .old_word        (old_word)
  );

  // Send queues of complete slots, one per event. A complete slot is queued
  // a cycle after stage B, from registers of its own, which keeps the slot
  // lookup and the hazard compare against every slot out of one cycle. The
  // wait is safe because only a queued slot is sent or discarded, and an
  // event with a used slot stays open.
  reg                send_push_reg;
  reg  [ SLOT_W-1:0] send_slot_reg;
  reg  [        1:0] send_push_tag_reg;
  reg  [BLOCK_W-1:0] send_block_reg;
  reg  [        6:0] send_first_reg;
  reg  [        6:0] send_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_push_reg <= 1'b0;
    end else begin
      send_push_reg <= b_write && b_complete;
    end
  end

  always @(posedge clk) begin
    if (b_write && b_complete) begin
      send_slot_reg     <= b_slot;
      send_push_tag_reg <= b_tag;
      send_block_reg    <= b_block;
      send_first_reg    <= b_allocate ? b_word : slot_first_reg[b_slot];
      send_last_reg     <= b_word;
    end
  end

  wire              send_push = send_push_reg;
  wire              send_head_valid;
  wire              send_read_ok;
  wire [SLOT_W-1:0] send_head;
  wire [       1:0] send_tag;
  wire [ SLOTS-1:0] slot_read_done;
  wire              send_discard;
  wire              send_start;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_read_done
      assign slot_read_done[slot] = !slot_accumulate_reg[slot] || (slot_read_reg[slot] == READ_LANDED) ||
          (slot_read_reg[slot] == READ_NONE);
    end
  endgenerate

  dwd_dma_send #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .BLOCK_W(BLOCK_W)
  ) u_send (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (send_push),
      .push_ready     (send_queue_ready),
      .push_slot      (send_slot_reg),
      .push_tag       (send_push_tag_reg),
      .push_block     (send_block_reg),
      .push_first     (send_first_reg),
      .push_last      (send_last_reg),
      .slot_used      (slot_used_reg),
      .slot_tags      (slot_tags),
      .slot_blocks    (slot_blocks),
      .slot_firsts    (slot_firsts),
      .slot_ends      (slot_ends),
      .slot_lasts     (slot_lasts),
      .slot_read_done (slot_read_done),
      .event_open     (event_open),
      .event_dropped  (event_dropped),
      .event_delivered(event_delivered),
      .event_ages     (event_ages),
      .sending        (sending_reg),
      .aw_block       (aw_block_reg),
      .aw_first       (aw_first_reg),
      .aw_last        (aw_last_reg),
      .aw_tag         (aw_tag_reg),
      .writes_used    (writes_used),
      .writes_blocks  (writes_blocks),
      .writes_firsts  (writes_firsts),
      .writes_lasts   (writes_lasts),
      .writes_tags    (writes_tags),
      .head_valid     (send_head_valid),
      .head_go        (send_read_ok),
      .head_slot      (send_head),
      .head_tag       (send_tag),
      .head_start     (send_start),
      .head_discard   (send_discard)
  );

  // ------------------------------------------------------------------
  // Burst send
  // ------------------------------------------------------------------
  assign send_discard = send_head_valid && send_read_ok && event_dropped[send_tag];
  wire stage_send_ready;
  wire stage_wd_valid;
  wire stage_wd_ready;
  wire send_slot_read;

  assign send_start = send_head_valid && send_read_ok && !event_dropped[send_tag] &&
      stage_send_ready && (!sending_reg || m_wq_ready) && writes_room;

  // The address is latched, because a short burst may free its slot before
  // the address is accepted
  assign m_wq_valid = sending_reg;
  assign m_wq_addr  = {aw_block_reg, aw_first_reg, 4'd0};
  assign m_wq_len   = aw_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg <= 1'b0;
    end else if (send_start) begin
      sending_reg <= 1'b1;
    end else if (m_wq_valid && m_wq_ready) begin
      sending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (send_start) begin
      aw_block_reg <= slot_block_reg[send_head];
      aw_tag_reg   <= send_tag;
      aw_first_reg <= slot_first_reg[send_head];
      aw_len_reg   <= {1'b0, slot_last_reg[send_head] - slot_first_reg[send_head]};
      aw_last_reg  <= slot_last_reg[send_head];
    end
  end

  wire [SLOT_W-1:0] send_read_slot;

  dwd_dma_stage #(
      .SLOT_W(SLOT_W),
      .BEAMS (BEAMS_MAX),
      .BEAM_W(BEAM_W)
  ) u_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .new_valid      (b_write),
      .new_ready      (stage_new_ready),
      .new_slot       (b_slot),
      .new_beam       (b_beam),
      .new_word       (b_word),
      .new_line_last  (b_line_last),
      .new_data       (b_data),
      .old_valid      (old_write),
      .old_slot       (in_read_slot),
      .old_rotation   (slot_rotation_reg[in_read_slot]),
      .old_word       (old_word),
      .old_last       (m_rd_last),
      .old_data       (m_rd_data),
      .send_valid     (send_start),
      .send_ready     (stage_send_ready),
      .send_slot      (send_head),
      .send_rotation  (slot_rotation_reg[send_head]),
      .send_first     (slot_first_reg[send_head]),
      .send_last      (slot_last_reg[send_head]),
      .send_last_strb (slot_last_strb_reg[send_head]),
      .send_accumulate(slot_accumulate_reg[send_head]),
      .send_slot_read (send_slot_read),
      .send_read_slot (send_read_slot),
      .m_wd_valid     (stage_wd_valid),
      .m_wd_ready     (stage_wd_ready),
      .m_wd_data      (m_wd_data),
      .m_wd_strb      (m_wd_strb),
      .m_wd_last      (m_wd_last)
  );

  // Write data of a burst waits for its address
  reg  [3:0] aw_credit_reg;
  wire       wd_last_beat = m_wd_valid && m_wd_ready && m_wd_last;

  assign m_wd_valid = stage_wd_valid && (aw_credit_reg != 4'd0);
  assign stage_wd_ready = m_wd_ready && (aw_credit_reg != 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_credit_reg <= 4'd0;
    end else if ((m_wq_valid && m_wq_ready) && !wd_last_beat) begin
      aw_credit_reg <= aw_credit_reg + 4'd1;
    end else if (!(m_wq_valid && m_wq_ready) && wd_last_beat) begin
      aw_credit_reg <= aw_credit_reg - 4'd1;
    end
  end

  integer index;

  // Slots of dropped events freed where their read leaves or lands
  reg [SLOTS-1:0] drop_frees;
  wire skip_frees = read_skip && !slot_complete_reg[read_head];
  wire             land_frees = m_rd_valid && m_rd_last && in_read_valid && event_dropped[landed_tag] &&
      !slot_complete_reg[in_read_slot];

  always @(*) begin
    for (index = 0; index < SLOTS; index = index + 1) begin
      drop_frees[index] = slot_used_reg[index] && !slot_complete_reg[index] &&
          (slot_tag_reg[index] == drop_pending_tag) &&
          ((slot_read_reg[index] == READ_NONE) || (slot_read_reg[index] == READ_LANDED));
    end
  end

  // ------------------------------------------------------------------
  // Slot table updates
  // ------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_used_reg       <= {SLOTS{1'b0}};
      slot_complete_reg   <= {SLOTS{1'b0}};
      slot_accumulate_reg <= {SLOTS{1'b0}};
      beam_open_reg       <= {BEAMS_MAX{1'b0}};
      for (index = 0; index < SLOTS; index = index + 1) begin
        slot_read_reg[index] <= READ_NONE;
      end
    end else begin
      // Beams of a dropped event close, ahead of new words that open them
      if (drop_pending) begin
        for (index = 0; index < BEAMS_MAX; index = index + 1) begin
          if (slot_tag_reg[beam_slot_reg[index]] == drop_pending_tag) begin
            beam_open_reg[index] <= 1'b0;
          end
        end
      end

      // Allocate and fill
      if (b_write && b_allocate) begin
        slot_used_reg[b_slot]       <= 1'b1;
        slot_complete_reg[b_slot]   <= 1'b0;
        slot_accumulate_reg[b_slot] <= b_accumulate_reg;
        slot_tag_reg[b_slot]        <= b_tag;
        slot_rotation_reg[b_slot]   <= b_beam[2:0];
        slot_block_reg[b_slot]      <= b_block;
        slot_first_reg[b_slot]      <= b_word;
        slot_end_reg[b_slot]        <= b_end_here ? b_line_end[6:0] : 7'd127;
        slot_read_reg[b_slot]       <= b_accumulate_reg ? READ_QUEUED : READ_NONE;
      end
      if (b_write) begin
        slot_last_reg[b_slot]      <= b_word;
        slot_last_strb_reg[b_slot] <= b_strb;
        if (b_complete) begin
          slot_complete_reg[b_slot] <= 1'b1;
          beam_open_reg[b_beam]     <= 1'b0;
        end else begin
          beam_open_reg[b_beam] <= 1'b1;
          beam_slot_reg[b_beam] <= b_slot;
        end
      end

      // Read-back progress
      if (m_rq_valid && m_rq_ready) begin
        slot_read_reg[read_head] <= READ_ISSUED;
      end
      if (read_skip) begin
        slot_read_reg[read_head] <= READ_NONE;
      end
      if (m_rd_valid && m_rd_last && in_read_valid) begin
        slot_read_reg[in_read_slot] <= READ_LANDED;
      end

      // Free after the last word is read, or when discarded
      if (send_slot_read) begin
        slot_used_reg[send_read_slot] <= 1'b0;
      end
      if (send_discard) begin
        slot_used_reg[send_head] <= 1'b0;
      end

      // Drop: open slots of the event that wait for nothing are freed. A
      // slot whose read is still queued or issued is freed when the read
      // leaves the queue or lands, because a freed slot with an entry left in
      // the queue could be allocated again and read twice.
      if (drop_pending) begin
        for (index = 0; index < SLOTS; index = index + 1) begin
          if (drop_frees[index]) begin
            slot_used_reg[index] <= 1'b0;
          end
        end
      end
      if (skip_frees) begin
        slot_used_reg[read_head] <= 1'b0;
      end
      if (land_frees) begin
        slot_used_reg[in_read_slot] <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Event bookkeeping
  // ------------------------------------------------------------------
  wire [1:0] freed_tag_read = slot_tag_reg[send_read_slot];

  dwd_dma_events #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_events (
      .clk               (clk),
      .rst_n             (rst_n),
      .evt_accept        (evt_accept),
      .evt_accept_tag    (evt_accept_tag),
      .hdr_tag           (hdr_tag),
      .hdr               (hdr),
      .drop_valid        (drop_valid),
      .drop_tag          (drop_tag),
      .event_open        (event_open),
      .event_dropped     (event_dropped),
      .event_iq          (event_iq),
      .event_delivered   (event_delivered),
      .event_ages        (event_ages),
      .words_tag         (a_tag),
      .words_m1          (event_words_m1),
      .drop_pending      (drop_pending),
      .drop_pending_tag  (drop_pending_tag),
      .word_write        (b_write),
      .word_allocate     (b_allocate),
      .word_line_last    (b_line_last),
      .word_tag          (b_tag),
      .slot_read_free    (send_slot_read),
      .slot_read_free_tag(freed_tag_read),
      .send_discard      (send_discard),
      .send_tag          (send_tag),
      .drop_frees        (drop_frees),
      .skip_frees        (skip_frees),
      .land_frees        (land_frees),
      .burst_start       (send_start),
      .burst_tag         (send_tag),
      .m_wb_valid        (m_wb_valid),
      .m_wb_err          (m_wb_err),
      .response_tag      (response_tag),
      .m_rq_valid        (m_rq_valid),
      .m_rq_ready        (m_rq_ready),
      .read_tag          (read_tag),
      .m_rd_valid        (m_rd_valid),
      .m_rd_last         (m_rd_last),
      .m_rd_err          (m_rd_err),
      .in_read_valid     (in_read_valid),
      .landed_tag        (landed_tag),
      .lines_done        (lines_done),
      .lines_done_tag    (lines_done_tag),
      .lines_done_err    (lines_done_err),
      .flag_valid        (flag_valid),
      .flag_tag          (flag_tag),
      .flag_bits         (flag_bits)
  );

endmodule
