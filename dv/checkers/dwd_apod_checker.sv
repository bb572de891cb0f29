// Stream, zero flag and activity mask checks for the apodization generator

module dwd_apod_checker #(
    parameter integer LANES  = 16,
    parameter integer UNITS  = 8,
    parameter integer SLOTS  = 8,
    parameter integer SLOT_W = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      drop_valid,
    input logic [               1:0] drop_tag,
    input logic                      ab_valid,
    input logic                      ab_ready,
    input logic [              33:0] ab_context,
    input logic [   LANES*UNITS-1:0] ab_active,
    input logic                      ac_valid,
    input logic                      ac_ready,
    input logic [LANES*UNITS*16-1:0] ac_weight,
    input logic [   LANES*UNITS-1:0] ac_zero,
    input logic                      ac_last,
    input logic [               1:0] ac_tag,
    input logic [      UNITS*16-1:0] ac_tx_weight,
    input logic                      slot_open,
    input logic [        SLOT_W-1:0] slot_fill,
    input logic [         SLOTS-1:0] slot_used,
    input logic [          SLOT_W:0] slot_header_pending,
    input logic [          SLOT_W:0] slot_load_pending,
    // Event hand-off and the places where work of a tag can be
    input logic                      evt_valid,
    input logic [               1:0] evt_tag,
    input logic                      evt_ready_focus,
    input logic                      evt_ready_apod,
    input logic                      held_valid,
    input logic [               1:0] held_tag,
    input logic                      planning,
    input logic [               1:0] planning_tag,
    input logic                      pair_walk,
    input logic [               1:0] pair_tag,
    input logic                      pair_in,
    input logic [               1:0] pair_in_tag,
    input logic                      pair_out,
    input logic                      pair_write,
    input logic [               1:0] pair_out_tag,
    input logic                      beam_in,
    input logic [               1:0] beam_in_tag,
    input logic                      beam_early,
    input logic                      beam_early_write,
    input logic [               1:0] beam_early_tag,
    input logic                      beam_late,
    input logic                      beam_late_write,
    input logic [               1:0] beam_late_tag,
    input logic [       2*SLOTS-1:0] slot_tags,
    input logic                      running,
    input logic [               1:0] running_tag,
    // Transmit weight: the event header, the beam terms written into a plan
    // slot, and the transmit weights written into a beam set
    input logic                      header,
    input logic [               1:0] header_tag,
    input logic                      header_virtual,
    input logic [               3:0] beam_write,
    input logic [               3:0] beam_present,
    input logic [               3:0] beam_tx_removed,
    input logic [          4*48-1:0] beam_tx_weight,
    input logic                      beam_set_virtual,
    input logic                      tx_write,
    input logic [               1:0] tx_tag
);

  localparam integer PAIRS = LANES * UNITS;

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  // Valid and payload hold until taken, unless a drop of their own tag
  // withdraws them
  wire header_dropped = drop_valid && (drop_tag == ab_context[1:0]);
  wire beat_dropped = drop_valid && (drop_tag == ac_tag);

  ab_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      ab_valid && !ab_ready |=> header_dropped
      || (ab_valid && $stable(
      ab_context
  ) && $stable(
      ab_active
  )));

  ac_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      ac_valid && !ac_ready |=> beat_dropped
      || (ac_valid && $stable(
      ac_weight
  ) && $stable(
      ac_zero
  ) && $stable(
      ac_last
  ) && $stable(
      ac_tx_weight
  )));

  // Zero flag set exactly for a zero weight
  logic [PAIRS-1:0] nonzero;
  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      nonzero[pair] = ac_weight[pair*16+:16] != 16'd0;
    end
  end

  zero_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ac_valid |-> ac_zero == ~nonzero);

  // Every non-zero weight of a block lies in that block's mask, and the block
  // has the count of outputs its header gives. Headers and blocks are paired
  // in order. A drop removes the books of its own tag only, because the
  // weights of one event can still stream while the next event is planned.
  logic [PAIRS-1:0] header_masks[$];
  logic [6:0] header_counts[$];
  logic [1:0] header_tags[$];
  logic [PAIRS-1:0] block_used[$];
  logic [6:0] block_counts[$];
  logic [1:0] block_tags[$];
  logic [PAIRS-1:0] used;
  logic [6:0] beats;
  logic [1:0] beats_tag;

  always_ff @(posedge clk) begin
    logic [PAIRS-1:0] used_now;
    logic [6:0] beats_now;
    if (!rst_n) begin
      header_masks.delete();
      header_counts.delete();
      header_tags.delete();
      block_used.delete();
      block_counts.delete();
      block_tags.delete();
      used  <= '0;
      beats <= '0;
    end else begin
      used_now  = used;
      beats_now = beats;

      // A drop withdraws the valids of its own tag, so transfers in the same
      // cycle belong to other tags and are booked after the removal
      if (drop_valid) begin
        for (int entry = header_tags.size() - 1; entry >= 0; entry--) begin
          if (header_tags[entry] == drop_tag) begin
            header_masks.delete(entry);
            header_counts.delete(entry);
            header_tags.delete(entry);
          end
        end
        for (int entry = block_tags.size() - 1; entry >= 0; entry--) begin
          if (block_tags[entry] == drop_tag) begin
            block_used.delete(entry);
            block_counts.delete(entry);
            block_tags.delete(entry);
          end
        end
        if (beats_tag == drop_tag) begin
          used_now  = '0;
          beats_now = '0;
        end
      end

      if (ab_valid && ab_ready) begin
        header_masks.push_back(ab_active);
        header_counts.push_back(ab_context[22:16]);
        header_tags.push_back(ab_context[1:0]);
      end
      if (ac_valid && ac_ready) begin
        beats_tag <= ac_tag;
        if (ac_last) begin
          block_used.push_back(used_now | nonzero);
          block_counts.push_back(beats_now + 7'd1);
          block_tags.push_back(ac_tag);
          used_now  = '0;
          beats_now = '0;
        end else begin
          used_now  = used_now | nonzero;
          beats_now = beats_now + 7'd1;
        end
      end
      used  <= used_now;
      beats <= beats_now;

      if (header_masks.size() > 0 && block_used.size() > 0) begin
        block_tag :
        assert (block_tags[0] == header_tags[0])
        else
          $error(
              "apod: block of tag %0d paired with a header of tag %0d",
              block_tags[0],
              header_tags[0]
          );
        mask_covers :
        assert ((block_used[0] & ~header_masks[0]) == '0)
        else
          $error(
              "apod: non-zero weight outside the activity mask, pairs %h",
              block_used[0] & ~header_masks[0]
          );
        block_count :
        assert (block_counts[0] == header_counts[0])
        else
          $error("apod: block of %0d outputs, header count %0d", block_counts[0], header_counts[0]);
        void'(header_masks.pop_front());
        void'(header_counts.pop_front());
        void'(header_tags.pop_front());
        void'(block_used.pop_front());
        void'(block_counts.pop_front());
        void'(block_tags.pop_front());
      end
    end
  end

  // Plan slots open in a free slot, and the ring never holds more slots than
  // it has
  slot_open_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_open |-> !slot_used[slot_fill]);

  slot_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_header_pending <= SLOTS && slot_load_pending <= SLOTS);

  // Drop rule. A tag is dropped from its drop cycle until an event takes it
  // again. Its headers and beats are withdrawn at once, its items still in
  // the pipelines are never written, and the hand-off takes an event only
  // when nothing of its tag is left in the unit.
  wire event_taken = evt_valid && evt_ready_apod && evt_ready_focus;
  logic [3:0] dropped_state;
  wire [3:0] dropped = dropped_state | (drop_valid ? (4'b0001 << drop_tag) : 4'b0000);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_state <= 4'd0;
    end else begin
      dropped_state <= dropped;
      if (event_taken) dropped_state[evt_tag] <= 1'b0;
    end
  end

  withdrawn_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ab_valid && dropped[ab_context[1:0]]) && !(ac_valid && dropped[ac_tag]));

  // Writes in the drop cycle itself land in sets and slots that the drop frees
  stale_items_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pair_write && dropped_state[pair_out_tag]) &&
      !(beam_early_write && dropped_state[beam_early_tag]) &&
      !(beam_late_write && dropped_state[beam_late_tag]));

  // Items in the pair and beam pipelines per tag, counted at their ends
  int pair_flight[4];
  int beam_flight[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 4; t++) begin
        pair_flight[t] <= 0;
        beam_flight[t] <= 0;
      end
    end else begin
      for (int t = 0; t < 4; t++) begin
        pair_flight[t] <= pair_flight[t] + int'(pair_in && pair_in_tag == t)
            - int'(pair_out && pair_out_tag == t);
        beam_flight[t] <= beam_flight[t] + int'(beam_in && beam_in_tag == t)
            - int'(beam_late && beam_late_tag == t);
      end
    end
  end

  logic [3:0] work;
  always_comb begin
    for (int t = 0; t < 4; t++) begin
      work[t] = (held_valid && held_tag == t) || (planning && planning_tag == t) ||
          (pair_walk && pair_tag == t) || (pair_flight[t] != 0) || (beam_flight[t] != 0) ||
          (running && running_tag == t) || (ac_valid && ac_tag == t);
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_used[s] && slot_tags[2*s+:2] == t) work[t] = 1'b1;
      end
    end
  end

  taken_tag_idle :
  assert property (@(posedge clk) disable iff (!rst_n) event_taken |-> !work[evt_tag])
  else $error("apod: event of tag %0d taken while the unit still holds work of it", evt_tag);

  // The guard holds a dropped tag back for no longer than the pipeline
  // latency, 26 cycles after its drop
  localparam integer REUSE_CYCLES = 26;
  int since_drop[4];

  always_ff @(posedge clk) begin
    for (int t = 0; t < 4; t++) begin
      if (!rst_n || (drop_valid && drop_tag == t)) since_drop[t] <= 0;
      else if (since_drop[t] < REUSE_CYCLES) since_drop[t] <= since_drop[t] + 1;
    end
  end

  logic [3:0] work_before;
  always_ff @(posedge clk) work_before <= work;

  tag_back_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !held_valid && !work[evt_tag] && !work_before[evt_tag] &&
      since_drop[evt_tag] >= REUSE_CYCLES |-> evt_ready_apod);

  // Transmit weights. The model of each tag is taken from its header, which
  // comes before any beat of the event.
  logic [3:0] virtual_tags;

  always_ff @(posedge clk) begin
    if (!rst_n) virtual_tags <= 4'd0;
    else if (header) virtual_tags[header_tag] <= header_virtual;
  end

  tx_weight_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      ac_valid && !virtual_tags[ac_tag] |-> ac_tx_weight == '0)
  else $error("apod: transmit weight %h in an event of transmit model 0 to 2", ac_tx_weight);

  // A beam leaves a block exactly when it is a model 3 beam whose transmit
  // weight is zero at all three anchors
  for (genvar way = 0; way < 4; way++) begin : g_tx_way
    wire zero_anchors = beam_tx_weight[way*48+:48] == '0;

    tx_removed_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        beam_write[way] && beam_tx_removed[way] |-> beam_set_virtual && zero_anchors && !beam_present[way])
    else
      $error(
          "apod: beam removed from a block with transmit weights %h", beam_tx_weight[way*48+:48]
      );

    tx_zero_removed :
    assert property (@(posedge clk) disable iff (!rst_n)
        beam_write[way] && beam_set_virtual && zero_anchors |-> !beam_present[way])
    else $error("apod: model 3 beam without transmit weight kept in a block");

    tx_removed_seen :
    cover property (@(posedge clk) disable iff (!rst_n) beam_write[way] && beam_tx_removed[way]);
  end

  tx_stale_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_write && dropped_state[tx_tag]));

  // Nothing is offered during reset
  idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ab_valid && !ac_valid);

