// Output DMA handshakes, bursts and completions, bound into every dwd_dma
`include "dwd_defs.vh"

module dwd_dma_checker #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                   UNITS-1:0] s_ot_valid,
    input logic [                   UNITS-1:0] s_ot_ready,
    input logic [                 2*UNITS-1:0] s_ot_tag,
    input logic [`DWD_BEAM_W(UNITS)*UNITS-1:0] s_ot_beam,
    input logic [                14*UNITS-1:0] s_ot_sample,
    input logic [                   UNITS-1:0] s_ot_line_last,
    input logic [                64*UNITS-1:0] s_ot_data,
    input logic                                drop_valid,
    input logic [                         1:0] drop_tag,
    input logic                                evt_accept,
    input logic [                         1:0] evt_accept_tag,
    input logic                                m_wq_valid,
    input logic                                m_wq_ready,
    input logic [                        39:0] m_wq_addr,
    input logic [                         7:0] m_wq_len,
    input logic                                m_wd_valid,
    input logic                                m_wd_ready,
    input logic [                       127:0] m_wd_data,
    input logic [                        15:0] m_wd_strb,
    input logic                                m_wd_last,
    input logic                                m_wb_valid,
    input logic                                m_rq_valid,
    input logic                                m_rq_ready,
    input logic [                        39:0] m_rq_addr,
    input logic [                         7:0] m_rq_len,
    input logic                                lines_done,
    input logic [                         1:0] lines_done_tag,
    input logic                                read_blocked,
    input logic                                read_head_queued,
    input logic [                         7:0] bank_new_refused,
    input logic [                         7:0] bank_old_refused,
    input logic [                         7:0] bank_read_refused,
    input logic [                         7:0] bank_return_refused,
    input logic                                take,
    input logic                                take_lower,
    input logic                                take_upper,
    input logic                                word_valid,
    input logic                                word_lower,
    input logic                                word_upper,
    input logic                                word_accumulate,
    input logic [                       255:0] word_new,
    input logic [                       255:0] word_old,
    input logic                                word_advance,
    input logic                                split_valid,
    input logic                                split_lower,
    input logic                                split_upper,
    input logic                                split_last,
    input logic [                        15:0] split_strb,
    input logic [                       255:0] split_data,
    input logic                                beat_push,
    input logic                                beat_room,
    input logic                                write_start,
    input logic [                        28:0] write_block,
    input logic [                         6:0] write_first,
    input logic [                         6:0] write_last,
    input logic [                         1:0] write_tag,
    input logic [                        28:0] aw_block,
    input logic [                         6:0] aw_first,
    input logic [                         6:0] aw_last,
    input logic [                         1:0] aw_tag,
    input logic [                        63:0] slot_used,
    input logic [                       127:0] slot_tags,
    input logic [                    29*64-1:0] slot_blocks,
    input logic [                     7*64-1:0] slot_firsts,
    input logic [                     7*64-1:0] slot_ends,
    input logic [                         7:0] writes_used,
    input logic [                       231:0] writes_blocks,
    input logic [                        55:0] writes_firsts,
    input logic [                        55:0] writes_lasts,
    input logic [                        15:0] writes_tags,
    input logic [                         3:0] event_live,
    input logic [                         3:0] event_delivered,
    input logic [                        11:0] event_ages,
    input logic                                slot_allocate,
    input logic [                         1:0] allocate_tag,
    input logic                                start_slot_used,
    input logic [                         3:0] event_queued,
    input logic [                     7*64-1:0] slot_lasts,
    input logic                                send_push,
    input logic                                send_push_ready,
    input logic [                         1:0] send_push_tag,
    input logic [                         5:0] send_push_slot,
    input logic [                        28:0] send_push_block,
    input logic [                         6:0] send_push_first,
    input logic [                         6:0] send_push_last,
    input logic [                        63:0] slot_complete,
    input logic                                send_push_clear,
    input logic [                         3:0] send_pops,
    input logic [                         3:0] recheck_valid,
    input logic [                         3:0] recheck_blocked
);

  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  // sample streams from the IQ demodulators
  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      // A beat of a tag dropped in this cycle may fall without a transfer
      wire ot_dropped = drop_valid && (drop_tag == s_ot_tag[2*unit+:2]);

      ot_holds :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
          s_ot_valid[unit] && !s_ot_ready[unit] && !ot_dropped |=> s_ot_valid[unit] && $stable(
          {
            s_ot_tag[2*unit+:2],
            s_ot_beam[BEAM_W*unit+:BEAM_W],
            s_ot_sample[14*unit+:14],
            s_ot_line_last[unit],
            s_ot_data[64*unit+:64]
          }
      ))
      else $error("unit %0d sample stream changed before it was taken", unit);
    end
  endgenerate

  // client requests hold until accepted
  wq_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_wq_valid && !m_wq_ready |=> m_wq_valid && $stable(
      {m_wq_addr, m_wq_len}
  ))
  else $error("write request changed before it was accepted");

  wd_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_wd_valid && !m_wd_ready |=> m_wd_valid && $stable(
      {m_wd_data, m_wd_strb, m_wd_last}
  ))
  else $error("write data changed before it was accepted");

  rq_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_rq_valid && !m_rq_ready |=> m_rq_valid && $stable(
      {m_rq_addr, m_rq_len}
  ))
  else $error("read request changed before it was accepted");

  // The read request leaves on a hazard registered a cycle earlier, so the
  // hazard of the same cycle must be clear too
  rq_without_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) m_rq_valid |-> !read_blocked)
  else $error("read request at %h while an older event still holds its block", m_rq_addr);

  // A read goes out only for a slot that is allocated and waits for it, so
  // no stale queue entry reads a slot that was freed and allocated again
  rq_for_queued_slot :
  assert property (@(posedge clk) disable iff (!rst_n) m_rq_valid |-> read_head_queued)
  else $error("read request at %h for a slot that does not wait for a read", m_rq_addr);

  // The read data channel is never stalled, so a read-back word must always
  // find room in its bank's queue. Send reads are counted against the
  // return queues and must never find their read queue full.
  new_word_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bank_new_refused == 8'd0)
  else $error("new word refused by bank queue %b", bank_new_refused);

  old_word_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bank_old_refused == 8'd0)
  else $error("read-back word refused by bank queue %b", bank_old_refused);

  send_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read_refused == 8'd0)
  else $error("send read refused by bank queue %b", bank_read_refused);

  read_word_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bank_return_refused == 8'd0)
  else $error("read word refused by bank return queue %b", bank_return_refused);

  // burst shape: at most 128 beats, inside one 2 KiB slot, so never across 4 KiB
  wq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wq_valid |-> (m_wq_addr[3:0] == 4'd0) && (m_wq_len <= 8'd127) &&
      ({1'b0, m_wq_addr[11:4]} + {1'b0, m_wq_len} < 9'd256) &&
      ({1'b0, m_wq_addr[10:4]} + {1'b0, m_wq_len} < 9'd128))
  else $error("write burst at %h, length %0d, crosses a boundary", m_wq_addr, m_wq_len);

  rq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rq_valid |-> (m_rq_addr[3:0] == 4'd0) && (m_rq_len <= 8'd127) &&
      ({1'b0, m_rq_addr[11:4]} + {1'b0, m_rq_len} < 9'd256) &&
      ({1'b0, m_rq_addr[10:4]} + {1'b0, m_rq_len} < 9'd128))
  else $error("read burst at %h, length %0d, crosses a boundary", m_rq_addr, m_rq_len);

  // sender word and split registers
  function automatic logic [255:0] saturated_sum(input logic [255:0] a, input logic [255:0] b);
    longint sum;
    for (int lane = 0; lane < 8; lane++) begin
      sum = longint'(signed'(a[32*lane+:32])) + longint'(signed'(b[32*lane+:32]));
      if (sum > 64'sd2147483647) sum = 64'sd2147483647;
      if (sum < -64'sd2147483648) sum = -64'sd2147483648;
      saturated_sum[32*lane+:32] = sum[31:0];
    end
  endfunction

  // Lanes with unknown inputs hold bytes outside the burst, such as the
  // residue below a segment that starts in an upper half, and are not compared
  function automatic logic [255:0] known_lanes(input logic [255:0] a, input logic [255:0] b,
                                               input logic accumulate);
    for (int lane = 0; lane < 8; lane++) begin
      known_lanes[32*lane+:32] = {
          32{!$isunknown(a[32*lane+:32]) && !(accumulate && $isunknown(b[32*lane+:32]))}};
    end
  endfunction

  logic [255:0] split_expected;
  logic [255:0] split_known;
  int beats_owed;
  int beats_held;

  always @(posedge clk) begin
    if (word_advance) begin
      split_expected <= word_accumulate ? saturated_sum(word_new, word_old) : word_new;
      split_known    <= known_lanes(word_new, word_old, word_accumulate);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_owed <= 0;
    end else begin
      beats_owed <= beats_owed + (take ? int'(take_lower) + int'(take_upper) : 0) - int'(beat_push);
    end
  end

  assign beats_held = (word_valid ? int'(word_lower) + int'(word_upper) : 0) +
      (split_valid ? int'(split_lower) + int'(split_upper) : 0);

  word_held_while_split_stalls :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      word_valid && split_valid && !beat_room |=> word_valid && $stable(
      {word_new, word_old, word_lower, word_upper, word_accumulate}
  ))
  else $error("sender word changed while the beat split was stalled");

  split_held_while_beats_full :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      split_valid && !beat_room |=> split_valid && $stable(
      {split_data, split_lower, split_upper, split_last, split_strb}
  ))
  else $error("beat split changed while the beat FIFO was full");

  split_holds_word_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_valid |-> ((split_data ^ split_expected) & split_known) == '0)
  else $error("split word %h, expected %h", $sampled(split_data), $sampled(split_expected));

  no_beat_lost :
  assert property (@(posedge clk) disable iff (!rst_n) beats_owed == beats_held)
  else $error("%0d beats owed by taken words, %0d held", beats_owed, beats_held);

  // accepted bursts, their data beats and responses
  int writes_outstanding;
  int data_beat;
  logic [7:0] data_lengths[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_outstanding <= 0;
      data_beat <= 0;
      data_lengths.delete();
    end else begin
      writes_outstanding <= writes_outstanding + int'(m_wq_valid && m_wq_ready) - int'(m_wb_valid);
      if (m_wq_valid && m_wq_ready) data_lengths.push_back(m_wq_len);
      if (m_wd_valid && m_wd_ready) begin
        if (m_wd_last) begin
          data_beat <= 0;
          void'(data_lengths.pop_front());
        end else begin
          data_beat <= data_beat + 1;
        end
      end
    end
  end

  writes_at_most_8 :
  assert property (@(posedge clk) disable iff (!rst_n) writes_outstanding <= 8)
  else $error("%0d writes outstanding", writes_outstanding);

  response_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_wb_valid |-> writes_outstanding > 0)
  else $error("write response with no write outstanding");

  wd_after_its_wq :
  assert property (@(posedge clk) disable iff (!rst_n) m_wd_valid |-> data_lengths.size() > 0)
  else $error("write data ahead of its address");

  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wd_valid && (data_lengths.size() > 0) |->
      m_wd_last == (data_beat == int'(data_lengths[0])))
  else $error("last flag on beat %0d of a burst", data_beat);

  // write after write: a burst starts, and its address goes out, only when
  // every earlier event has delivered and no write of an earlier event to
  // its words is staged or outstanding. A staged slot counts up to the end of
  // its line in the block, which it may still reach.
  localparam integer SLOTS = (LANES == 16) ? 64 : 32;

  function automatic logic earlier(input logic [1:0] tag_a, input logic [1:0] tag_b);
    logic [2:0] distance;
    distance = event_ages[3*tag_b+:3] - event_ages[3*tag_a+:3];
    return (distance != 3'd0) && !distance[2];
  endfunction

  function automatic logic shares_words(input logic [28:0] block_a, input logic [6:0] first_a,
                                        input logic [6:0] last_a, input logic [28:0] block_b,
                                        input logic [6:0] first_b, input logic [6:0] last_b);
    return (block_a == block_b) && (first_a <= last_b) && (first_b <= last_a);
  endfunction

  function automatic logic write_waits(input logic [28:0] block, input logic [6:0] first,
                                       input logic [6:0] last, input logic [1:0] tag);
    write_waits = 1'b0;
    for (int other = 0; other < 4; other++)
      if (event_live[other] && !event_delivered[other] && earlier(other[1:0], tag)) write_waits = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++)
      if (slot_used[slot] && earlier(slot_tags[2*slot+:2], tag) &&
          shares_words(slot_blocks[29*slot+:29], slot_firsts[7*slot+:7], slot_ends[7*slot+:7], block,
                       first, last))
        write_waits = 1'b1;
    for (int entry = 0; entry < 8; entry++)
      if (writes_used[entry] && earlier(writes_tags[2*entry+:2], tag) &&
          shares_words(writes_blocks[29*entry+:29], writes_firsts[7*entry+:7], writes_lasts[7*entry+:7],
                       block, first, last))
        write_waits = 1'b1;
  endfunction

  write_start_after_earlier_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_start |-> !write_waits(write_block, write_first, write_last, write_tag) &&
      !(m_wq_valid && earlier(aw_tag, write_tag) &&
        shares_words(aw_block, aw_first, aw_last, write_block, write_first, write_last)))
  else $error("burst of block %h started while an earlier event still writes its words", write_block);

  write_issue_after_earlier_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wq_valid |-> !write_waits(aw_block, aw_first, aw_last, aw_tag))
  else $error("burst at %h issued while an earlier event still writes its words", m_wq_addr);

  // The rules of the slot table, send register and queues that the hold relies on
  slot_for_undelivered_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_allocate |-> event_live[allocate_tag] && !event_delivered[allocate_tag])
  else $error("slot allocated for tag %0d, which is closed or delivered", allocate_tag);

  start_from_staged_slot :
  assert property (@(posedge clk) disable iff (!rst_n) write_start |-> start_slot_used)
  else $error("burst started from a slot that is not allocated");

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slots_of_open_events :
        assert (!slot_used[slot] || event_live[slot_tags[2*slot+:2]])
        else $error("slot %0d allocated for closed tag %0d", slot, slot_tags[2*slot+:2]);
      end
      for (int entry = 0; entry < 8; entry++) begin
        writes_of_open_events :
        assert (!writes_used[entry] || event_live[writes_tags[2*entry+:2]])
        else $error("outstanding write of closed tag %0d", writes_tags[2*entry+:2]);
      end
    end
  end

  send_register_of_open_event :
  assert property (@(posedge clk) disable iff (!rst_n) m_wq_valid |-> event_live[aw_tag])
  else $error("write request of closed tag %0d", aw_tag);

  delivered_stays :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      (event_live & $past(event_live) & $past(event_delivered) & ~event_delivered) == 4'd0)
  else $error("an open event's delivery fell, %b", event_delivered);

  queues_of_open_events :
  assert property (@(posedge clk) disable iff (!rst_n) (event_queued & ~event_live) == 4'd0)
  else $error("send queue of a closed tag holds a slot, %b", event_queued);

  // A slot's words run from its first to its last, inside its range
  logic slot_range_disordered;

  always_comb begin
    slot_range_disordered = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++)
      if (slot_used[slot] && ((slot_firsts[7*slot+:7] > slot_lasts[7*slot+:7]) ||
                              (slot_lasts[7*slot+:7] > slot_ends[7*slot+:7])))
        slot_range_disordered = 1'b1;
  end

  slot_range_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_range_disordered)
  else $error("a slot's last word lies outside its range");

  // Send queue entries, as {clear, slot}. An entry queued clear of hazards,
  // and a head whose registered hazard is clear, must have nothing to wait
  // for, which is what lets a burst start on a hazard a cycle old.
  logic [6:0] send_entries[4][$];

  // Slots that left their queue, to a burst or a discard, and are still
  // allocated. They are marked here, before the pop, because another block
  // would race the pop for the queue's front.
  logic [63:0] slot_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < 4; queue++) send_entries[queue].delete();
      slot_sent <= '0;
    end else begin
      slot_sent <= slot_sent & slot_used;
      for (int queue = 0; queue < 4; queue++) begin
        if (send_pops[queue] && (send_entries[queue].size() > 0)) begin
          slot_sent[send_entries[queue][0][5:0]] <= 1'b1;
          void'(send_entries[queue].pop_front());
        end
        if (send_push && (send_push_tag == 2'(queue))) send_entries[queue].push_back({send_push_clear, send_push_slot});
      end
    end
  end

  logic [63:0] slot_queued;

  always_comb begin
    slot_queued = '0;
    for (int queue = 0; queue < 4; queue++)
      for (int position = 0; position < send_entries[queue].size(); position++)
        slot_queued[send_entries[queue][position][5:0]] = 1'b1;
  end

  function automatic logic slot_waits(input int slot);
    logic [28:0] block;
    logic [ 6:0] first;
    logic [ 6:0] last;
    logic [ 1:0] tag;
    block = slot_blocks[29*slot+:29];
    first = slot_firsts[7*slot+:7];
    last  = slot_lasts[7*slot+:7];
    tag   = slot_tags[2*slot+:2];
    return write_waits(block, first, last, tag) ||
        (m_wq_valid && earlier(aw_tag, tag) && shares_words(aw_block, aw_first, aw_last, block, first, last));
  endfunction

  logic clear_entry_waits;
  logic clear_head_waits;

  always_comb begin
    clear_entry_waits = 1'b0;
    clear_head_waits  = 1'b0;
    for (int queue = 0; queue < 4; queue++) begin
      for (int position = 0; position < send_entries[queue].size(); position++)
        if (send_entries[queue][position][6] && slot_waits(int'(send_entries[queue][position][5:0])))
          clear_entry_waits = 1'b1;
      if (recheck_valid[queue] && !recheck_blocked[queue] &&
          ((send_entries[queue].size() == 0) || slot_waits(int'(send_entries[queue][0][5:0]))))
        clear_head_waits = 1'b1;
    end
  end

  send_entry_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_entry_waits)
  else $error("a send queue entry marked clear has an earlier write to wait for");

  recheck_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_head_waits)
  else $error("a send queue head whose hazard was registered clear has an earlier write to wait for");

  // Pushes from the register after stage B, as the proof of the send queues
  // assumes them. The slot table already holds the slot's last word when its
  // push leaves the register, and still holds it a cycle later.
  no_push_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) reset_last |-> !send_push)
  else $error("slot %0d queued in the first cycle after a reset", $sampled(send_push_slot));

  push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) send_push |-> send_push_ready)
  else $error("slot %0d of tag %0d refused by the send queues", $sampled(send_push_slot), $sampled(send_push_tag));

  push_slot_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) send_push |-> slot_used[send_push_slot])
  else $error("slot %0d queued while it is free", $sampled(send_push_slot));

  push_slot_complete :
  assert property (@(posedge clk) disable iff (!rst_n) send_push |-> slot_complete[send_push_slot])
  else $error("slot %0d queued before its last word was staged", $sampled(send_push_slot));

  push_of_open_event :
  assert property (@(posedge clk) disable iff (!rst_n) send_push |-> event_live[send_push_tag])
  else $error("slot %0d queued for closed tag %0d", $sampled(send_push_slot), $sampled(send_push_tag));

  push_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) send_push |-> !slot_queued[send_push_slot])
  else $error("slot %0d queued while it still waits in a send queue", $sampled(send_push_slot));

  push_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) send_push |-> !slot_sent[send_push_slot])
  else $error("slot %0d queued again after it left its send queue", $sampled(send_push_slot));

  push_matches_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_push |-> (slot_tags[2*send_push_slot+:2] == send_push_tag) &&
      (slot_blocks[29*send_push_slot+:29] == send_push_block) &&
      (slot_firsts[7*send_push_slot+:7] == send_push_first) &&
      (slot_lasts[7*send_push_slot+:7] == send_push_last))
  else
    $error(
        "slot %0d queued as tag %0d, block %h, words %0d to %0d, table holds tag %0d, block %h, words %0d to %0d",
        $sampled(send_push_slot),
        $sampled(send_push_tag),
        $sampled(send_push_block),
        $sampled(send_push_first),
        $sampled(send_push_last),
        $sampled(slot_tags[2*send_push_slot+:2]),
        $sampled(slot_blocks[29*send_push_slot+:29]),
        $sampled(slot_firsts[7*send_push_slot+:7]),
        $sampled(slot_lasts[7*send_push_slot+:7])
    );

  pushed_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      send_push |=> slot_used[$past(send_push_slot)] &&
      (slot_tags[2*$past(send_push_slot)+:2] == $past(send_push_tag)) &&
      (slot_blocks[29*$past(send_push_slot)+:29] == $past(send_push_block)) &&
      (slot_firsts[7*$past(send_push_slot)+:7] == $past(send_push_first)) &&
      (slot_lasts[7*$past(send_push_slot)+:7] == $past(send_push_last)))
  else $error("slot %0d changed or freed in the cycle after its push", $past(send_push_slot));

  // A queued slot stays allocated and keeps its last word
  function automatic logic [63:0] lasts_moved(input logic [7*64-1:0] lasts, input logic [7*64-1:0] previous);
    for (int slot = 0; slot < 64; slot++) lasts_moved[slot] = lasts[7*slot+:7] != previous[7*slot+:7];
  endfunction

  queued_slot_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_queued & ~slot_used) == '0)
  else $error("freed slots %h still wait in a send queue", $sampled(slot_queued & ~slot_used));

  queued_slot_last_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      (slot_queued & $past(slot_queued) & lasts_moved(slot_lasts, $past(slot_lasts))) == '0)
  else
    $error(
        "queued slots %h took another last word",
        $sampled(slot_queued) & $past(slot_queued) & lasts_moved($sampled(slot_lasts), $past(slot_lasts))
    );

  // one completion per accepted event
  logic [3:0] event_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_open <= 4'd0;
    end else begin
      if (lines_done) event_open[lines_done_tag] <= 1'b0;
      if (evt_accept) event_open[evt_accept_tag] <= 1'b1;
    end
  end

  done_once_per_event :
  assert property (@(posedge clk) disable iff (!rst_n) lines_done |-> event_open[lines_done_tag])
  else $error("lines_done for tag %0d without an accepted event", lines_done_tag);

  accept_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) evt_accept |-> !event_open[evt_accept_tag])
  else $error("tag %0d accepted again before its lines_done", evt_accept_tag);

