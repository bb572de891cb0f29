// Ordering hazard of the output DMA. A read-back or a burst must wait while an
// earlier event still owes outputs, or while a staged, pending or outstanding
// write of an earlier event touches its words. Words are compared as a 2 KiB
// block and a range of 16-byte words in it, and a head that gives the whole
// block compares blocks only. One compare set per head, combinational.

module dwd_dma_hazard #(
    parameter integer SLOTS   = 64,
    parameter integer BLOCK_W = 29,
    parameter integer HEADS   = 1
) (
    input wire [HEADS*BLOCK_W-1:0] head_blocks,
    input wire [      7*HEADS-1:0] head_firsts,
    input wire [      7*HEADS-1:0] head_lasts,
    input wire [      3*HEADS-1:0] head_ages,

    input wire [        SLOTS-1:0] slot_used,
    input wire [      2*SLOTS-1:0] slot_tags,
    input wire [BLOCK_W*SLOTS-1:0] slot_blocks,
    input wire [      7*SLOTS-1:0] slot_firsts,
    input wire [      7*SLOTS-1:0] slot_ends,

    input wire [ 3:0] event_open,
    input wire [ 3:0] event_delivered,
    input wire [11:0] event_ages,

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

    output reg [HEADS-1:0] blocked
);

  localparam integer WRITES_MAX = 8;

  `include "dwd_dma_age.vh"

  function automatic overlaps;
    input [6:0] first_a;
    input [6:0] last_a;
    input [6:0] first_b;
    input [6:0] last_b;
    begin
      overlaps = (first_a <= last_b) && (first_b <= last_a);
    end
  endfunction

  integer             head;
  integer             older_scan;
  integer             entry;
  reg     [      2:0] age;
  reg     [BLOCK_W-1:0] block;
  reg     [      6:0] first;
  reg     [      6:0] last;

  always @(*) begin
    blocked = {HEADS{1'b0}};
    for (head = 0; head < HEADS; head = head + 1) begin
      age   = head_ages[3*head+:3];
      block = head_blocks[BLOCK_W*head+:BLOCK_W];
      first = head_firsts[7*head+:7];
      last  = head_lasts[7*head+:7];
      for (older_scan = 0; older_scan < 4; older_scan = older_scan + 1) begin
        if (event_open[older_scan] && is_older(event_ages[3*older_scan+:3], age) &&
            !event_delivered[older_scan]) begin
          blocked[head] = 1'b1;
        end
      end
      for (entry = 0; entry < SLOTS; entry = entry + 1) begin
        if (slot_used[entry] && (slot_blocks[BLOCK_W*entry+:BLOCK_W] == block) &&
            overlaps(slot_firsts[7*entry+:7], slot_ends[7*entry+:7], first, last) &&
            is_older(event_ages[3*slot_tags[2*entry+:2]+:3], age)) begin
          blocked[head] = 1'b1;
        end
      end
      for (entry = 0; entry < WRITES_MAX; entry = entry + 1) begin
        if (writes_used[entry] && (writes_blocks[BLOCK_W*entry+:BLOCK_W] == block) &&
            overlaps(writes_firsts[7*entry+:7], writes_lasts[7*entry+:7], first, last) &&
            is_older(event_ages[3*writes_tags[2*entry+:2]+:3], age)) begin
          blocked[head] = 1'b1;
        end
      end
      if (sending && (aw_block == block) && overlaps(aw_first, aw_last, first, last) &&
          is_older(event_ages[3*aw_tag+:3], age)) begin
        blocked[head] = 1'b1;
      end
    end
  end

endmodule