endmodule

bind dwd_apod dwd_apod_checker #(
    .LANES (LANES),
    .UNITS (UNITS),
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_apod_checker (
    .clk(clk),
    .rst_n(rst_n),
    .drop_valid(drop_valid),
    .drop_tag(drop_tag),
    .ab_valid(ab_valid),
    .ab_ready(ab_ready),
    .ab_context(ab_context),
    .ab_active(ab_active),
    .ac_valid(ac_valid),
    .ac_ready(ac_ready),
    .ac_weight(ac_weight),
    .ac_zero(ac_zero),
    .ac_last(ac_last),
    .ac_tag(stepper.out_tag_reg),
    .ac_tx_weight(ac_tx_weight),
    .slot_open(fill_open),
    .slot_fill(stepper.fill_pointer_reg),
    .slot_used(stepper.used_reg),
    .slot_header_pending(stepper.header_pending_reg),
    .slot_load_pending(stepper.load_pending_reg),
    .evt_valid(evt_valid),
    .evt_tag(evt_tag),
    .evt_ready_focus(evt_ready_focus),
    .evt_ready_apod(evt_ready_apod),
    .held_valid(next_valid_reg),
    .held_tag(next_tag_reg),
    .planning(state_reg != STATE_IDLE),
    .planning_tag(tag_reg),
    .pair_walk(pair_active),
    .pair_tag(pair_tag),
    .pair_in(issue_valid),
    .pair_in_tag(issue_tag),
    .pair_out(pipe_valid[0]),
    .pair_write(pipe_write),
    .pair_out_tag(pipe_tag),
    .beam_in(feed_valid),
    .beam_in_tag(feed_item[ITEM_W-1-:2]),
    .beam_early(beam_sets.early_valid),
    .beam_early_write(beam_sets.early_write),
    .beam_early_tag(beam_sets.early_tag),
    .beam_late(beam_sets.late_valid),
    .beam_late_write(beam_sets.late_write),
    .beam_late_tag(beam_sets.late_tag),
    .slot_tags({
      stepper.context_reg[7][1:0],
      stepper.context_reg[6][1:0],
      stepper.context_reg[5][1:0],
      stepper.context_reg[4][1:0],
      stepper.context_reg[3][1:0],
      stepper.context_reg[2][1:0],
      stepper.context_reg[1][1:0],
      stepper.context_reg[0][1:0]
    }),
    .running(stepper.running_reg),
    .running_tag(stepper.tag_reg),
    .header(state_reg == STATE_HEADER),
    .header_tag(tag_reg),
    .header_virtual(hdr_control[`DWD_CTL_TX_MODEL] == `DWD_TX_VIRTUAL),
    .beam_write(beam_write_valid),
    .beam_present(beam_write_present),
    .beam_tx_removed(set_tx_removed),
    .beam_tx_weight(beam_write_tx_weight),
    .beam_set_virtual(beam_sets.set_virtual_reg[issue_set]),
    .tx_write(beam_sets.tx_write),
    .tx_tag(beam_sets.tx_tag)
);
