// Send queues of the output DMA. Complete slots wait in a queue of their own
// event, so slots of one event leave in the order they completed and an event
// never waits behind a younger one. A head may start once every earlier event
// has delivered its outputs and no staged, pending or outstanding write of an
// earlier event touches its words, with the compares that hold compounding
// reads. The hazard is taken as a slot is queued and again for every waiting
// head, one cycle late. The oldest head that may start goes first, and heads
// of a dropped event are discarded ahead of any start.

module dwd_dma_send #(
    parameter integer SLOTS   = 64,
    parameter integer SLOT_W  = 6,
    parameter integer BLOCK_W = 29
) (
    input wire clk,
    input wire rst_n,

    // complete slots
    input  wire              push,
    output wire              push_ready,
    input  wire [SLOT_W-1:0] push_slot,
    input  wire [       1:0] push_tag,
    input  wire [BLOCK_W-1:0] push_block,
    input  wire [       6:0] push_first,
    input  wire [       6:0] push_last,

    // slot table
    input wire [        SLOTS-1:0] slot_used,
    input wire [      2*SLOTS-1:0] slot_tags,
    input wire [BLOCK_W*SLOTS-1:0] slot_blocks,
    input wire [      7*SLOTS-1:0] slot_firsts,
    input wire [      7*SLOTS-1:0] slot_ends,
    input wire [      7*SLOTS-1:0] slot_lasts,
    input wire [        SLOTS-1:0] slot_read_done,

    // event state
    input wire [ 3:0] event_open,
    input wire [ 3:0] event_dropped,
    input wire [ 3:0] event_delivered,
    input wire [11:0] event_ages,

    // writes past their slot
    input wire                 sending,
    input wire [  BLOCK_W-1:0] aw_block,
    input wire [          6:0] aw_first,
    input wire [          6:0] aw_last,
    input wire [          1:0] aw_tag,
    input wire [          7:0] writes_used,
    input wire [8*BLOCK_W-1:0] writes_blocks,
    input wire [         55:0] writes_firsts,
    input wire [         55:0] writes_lasts,
    input wire [         15:0] writes_tags,

    // chosen head
    output wire              head_valid,
    output wire              head_go,
    output wire [SLOT_W-1:0] head_slot,
    output wire [       1:0] head_tag,
    input  wire              head_start,
    input  wire              head_discard
);

  `include "dwd_dma_age.vh"

  integer              tag_scan;
  integer              other;

  // Per-event queues of a slot and whether it was clear of hazards when
  // queued
  wire    [       3:0] queue_valid;
  wire    [       3:0] queue_ready;
  wire    [  SLOT_W:0] queue_data   [0:3];
  wire    [       3:0] queue_pop;
  wire                 push_clear;

  genvar queue;
  generate
    for (queue = 0; queue < 4; queue = queue + 1) begin : g_queue
      dwd_fifo #(
          .WIDTH  (SLOT_W + 1),
          .DEPTH  (SLOTS),
          .LEVEL_W(7)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push && (push_tag == queue)),
          .s_ready(queue_ready[queue]),
          .s_data ({push_clear, push_slot}),
          .m_valid(queue_valid[queue]),
          .m_ready(queue_pop[queue]),
          .m_data (queue_data[queue]),
          .level  ()
      );
    end
  endgenerate

  // A queue holds at most every slot, so it never refuses a push
  assign push_ready = &queue_ready;

  // Hazards of the four heads and of the slot being queued. A hazard never
  // appears for a slot that is already complete, because an earlier event
  // adds a slot only before it has delivered, and a write moves from its slot
  // to the send register and on to the outstanding table with one of them
  // always showing it. So a slot clear when queued stays clear, and a head's
  // hazard may be a cycle old.
  wire [5*BLOCK_W-1:0] hazard_blocks;
  wire [         34:0] hazard_firsts;
  wire [         34:0] hazard_lasts;
  wire [         14:0] hazard_ages;
  wire [          4:0] blocked;

  generate
    for (queue = 0; queue < 4; queue = queue + 1) begin : g_head
      wire [SLOT_W-1:0] slot = queue_data[queue][SLOT_W-1:0];

      assign hazard_blocks[BLOCK_W*queue+:BLOCK_W] = slot_blocks[BLOCK_W*slot+:BLOCK_W];
      assign hazard_firsts[7*queue+:7] = slot_firsts[7*slot+:7];
      assign hazard_lasts[7*queue+:7] = slot_lasts[7*slot+:7];
    end
  endgenerate

  assign hazard_blocks[BLOCK_W*4+:BLOCK_W] = push_block;
  assign hazard_firsts[28+:7] = push_first;
  assign hazard_lasts[28+:7] = push_last;
  assign hazard_ages = {event_ages[3*push_tag+:3], event_ages};

  dwd_dma_hazard #(
      .SLOTS  (SLOTS),
      .BLOCK_W(BLOCK_W),
      .HEADS  (5)
  ) u_hazard (
      .head_blocks    (hazard_blocks),
      .head_firsts    (hazard_firsts),
      .head_lasts     (hazard_lasts),
      .head_ages      (hazard_ages),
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
      .blocked        (blocked)
  );

  assign push_clear = !blocked[4];

  // A head's own hazard counts once it has stayed a cycle
  reg [3:0] recheck_valid_reg;
  reg [3:0] recheck_blocked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      recheck_valid_reg   <= 4'd0;
      recheck_blocked_reg <= 4'hf;
    end else begin
      recheck_valid_reg   <= queue_valid & ~queue_pop;
      recheck_blocked_reg <= blocked[3:0];
    end
  end

  // choice of head
  reg [3:0] may_start;
  reg [3:0] may_discard;
  reg [3:0] oldest;
  reg [1:0] chosen;
  reg       chosen_found;

  always @(*) begin
    for (tag_scan = 0; tag_scan < 4; tag_scan = tag_scan + 1) begin
      may_discard[tag_scan] = queue_valid[tag_scan] && event_dropped[tag_scan] &&
          slot_read_done[queue_data[tag_scan][SLOT_W-1:0]];
      may_start[tag_scan] = queue_valid[tag_scan] && !event_dropped[tag_scan] &&
          (queue_data[tag_scan][SLOT_W] ||
          (recheck_valid_reg[tag_scan] && !recheck_blocked_reg[tag_scan])) &&
          slot_read_done[queue_data[tag_scan][SLOT_W-1:0]];
    end
    for (tag_scan = 0; tag_scan < 4; tag_scan = tag_scan + 1) begin
      oldest[tag_scan] = may_start[tag_scan];
      for (other = 0; other < 4; other = other + 1) begin
        if (may_start[other] && is_older(event_ages[3*other+:3], event_ages[3*tag_scan+:3])) begin
          oldest[tag_scan] = 1'b0;
        end
      end
    end

    // A discard goes first, then the oldest start, else any waiting head
    chosen       = 2'd0;
    chosen_found = 1'b0;
    for (tag_scan = 3; tag_scan >= 0; tag_scan = tag_scan - 1) begin
      if (queue_valid[tag_scan]) begin
        chosen = tag_scan[1:0];
      end
    end
    for (tag_scan = 3; tag_scan >= 0; tag_scan = tag_scan - 1) begin
      if (oldest[tag_scan]) begin
        chosen       = tag_scan[1:0];
        chosen_found = 1'b1;
      end
    end
    for (tag_scan = 3; tag_scan >= 0; tag_scan = tag_scan - 1) begin
      if (may_discard[tag_scan]) begin
        chosen       = tag_scan[1:0];
        chosen_found = 1'b1;
      end
    end
  end

  assign head_valid = |queue_valid;
  assign head_go    = chosen_found;
  assign head_slot  = queue_data[chosen][SLOT_W-1:0];
  assign head_tag   = chosen;

  generate
    for (queue = 0; queue < 4; queue = queue + 1) begin : g_done
      assign queue_pop[queue] = (head_start || head_discard) && (chosen == queue);
    end
  endgenerate

endmodule
