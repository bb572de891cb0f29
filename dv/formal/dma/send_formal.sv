// Unbounded proof of the DMA's write-after-write hold, at eight slots
//
// The slot table, event state and writes past their slot are free inputs,
// under the rules that dwd_dma keeps for them. The rules are checked in
// simulation by the DMA checker's write_start_after_earlier_writes.
module send_formal (
    input logic        clk,
    input logic        push,
    input logic [ 2:0] push_slot,
    input logic [ 1:0] push_tag,
    input logic [ 7:0] slot_used,
    input logic [15:0] slot_tags,
    input logic [31:0] slot_blocks,
    input logic [55:0] slot_firsts,
    input logic [55:0] slot_ends,
    input logic [55:0] slot_lasts,
    input logic [ 7:0] slot_read_done,
    input logic [ 3:0] event_open,
    input logic [ 3:0] event_dropped,
    input logic [ 3:0] event_delivered,
    input logic [11:0] event_ages,
    input logic        sending,
    input logic [ 3:0] aw_block,
    input logic [ 6:0] aw_first,
    input logic [ 6:0] aw_last,
    input logic [ 1:0] aw_tag,
    input logic [ 7:0] writes_used,
    input logic [31:0] writes_blocks,
    input logic [55:0] writes_firsts,
    input logic [55:0] writes_lasts,
    input logic [15:0] writes_tags,
    input logic        sender_ready
);

  localparam integer SLOTS = 8;
  localparam integer BLOCK_W = 4;

  `include "dwd_dma_age.vh"

  // Reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic       head_valid;
  logic       head_go;
  logic [2:0] head_slot;
  logic [1:0] head_tag;

  // Start and discard as dwd_dma forms them
  wire head_discard = head_valid && head_go && event_dropped[head_tag];
  wire head_start = head_valid && head_go && !event_dropped[head_tag] && sender_ready;

  dwd_dma_send #(
      .SLOTS  (SLOTS),
      .SLOT_W (3),
      .BLOCK_W(BLOCK_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (push),
      .push_ready     (),
      .push_slot      (push_slot),
      .push_tag       (push_tag),
      .slot_used      (slot_used),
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
      .head_valid     (head_valid),
      .head_go        (head_go),
      .head_slot      (head_slot),
      .head_tag       (head_tag),
      .head_start     (head_start),
      .head_discard   (head_discard)
  );

  // Inputs of the cycle before
  logic        started = 1'b0;
  logic [ 7:0] past_used;
  logic [15:0] past_tags;
  logic [31:0] past_blocks;
  logic [55:0] past_firsts;
  logic [55:0] past_ends;
  logic [ 3:0] past_open;
  logic [ 3:0] past_delivered;
  logic [11:0] past_ages;
  logic        past_sending;
  logic [ 3:0] past_aw_block;
  logic [ 6:0] past_aw_first;
  logic [ 6:0] past_aw_last;
  logic [ 1:0] past_aw_tag;
  logic [ 7:0] past_writes_used;
  logic [31:0] past_writes_blocks;
  logic [55:0] past_writes_firsts;
  logic [55:0] past_writes_lasts;
  logic [15:0] past_writes_tags;

  always_ff @(posedge clk) begin
    started            <= rst_n;
    past_used          <= slot_used;
    past_tags          <= slot_tags;
    past_blocks        <= slot_blocks;
    past_firsts        <= slot_firsts;
    past_ends          <= slot_ends;
    past_open          <= event_open;
    past_delivered     <= event_delivered;
    past_ages          <= event_ages;
    past_sending       <= sending;
    past_aw_block      <= aw_block;
    past_aw_first      <= aw_first;
    past_aw_last       <= aw_last;
    past_aw_tag        <= aw_tag;
    past_writes_used   <= writes_used;
    past_writes_blocks <= writes_blocks;
    past_writes_firsts <= writes_firsts;
    past_writes_lasts  <= writes_lasts;
    past_writes_tags   <= writes_tags;
  end

  function automatic logic was_staged(input logic [3:0] block, input logic [6:0] first,
                                      input logic [6:0] last, input logic [1:0] tag);
    was_staged = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++)
      if (past_used[slot] && (past_blocks[4*slot+:4] == block) && (past_tags[2*slot+:2] == tag) &&
          (past_firsts[7*slot+:7] <= first) && (last <= past_ends[7*slot+:7]))
        was_staged = 1'b1;
  endfunction

  function automatic logic shares_words(input logic [3:0] block_a, input logic [6:0] first_a,
                                        input logic [6:0] last_a, input logic [3:0] block_b,
                                        input logic [6:0] first_b, input logic [6:0] last_b);
    return (block_a == block_b) && (first_a <= last_b) && (first_b <= last_a);
  endfunction

  // Rules of the environment
  always_comb begin
    if (started) begin
      for (int tag = 0; tag < 4; tag++) begin
        // Open events have distinct ages within four of each other, keep
        // them while open and stay delivered, and a new event is the
        // youngest
        for (int other = 0; other < 4; other++) begin
          if ((other != tag) && event_open[tag] && event_open[other]) begin
            assume (is_older(event_ages[3*tag+:3], event_ages[3*other+:3]) ||
                    is_older(event_ages[3*other+:3], event_ages[3*tag+:3]));
            if (!past_open[tag]) assume (is_older(event_ages[3*other+:3], event_ages[3*tag+:3]));
          end
        end
        if (event_open[tag] && past_open[tag]) begin
          assume (event_ages[3*tag+:3] == past_ages[3*tag+:3]);
          if (past_delivered[tag]) assume (event_delivered[tag]);
        end

        // An event closes with nothing queued, and queues only while open
        if (!event_open[tag]) begin
          assume (!dut.held_valid_reg[tag] && !dut.queue_valid[tag]);
          assume (!(push && (push_tag == tag)));
        end
      end

      // A slot keeps its block, tag and word range while allocated, and an
      // event adds a slot only while open and before it has delivered. An
      // event stays open while it has slots or writes.
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_used[slot]) assume (event_open[slot_tags[2*slot+:2]]);
        if (slot_used[slot] && past_used[slot]) begin
          assume ((slot_blocks[4*slot+:4] == past_blocks[4*slot+:4]) &&
                  (slot_tags[2*slot+:2] == past_tags[2*slot+:2]) &&
                  (slot_firsts[7*slot+:7] == past_firsts[7*slot+:7]) &&
                  (slot_ends[7*slot+:7] == past_ends[7*slot+:7]));
        end
        if (slot_used[slot] && !past_used[slot]) begin
          assume (past_open[slot_tags[2*slot+:2]] && !past_delivered[slot_tags[2*slot+:2]]);
        end
      end

      // A write moves from its slot to the send register and on to the
      // outstanding table, and one of them shows it in every cycle. Its words
      // lie inside its slot's range.
      if (sending && !(past_sending && (aw_block == past_aw_block) && (aw_first == past_aw_first) &&
                       (aw_last == past_aw_last) && (aw_tag == past_aw_tag))) begin
        assume (was_staged(aw_block, aw_first, aw_last, aw_tag));
      end
      if (sending) assume (event_open[aw_tag]);
      for (int entry = 0; entry < 8; entry++) begin
        if (writes_used[entry]) assume (event_open[writes_tags[2*entry+:2]]);
        if (writes_used[entry] && past_writes_used[entry]) begin
          assume ((writes_blocks[4*entry+:4] == past_writes_blocks[4*entry+:4]) &&
                  (writes_firsts[7*entry+:7] == past_writes_firsts[7*entry+:7]) &&
                  (writes_lasts[7*entry+:7] == past_writes_lasts[7*entry+:7]) &&
                  (writes_tags[2*entry+:2] == past_writes_tags[2*entry+:2]));
        end
        if (writes_used[entry] && !past_writes_used[entry]) begin
          assume (past_sending && (writes_blocks[4*entry+:4] == past_aw_block) &&
                  (writes_firsts[7*entry+:7] == past_aw_first) &&
                  (writes_lasts[7*entry+:7] == past_aw_last) && (writes_tags[2*entry+:2] == past_aw_tag));
        end
      end
    end
  end

  // The hold: a burst starts only when every earlier event has delivered
  // and no write of an earlier event to its words is staged, in the send
  // register or outstanding. A staged slot counts up to the end of its range.
  wire [3:0] start_block = dut.held_block_reg[head_tag];
  wire [6:0] start_first = dut.held_first_reg[head_tag];
  wire [6:0] start_last = dut.held_last_reg[head_tag];
  wire [2:0] start_age = event_ages[3*head_tag+:3];
  logic earlier_undelivered;
  logic earlier_staged;
  logic earlier_outstanding;
  logic earlier_sending;

  always_comb begin
    earlier_undelivered = 1'b0;
    earlier_staged      = 1'b0;
    earlier_outstanding = 1'b0;
    for (int other = 0; other < 4; other++)
      if (event_open[other] && !event_delivered[other] && is_older(event_ages[3*other+:3], start_age))
        earlier_undelivered = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++)
      if (slot_used[slot] && is_older(event_ages[3*slot_tags[2*slot+:2]+:3], start_age) &&
          shares_words(slot_blocks[4*slot+:4], slot_firsts[7*slot+:7], slot_ends[7*slot+:7], start_block,
                       start_first, start_last))
        earlier_staged = 1'b1;
    for (int entry = 0; entry < 8; entry++)
      if (writes_used[entry] && is_older(event_ages[3*writes_tags[2*entry+:2]+:3], start_age) &&
          shares_words(writes_blocks[4*entry+:4], writes_firsts[7*entry+:7], writes_lasts[7*entry+:7],
                       start_block, start_first, start_last))
        earlier_outstanding = 1'b1;
    earlier_sending = sending && is_older(event_ages[3*aw_tag+:3], start_age) &&
        shares_words(aw_block, aw_first, aw_last, start_block, start_first, start_last);
  end

  always_comb begin
    if (started && head_start) begin
      earlier_events_delivered : assert (!earlier_undelivered);
      no_earlier_staged_write : assert (!earlier_staged);
      no_earlier_outstanding_write : assert (!earlier_outstanding);
      no_earlier_write_in_send_register : assert (!earlier_sending);
    end
  end

`ifdef COVER
  // A head held by an earlier event's write that then starts, a start beside
  // an earlier event's slot in the same block on other words, and the older
  // of two ready heads taken
  logic held_seen = 1'b0;
  logic beside_staged;

  always_comb begin
    beside_staged = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++)
      if (slot_used[slot] && is_older(event_ages[3*slot_tags[2*slot+:2]+:3], start_age) &&
          (slot_blocks[4*slot+:4] == start_block) &&
          !shares_words(slot_blocks[4*slot+:4], slot_firsts[7*slot+:7], slot_ends[7*slot+:7], start_block,
                        start_first, start_last))
        beside_staged = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (started && dut.held_valid_reg[1] && dut.held_checked_reg[1] && dut.held_blocked_reg[1] &&
        event_open[0] && event_delivered[0])
      held_seen <= 1'b1;
  end

  always_comb begin
    if (started) begin
      cover_start_after_hold : cover (held_seen && head_start && (head_tag == 2'd1));
      cover_discard : cover (head_discard);
      cover_start_beside_staged : cover (head_start && beside_staged);
      cover_older_first : cover (head_start && dut.may_start[0] && dut.may_start[1] && (head_tag == 2'd1));
    end
  end
`endif

endmodule
