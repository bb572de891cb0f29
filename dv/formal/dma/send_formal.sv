// Formal harness of the DMA send queues and their write-after-write hold
module send_formal #(
    parameter integer SLOTS   = 2,
    parameter integer SLOT_W  = 1,
    parameter integer BLOCK_W = 2
) (
    input logic                  clk,
    input logic                  push,
    input logic [    SLOT_W-1:0] push_slot,
    input logic [           1:0] push_tag,
    input logic [   BLOCK_W-1:0] push_block,
    input logic [           6:0] push_first,
    input logic [           6:0] push_last,
    input logic [     SLOTS-1:0] slot_used,
    input logic [   2*SLOTS-1:0] slot_tags,
    input logic [   BLOCK_W*SLOTS-1:0] slot_blocks,
    input logic [   7*SLOTS-1:0] slot_firsts,
    input logic [   7*SLOTS-1:0] slot_ends,
    input logic [   7*SLOTS-1:0] slot_lasts,
    input logic [     SLOTS-1:0] slot_read_done,
    input logic [           3:0] event_open,
    input logic [           3:0] event_dropped,
    input logic [           3:0] event_delivered,
    input logic [          11:0] event_ages,
    input logic                  m_wq_ready,
    input logic                  sender_ready,
    input logic [           7:0] writes_used,
    input logic [ 8*BLOCK_W-1:0] writes_blocks,
    input logic [          55:0] writes_firsts,
    input logic [          55:0] writes_lasts,
    input logic [          15:0] writes_tags
);

  `include "dwd_dma_age.vh"

  // Reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic              head_valid;
  logic              head_go;
  logic [SLOT_W-1:0] head_slot;
  logic [       1:0] head_tag;

  // Send register, start and discard as dwd_dma forms them
  logic               sending = 1'b0;
  logic [BLOCK_W-1:0] aw_block;
  logic [        6:0] aw_first;
  logic [        6:0] aw_last;
  logic [        1:0] aw_tag;

  wire head_discard = head_valid && head_go && event_dropped[head_tag];
  wire head_start = head_valid && head_go && !event_dropped[head_tag] && sender_ready &&
      (!sending || m_wq_ready);
  wire aw_accept = sending && m_wq_ready;

  wire [BLOCK_W-1:0] head_block = slot_blocks[BLOCK_W*head_slot+:BLOCK_W];
  wire [        6:0] head_first = slot_firsts[7*head_slot+:7];
  wire [        6:0] head_last = slot_lasts[7*head_slot+:7];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending <= 1'b0;
    end else if (head_start) begin
      sending <= 1'b1;
    end else if (aw_accept) begin
      sending <= 1'b0;
    end
    if (head_start) begin
      aw_block <= head_block;
      aw_first <= head_first;
      aw_last  <= head_last;
      aw_tag   <= head_tag;
    end
  end

  dwd_dma_send #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .BLOCK_W(BLOCK_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (push),
      .push_ready     (),
      .push_slot      (push_slot),
      .push_tag       (push_tag),
      .push_block     (push_block),
      .push_first     (push_first),
      .push_last      (push_last),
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

  // Slots in a send queue, by the harness's own count
  logic [SLOTS-1:0] queued = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      if (head_start || head_discard) queued[head_slot] <= 1'b0;
      if (push) queued[push_slot] <= 1'b1;
    end
  end

  // Slots that have left their queue and are still allocated
  logic [SLOTS-1:0] sent = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      sent <= sent & slot_used;
      if (head_start || head_discard) sent[head_slot] <= 1'b1;
    end
  end

  // Inputs of the cycle before
  logic                     started = 1'b0;
  logic                     past_push;
  logic [       SLOT_W-1:0] past_push_slot;
  logic [              1:0] past_push_tag;
  logic [      BLOCK_W-1:0] past_push_block;
  logic [              6:0] past_push_first;
  logic [              6:0] past_push_last;
  logic [        SLOTS-1:0] past_used;
  logic [        SLOTS-1:0] past_queued;
  logic [      2*SLOTS-1:0] past_tags;
  logic [BLOCK_W*SLOTS-1:0] past_blocks;
  logic [      7*SLOTS-1:0] past_firsts;
  logic [      7*SLOTS-1:0] past_ends;
  logic [      7*SLOTS-1:0] past_lasts;
  logic [              3:0] past_open;
  logic [              3:0] past_delivered;
  logic [             11:0] past_ages;
  logic                     past_accept;
  logic [      BLOCK_W-1:0] past_aw_block;
  logic [              6:0] past_aw_first;
  logic [              6:0] past_aw_last;
  logic [              1:0] past_aw_tag;
  logic [              7:0] past_writes_used;
  logic [    8*BLOCK_W-1:0] past_writes_blocks;
  logic [             55:0] past_writes_firsts;
  logic [             55:0] past_writes_lasts;
  logic [             15:0] past_writes_tags;

  always_ff @(posedge clk) begin
    started            <= rst_n;
    past_push          <= push;
    past_push_slot     <= push_slot;
    past_push_tag      <= push_tag;
    past_push_block    <= push_block;
    past_push_first    <= push_first;
    past_push_last     <= push_last;
    past_used          <= slot_used;
    past_queued        <= queued;
    past_tags          <= slot_tags;
    past_blocks        <= slot_blocks;
    past_firsts        <= slot_firsts;
    past_ends          <= slot_ends;
    past_lasts         <= slot_lasts;
    past_open          <= event_open;
    past_delivered     <= event_delivered;
    past_ages          <= event_ages;
    past_accept        <= aw_accept;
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

  function automatic logic older(input logic [1:0] tag_a, input logic [1:0] tag_b);
    return is_older(event_ages[3*tag_a+:3], event_ages[3*tag_b+:3]);
  endfunction

  function automatic logic shares_words(input logic [BLOCK_W-1:0] block_a, input logic [6:0] first_a,
                                        input logic [6:0] last_a, input logic [BLOCK_W-1:0] block_b,
                                        input logic [6:0] first_b, input logic [6:0] last_b);
    return (block_a == block_b) && (first_a <= last_b) && (first_b <= last_a);
  endfunction

  // What a burst of these words and this tag must wait for, as the checker
  // states it
  function automatic logic write_waits(input logic [BLOCK_W-1:0] block, input logic [6:0] first,
                                       input logic [6:0] last, input logic [1:0] tag);
    write_waits = 1'b0;
    for (int other = 0; other < 4; other++)
      if (event_open[other] && !event_delivered[other] && older(other[1:0], tag)) write_waits = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++)
      if (slot_used[slot] && older(slot_tags[2*slot+:2], tag) &&
          shares_words(slot_blocks[BLOCK_W*slot+:BLOCK_W], slot_firsts[7*slot+:7], slot_ends[7*slot+:7],
                       block, first, last))
        write_waits = 1'b1;
    for (int entry = 0; entry < 8; entry++)
      if (writes_used[entry] && older(writes_tags[2*entry+:2], tag) &&
          shares_words(writes_blocks[BLOCK_W*entry+:BLOCK_W], writes_firsts[7*entry+:7],
                       writes_lasts[7*entry+:7], block, first, last))
        write_waits = 1'b1;
    if (sending && older(aw_tag, tag) && shares_words(aw_block, aw_first, aw_last, block, first, last))
      write_waits = 1'b1;
  endfunction

  function automatic logic slot_waits(input int slot);
    return write_waits(slot_blocks[BLOCK_W*slot+:BLOCK_W], slot_firsts[7*slot+:7], slot_lasts[7*slot+:7],
                       slot_tags[2*slot+:2]);
  endfunction

  wire [7:0] writes_new = writes_used & ~past_writes_used;

  // Rules of the environment. The cycle after reset starts empty, so the
  // rules on the cycle before hold from then on.
  always_comb begin
    if (rst_n && !started) begin
      assume ((event_open == 4'd0) && (slot_used == '0) && (writes_used == 8'd0) && !push);
    end
    if (rst_n) begin
      // Open events have distinct ages, keep them and stay delivered while
      // open, and a newly accepted event is the youngest
      for (int tag = 0; tag < 4; tag++) begin
        for (int other = 0; other < 4; other++) begin
          if ((other != tag) && event_open[tag] && event_open[other]) begin
            assume (older(tag[1:0], other[1:0]) || older(other[1:0], tag[1:0]));
            if (!past_open[tag]) assume (older(other[1:0], tag[1:0]));
          end
        end
        if (event_open[tag] && past_open[tag]) begin
          assume (event_ages[3*tag+:3] == past_ages[3*tag+:3]);
          if (past_delivered[tag]) assume (event_delivered[tag]);
        end
      end

      // A slot belongs to an open event and keeps its tag, block and range
      // while allocated. It is allocated only for an open event that has not
      // delivered, and its words lie inside its range.
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_used[slot]) begin
          assume (event_open[slot_tags[2*slot+:2]]);
          assume ((slot_firsts[7*slot+:7] <= slot_lasts[7*slot+:7]) &&
                  (slot_lasts[7*slot+:7] <= slot_ends[7*slot+:7]));
          if (past_used[slot]) begin
            assume ((slot_tags[2*slot+:2] == past_tags[2*slot+:2]) &&
                    (slot_blocks[BLOCK_W*slot+:BLOCK_W] == past_blocks[BLOCK_W*slot+:BLOCK_W]) &&
                    (slot_firsts[7*slot+:7] == past_firsts[7*slot+:7]) &&
                    (slot_ends[7*slot+:7] == past_ends[7*slot+:7]));
          end else begin
            assume (past_open[slot_tags[2*slot+:2]] && !past_delivered[slot_tags[2*slot+:2]]);
          end
        end
      end

      // A complete slot is queued once per allocation, by an open event, and
      // stays allocated and unchanged while queued
      if (push) assume (!queued[push_slot] && !sent[push_slot] && event_open[push_tag]);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (queued[slot]) assume (slot_used[slot]);
        if (queued[slot] && past_queued[slot]) assume (slot_lasts[7*slot+:7] == past_lasts[7*slot+:7]);
      end
      if (past_push) begin
        assume (slot_used[past_push_slot] && (slot_tags[2*past_push_slot+:2] == past_push_tag) &&
                (slot_blocks[BLOCK_W*past_push_slot+:BLOCK_W] == past_push_block) &&
                (slot_firsts[7*past_push_slot+:7] == past_push_first) &&
                (slot_lasts[7*past_push_slot+:7] == past_push_last));
      end

      // A write in the send register or outstanding belongs to an open
      // event. An outstanding write keeps its entry and came from the send
      // register, one new entry at most per cycle.
      if (sending) assume (event_open[aw_tag]);
      assume ((writes_new & (writes_new - 8'd1)) == 8'd0);
      for (int entry = 0; entry < 8; entry++) begin
        if (writes_used[entry]) begin
          assume (event_open[writes_tags[2*entry+:2]]);
          if (past_writes_used[entry]) begin
            assume ((writes_blocks[BLOCK_W*entry+:BLOCK_W] == past_writes_blocks[BLOCK_W*entry+:BLOCK_W]) &&
                    (writes_firsts[7*entry+:7] == past_writes_firsts[7*entry+:7]) &&
                    (writes_lasts[7*entry+:7] == past_writes_lasts[7*entry+:7]) &&
                    (writes_tags[2*entry+:2] == past_writes_tags[2*entry+:2]));
          end else begin
            assume (past_accept && (writes_blocks[BLOCK_W*entry+:BLOCK_W] == past_aw_block) &&
                    (writes_firsts[7*entry+:7] == past_aw_first) &&
                    (writes_lasts[7*entry+:7] == past_aw_last) && (writes_tags[2*entry+:2] == past_aw_tag));
          end
        end
      end
    end
  end

  // The hold, at the start and while the address waits on the bus
  always_comb begin
    if (rst_n && head_start) begin
      burst_after_earlier_writes : assert (!write_waits(head_block, head_first, head_last, head_tag));
    end
    if (rst_n && sending) begin
      issue_after_earlier_writes : assert (!write_waits(aw_block, aw_first, aw_last, aw_tag));
    end
  end

`ifdef INDUCTION
  // Queue invariants. Each entry names a queued slot of its own event, no
  // slot is named twice, and an entry marked clear, or a head whose hazard
  // was registered clear, has nothing to wait for.
  localparam integer PTR_W = SLOT_W;

  logic [SLOT_W:0] entry_data[0:3][0:SLOTS-1];
  logic            entry_valid[0:3][0:SLOTS-1];

  always_comb begin
    for (int queue = 0; queue < 4; queue++) begin
      for (int position = 0; position < SLOTS; position++) begin
        entry_valid[queue][position] = 1'b0;
        entry_data[queue][position] = '0;
      end
    end
    for (int position = 0; position < SLOTS; position++) begin
      entry_valid[0][position] = position < dut.g_queue[0].u_queue.level_reg;
      entry_valid[1][position] = position < dut.g_queue[1].u_queue.level_reg;
      entry_valid[2][position] = position < dut.g_queue[2].u_queue.level_reg;
      entry_valid[3][position] = position < dut.g_queue[3].u_queue.level_reg;
      entry_data[0][position] = dut.g_queue[0].u_queue.storage[PTR_W'(dut.g_queue[0].u_queue.read_ptr_reg + position)];
      entry_data[1][position] = dut.g_queue[1].u_queue.storage[PTR_W'(dut.g_queue[1].u_queue.read_ptr_reg + position)];
      entry_data[2][position] = dut.g_queue[2].u_queue.storage[PTR_W'(dut.g_queue[2].u_queue.read_ptr_reg + position)];
      entry_data[3][position] = dut.g_queue[3].u_queue.storage[PTR_W'(dut.g_queue[3].u_queue.read_ptr_reg + position)];
    end
  end

  logic [SLOTS-1:0] slot_free;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) slot_free[slot] = !slot_waits(slot);
  end

  for (genvar queue = 0; queue < 4; queue++) begin : g_queue
    wire [PTR_W-1:0] read_ptr = dut.g_queue[queue].u_queue.read_ptr_reg;
    wire [PTR_W-1:0] write_ptr = dut.g_queue[queue].u_queue.write_ptr_reg;
    wire [6:0] level = dut.g_queue[queue].u_queue.level_reg;

    always_comb begin
      if (rst_n) begin
        pointers : assert ((level <= SLOTS) && (write_ptr == PTR_W'(read_ptr + level)));
        if (dut.recheck_valid_reg[queue] && !dut.recheck_blocked_reg[queue])
          recheck_clear : assert (entry_valid[queue][0] && slot_free[entry_data[queue][0][SLOT_W-1:0]]);
      end
    end

    for (genvar position = 0; position < SLOTS; position++) begin : g_position
      wire [SLOT_W-1:0] slot = entry_data[queue][position][SLOT_W-1:0];
      logic named_twice;

      always_comb begin
        named_twice = 1'b0;
        for (int other_queue = 0; other_queue < 4; other_queue++)
          for (int other_position = 0; other_position < SLOTS; other_position++)
            if (entry_valid[other_queue][other_position] && ((other_queue != queue) || (other_position != position)) &&
                (entry_data[other_queue][other_position][SLOT_W-1:0] == slot))
              named_twice = 1'b1;
      end

      always_comb begin
        if (rst_n && entry_valid[queue][position]) begin
          entry_queued : assert (queued[slot] && (slot_tags[2*slot+:2] == queue));
          entry_distinct : assert (!named_twice);
          if (entry_data[queue][position][SLOT_W]) entry_clear : assert (slot_free[slot]);
        end
      end
    end
  end
`endif

`ifdef COVER
  // Slot 1 of event 1 held behind slot 0 of the older event 0 on shared
  // words, slot 0 sent and answered, and slot 1 started after it
  logic [2:0] phase = 3'd0;
  logic [2:0] answer_entry;

  wire held = queued[1] && (slot_tags[3:2] == 2'd1) && slot_used[0] && (slot_tags[1:0] == 2'd0) &&
      older(2'd0, 2'd1) && shares_words(slot_blocks[0+:BLOCK_W], slot_firsts[6:0], slot_ends[6:0],
                                        slot_blocks[BLOCK_W+:BLOCK_W], slot_firsts[13:7], slot_lasts[13:7]);

  // The later slot stays queued throughout, and the answer is that of the
  // earlier burst on the shared words
  wire waiting = queued[1] && (slot_tags[3:2] == 2'd1);

  always_ff @(posedge clk) begin
    if (!rst_n || ((phase != 3'd0) && !waiting)) begin
      phase <= 3'd0;
    end else begin
      case (phase)
        3'd0: if (held) phase <= 3'd1;
        3'd1: if (head_start && (head_tag == 2'd0) && (head_slot == 1'b0)) phase <= 3'd2;
        3'd2: if (aw_accept) phase <= 3'd3;
        3'd3: begin
          phase <= 3'd0;
          for (int entry = 0; entry < 8; entry++) begin
            if (writes_used[entry] && !past_writes_used[entry] && (writes_tags[2*entry+:2] == 2'd0) &&
                shares_words(writes_blocks[BLOCK_W*entry+:BLOCK_W], writes_firsts[7*entry+:7],
                             writes_lasts[7*entry+:7], slot_blocks[BLOCK_W+:BLOCK_W], slot_firsts[13:7],
                             slot_lasts[13:7])) begin
              phase        <= 3'd4;
              answer_entry <= 3'(entry);
            end
          end
        end
        3'd4: if (!writes_used[answer_entry]) phase <= 3'd5;
        default: ;
      endcase
    end
  end

  always_comb begin
    if (rst_n) begin
      cover_held : cover (phase == 3'd1);
      cover_answered : cover (phase == 3'd5);
      cover_start_after_hold : cover ((phase == 3'd5) && head_start && (head_tag == 2'd1) && (head_slot == 1'b1));
    end
  end
`endif

endmodule