endmodule

bind dwd_dma dwd_dma_checker #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_dma_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_ot_valid(s_ot_valid),
    .s_ot_ready(s_ot_ready),
    .s_ot_tag(s_ot_tag),
    .s_ot_beam(s_ot_beam),
    .s_ot_sample(s_ot_sample),
    .s_ot_line_last(s_ot_line_last),
    .s_ot_data(s_ot_data),
    .drop_valid(drop_valid),
    .drop_tag(drop_tag),
    .evt_accept(evt_accept),
    .evt_accept_tag(evt_accept_tag),
    .m_wq_valid(m_wq_valid),
    .m_wq_ready(m_wq_ready),
    .m_wq_addr(m_wq_addr),
    .m_wq_len(m_wq_len),
    .m_wd_valid(m_wd_valid),
    .m_wd_ready(m_wd_ready),
    .m_wd_data(m_wd_data),
    .m_wd_strb(m_wd_strb),
    .m_wd_last(m_wd_last),
    .m_wb_valid(m_wb_valid),
    .m_rq_valid(m_rq_valid),
    .m_rq_ready(m_rq_ready),
    .m_rq_addr(m_rq_addr),
    .m_rq_len(m_rq_len),
    .lines_done(lines_done),
    .lines_done_tag(lines_done_tag),
    .read_blocked(u_order.read_blocked),
    .read_head_queued(slot_used_reg[read_head] && (slot_read_reg[read_head] == 2'd1)),
    .bank_new_refused({
      u_stage.g_bank[7].u_bank.u_new_queue.s_valid && !u_stage.g_bank[7].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[6].u_bank.u_new_queue.s_valid && !u_stage.g_bank[6].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[5].u_bank.u_new_queue.s_valid && !u_stage.g_bank[5].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[4].u_bank.u_new_queue.s_valid && !u_stage.g_bank[4].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[3].u_bank.u_new_queue.s_valid && !u_stage.g_bank[3].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[2].u_bank.u_new_queue.s_valid && !u_stage.g_bank[2].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[1].u_bank.u_new_queue.s_valid && !u_stage.g_bank[1].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[0].u_bank.u_new_queue.s_valid && !u_stage.g_bank[0].u_bank.u_new_queue.s_ready
    }),
    .bank_old_refused({
      u_stage.g_bank[7].u_bank.u_old_queue.s_valid && !u_stage.g_bank[7].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[6].u_bank.u_old_queue.s_valid && !u_stage.g_bank[6].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[5].u_bank.u_old_queue.s_valid && !u_stage.g_bank[5].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[4].u_bank.u_old_queue.s_valid && !u_stage.g_bank[4].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[3].u_bank.u_old_queue.s_valid && !u_stage.g_bank[3].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[2].u_bank.u_old_queue.s_valid && !u_stage.g_bank[2].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[1].u_bank.u_old_queue.s_valid && !u_stage.g_bank[1].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[0].u_bank.u_old_queue.s_valid && !u_stage.g_bank[0].u_bank.u_old_queue.s_ready
    }),
    .bank_read_refused({
      u_stage.g_bank[7].u_bank.u_read_queue.s_valid && !u_stage.g_bank[7].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[6].u_bank.u_read_queue.s_valid && !u_stage.g_bank[6].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[5].u_bank.u_read_queue.s_valid && !u_stage.g_bank[5].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[4].u_bank.u_read_queue.s_valid && !u_stage.g_bank[4].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[3].u_bank.u_read_queue.s_valid && !u_stage.g_bank[3].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[2].u_bank.u_read_queue.s_valid && !u_stage.g_bank[2].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[1].u_bank.u_read_queue.s_valid && !u_stage.g_bank[1].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[0].u_bank.u_read_queue.s_valid && !u_stage.g_bank[0].u_bank.u_read_queue.s_ready
    }),
    .bank_return_refused({
      u_stage.g_bank[7].u_bank.u_return_queue.s_valid && !u_stage.g_bank[7].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[6].u_bank.u_return_queue.s_valid && !u_stage.g_bank[6].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[5].u_bank.u_return_queue.s_valid && !u_stage.g_bank[5].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[4].u_bank.u_return_queue.s_valid && !u_stage.g_bank[4].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[3].u_bank.u_return_queue.s_valid && !u_stage.g_bank[3].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[2].u_bank.u_return_queue.s_valid && !u_stage.g_bank[2].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[1].u_bank.u_return_queue.s_valid && !u_stage.g_bank[1].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[0].u_bank.u_return_queue.s_valid && !u_stage.g_bank[0].u_bank.u_return_queue.s_ready
    }),
    .take(u_stage.take),
    .take_lower(u_stage.ticket_lower),
    .take_upper(u_stage.ticket_upper),
    .word_valid(u_stage.word_valid_reg),
    .word_lower(u_stage.word_lower_reg),
    .word_upper(u_stage.word_upper_reg),
    .word_accumulate(u_stage.word_accumulate_reg),
    .word_new(u_stage.word_new_reg),
    .word_old(u_stage.word_old_reg),
    .word_advance(u_stage.word_advance),
    .split_valid(u_stage.split_valid_reg),
    .split_lower(u_stage.split_lower_reg),
    .split_upper(u_stage.split_upper_reg),
    .split_last(u_stage.split_last_reg),
    .split_strb(u_stage.split_strb_reg),
    .split_data(u_stage.split_data_reg),
    .beat_push(u_stage.u_beats.s_valid && u_stage.u_beats.s_ready),
    .beat_room(u_stage.u_beats.s_ready),
    .write_start(send_start),
    .write_block(slot_block_reg[send_head]),
    .write_first(slot_first_reg[send_head]),
    .write_last(slot_last_reg[send_head]),
    .write_tag(send_tag),
    .aw_block(aw_block_reg),
    .aw_first(aw_first_reg),
    .aw_last(aw_last_reg),
    .aw_tag(aw_tag_reg),
    .slot_used(64'(slot_used_reg)),
    .slot_tags(128'(slot_tags)),
    .slot_blocks((29 * 64)'(slot_blocks)),
    .slot_firsts((7 * 64)'(slot_firsts)),
    .slot_ends((7 * 64)'(slot_ends)),
    .writes_used(writes_used),
    .writes_blocks(writes_blocks),
    .writes_firsts(writes_firsts),
    .writes_lasts(writes_lasts),
    .writes_tags(writes_tags),
    .event_live(event_open),
    .event_delivered(event_delivered),
    .event_ages(event_ages),
    .slot_allocate(b_write && b_allocate),
    .allocate_tag(b_tag),
    .start_slot_used(slot_used_reg[send_head]),
    .event_queued(u_send.queue_valid),
    .slot_lasts((7 * 64)'(slot_lasts)),
    .send_push(send_push),
    .send_push_ready(send_queue_ready),
    .send_push_tag(send_push_tag_reg),
    .send_push_slot(6'(send_slot_reg)),
    .send_push_block(send_block_reg),
    .send_push_first(send_first_reg),
    .send_push_last(send_last_reg),
    .slot_complete(64'(slot_complete_reg)),
    .send_push_clear(u_send.push_clear),
    .send_pops(u_send.queue_pop),
    .recheck_valid(u_send.recheck_valid_reg),
    .recheck_blocked(u_send.recheck_blocked_reg)
);
