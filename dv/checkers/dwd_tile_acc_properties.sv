// Simulation copy of the tile accumulator properties proved in dv/formal
`include "dwd_defs.vh"

// Tile accumulator: the drain stream against reference passes built from the
// group sums that reach the accumulator. Every index is checked here, where
// the proof watches one free index for all of them.
module dwd_tile_acc_properties #(
    parameter integer UNITS = 8,
    parameter integer UNIT  = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic [                   1:0] in_tag,
    input logic [                   7:0] in_tile,
    input logic [                   1:0] in_pass,
    input logic [                   6:0] in_count,
    input logic                          in_first_group,
    input logic                          in_last_group,
    input logic [                   5:0] in_index,
    input logic                          in_last,
    input logic [                  27:0] in_data,
    input logic [                  15:0] in_tx_weight,
    input logic                          drop_valid,
    input logic [                   1:0] drop_tag,
    input logic [                   1:0] state0,
    input logic [                   1:0] state1,
    input logic [                   1:0] tag0,
    input logic [                   1:0] tag1,
    input logic [                   7:0] tile0,
    input logic [                   7:0] tile1,
    input logic [                   1:0] pass0,
    input logic [                   1:0] pass1,
    input logic [                   6:0] count0,
    input logic [                   6:0] count1,
    input logic                          fill_buffer_reg,
    input logic                          oldest_reg,
    input logic [                   3:0] pending_reg,
    input logic                          acc_free,
    input logic [                   5:0] drain_index_reg,
    input logic                          add_complete_reg,
    input logic                          add_valid_reg,
    input logic                          add_live,
    input logic                          add_first_reg,
    input logic [                   6:0] add_entry_reg,
    input logic [                   1:0] add_tag_reg,
    input logic [                  27:0] add_old_reg,
    input logic [                  27:0] add_result,
    input logic                          m_sm_valid,
    input logic                          m_sm_ready,
    input logic [                   1:0] m_sm_tag,
    input logic [`DWD_BEAM_W(UNITS)-1:0] m_sm_beam,
    input logic [                  13:0] m_sm_sample,
    input logic [                  27:0] m_sm_data,
    input logic [                  15:0] m_sm_tx_weight
);

  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);
  localparam integer QUEUE = 3;
  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_FILL = 2'd1;
  localparam logic [1:0] STATE_DONE = 2'd2;

  wire in_live = in_valid && !(drop_valid && (drop_tag == in_tag));
  wire in_opening = in_first_group && (in_index == 6'd0);
  wire in_complete = in_live && in_last_group && in_last;

  // The pass filling and the complete passes waiting to drain
  logic [27:0] fill_sum[0:63];
  logic [15:0] fill_weight[0:63];
  logic [1:0] fill_tag;
  logic [7:0] fill_tile;
  logic [1:0] fill_pass;
  logic [6:0] fill_count;

  logic queue_valid[0:QUEUE-1];
  logic [1:0] queue_tag[0:QUEUE-1];
  logic [7:0] queue_tile[0:QUEUE-1];
  logic [1:0] queue_pass[0:QUEUE-1];
  logic [6:0] queue_count[0:QUEUE-1];
  logic [27:0] queue_sum[0:QUEUE-1][0:63];
  logic [15:0] queue_weight[0:QUEUE-1][0:63];
  logic [5:0] out_index;

  wire out_take = m_sm_valid && m_sm_ready;
  wire head_done = out_take && ({1'b0, out_index} == queue_count[0] - 7'd1);
  wire [27:0] in_sum = in_first_group ? in_data : fill_sum[in_index] + in_data;
  wire [BEAM_W-1:0] head_beam = queue_pass[0] * UNITS[BEAM_W-1:0] + UNIT[BEAM_W-1:0];
  wire [13:0] head_sample = {queue_tile[0], out_index};

  // Queue update, in the order of the proof's reference: pop, push, drop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < QUEUE; slot++) queue_valid[slot] <= 1'b0;
      out_index <= 6'd0;
    end else begin
      logic        valid  [0:QUEUE-1];
      logic [ 1:0] tag    [0:QUEUE-1];
      logic [ 7:0] tile   [0:QUEUE-1];
      logic [ 1:0] pass   [0:QUEUE-1];
      logic [ 6:0] count  [0:QUEUE-1];
      logic [27:0] sums   [0:QUEUE-1] [0:63];
      logic [15:0] weights[0:QUEUE-1] [0:63];
      logic [ 5:0] index;
      logic        placed;

      for (int slot = 0; slot < QUEUE; slot++) begin
        valid[slot]   = queue_valid[slot];
        tag[slot]     = queue_tag[slot];
        tile[slot]    = queue_tile[slot];
        pass[slot]    = queue_pass[slot];
        count[slot]   = queue_count[slot];
        sums[slot]    = queue_sum[slot];
        weights[slot] = queue_weight[slot];
      end
      index = out_take ? out_index + 6'd1 : out_index;

      if (head_done) begin
        for (int slot = 0; slot < QUEUE - 1; slot++) begin
          valid[slot]   = valid[slot+1];
          tag[slot]     = tag[slot+1];
          tile[slot]    = tile[slot+1];
          pass[slot]    = pass[slot+1];
          count[slot]   = count[slot+1];
          sums[slot]    = sums[slot+1];
          weights[slot] = weights[slot+1];
        end
        valid[QUEUE-1] = 1'b0;
        index = 6'd0;
      end

      placed = 1'b0;
      for (int slot = 0; slot < QUEUE; slot++) begin
        if (in_complete && !placed && !valid[slot]) begin
          placed               = 1'b1;
          valid[slot]          = 1'b1;
          tag[slot]            = in_opening ? in_tag : fill_tag;
          tile[slot]           = in_opening ? in_tile : fill_tile;
          pass[slot]           = in_opening ? in_pass : fill_pass;
          count[slot]          = in_opening ? in_count : fill_count;
          sums[slot]           = fill_sum;
          sums[slot][in_index] = in_sum;
          weights[slot]        = fill_weight;
          if (in_first_group) weights[slot][in_index] = in_tx_weight;
        end
      end

      if (drop_valid) begin
        if (valid[0] && (tag[0] == drop_tag)) index = 6'd0;
        for (int slot = 0; slot < QUEUE; slot++) begin
          if (valid[slot] && (tag[slot] == drop_tag)) valid[slot] = 1'b0;
        end
        for (int round = 0; round < QUEUE - 1; round++) begin
          for (int slot = 0; slot < QUEUE - 1; slot++) begin
            if (!valid[slot] && valid[slot+1]) begin
              valid[slot]   = 1'b1;
              tag[slot]     = tag[slot+1];
              tile[slot]    = tile[slot+1];
              pass[slot]    = pass[slot+1];
              count[slot]   = count[slot+1];
              sums[slot]    = sums[slot+1];
              weights[slot] = weights[slot+1];
              valid[slot+1] = 1'b0;
            end
          end
        end
      end

      for (int slot = 0; slot < QUEUE; slot++) begin
        queue_valid[slot]  <= valid[slot];
        queue_tag[slot]    <= tag[slot];
        queue_tile[slot]   <= tile[slot];
        queue_pass[slot]   <= pass[slot];
        queue_count[slot]  <= count[slot];
        queue_sum[slot]    <= sums[slot];
        queue_weight[slot] <= weights[slot];
      end
      out_index <= index;
    end
  end

  always_ff @(posedge clk) begin
    if (in_live) begin
      fill_sum[in_index] <= in_sum;
      if (in_first_group) fill_weight[in_index] <= in_tx_weight;
      if (in_opening) begin
        fill_tag   <= in_tag;
        fill_tile  <= in_tile;
        fill_pass  <= in_pass;
        fill_count <= in_count;
      end
    end
  end

  // Drain stream
  drain_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> queue_valid[0])
  else $error("tile_acc unit %0d: output with no complete pass", UNIT);

  drain_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> m_sm_tag == queue_tag[0])
  else
    $error("tile_acc unit %0d: output of tag %0d, pass of tag %0d", UNIT, m_sm_tag, queue_tag[0]);

  drain_beam :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> m_sm_beam == head_beam)
  else
    $error("tile_acc unit %0d: output of beam %0d, pass of beam %0d", UNIT, m_sm_beam, head_beam);

  drain_sample_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> m_sm_sample == head_sample)
  else $error("tile_acc unit %0d: sample %0d, expected %0d", UNIT, m_sm_sample, head_sample);

  drain_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take |-> m_sm_data == queue_sum[0][out_index])
  else
    $error(
        "tile_acc unit %0d: sample %0d sum %h, expected %h",
        UNIT,
        m_sm_sample,
        m_sm_data,
        queue_sum[0][out_index]
    );

  // The weight drained is the one the first group brought
  drain_tx_weight :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take |-> m_sm_tx_weight == queue_weight[0][out_index])
  else
    $error(
        "tile_acc unit %0d: sample %0d weight %0d, first group brought %0d",
        UNIT,
        $sampled(m_sm_sample),
        $sampled(m_sm_tx_weight),
        $sampled(queue_weight[0][out_index])
    );

  complete_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_complete |-> !queue_valid[QUEUE-1] || head_done)
  else $error("tile_acc unit %0d: a fourth complete pass", UNIT);

  // Forwarding on every live add, first groups included, once its entry has
  // been written since reset
  logic [ 27:0] committed       [0:127];
  logic [127:0] committed_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_known <= '0;
    end else if (add_live) begin
      committed[add_entry_reg]       <= add_result;
      committed_known[add_entry_reg] <= 1'b1;
    end
  end

  wire add_dropped = drop_valid && (drop_tag == add_tag_reg);

  forwarding_entry_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg && !add_dropped && !add_first_reg |-> committed_known[add_entry_reg])
  else
    $error(
        "tile_acc unit %0d: later group adds to entry %0d before any write", UNIT, add_entry_reg
    );

  forwarding_sees_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg && !add_dropped && committed_known[add_entry_reg] |->
      add_old_reg == committed[add_entry_reg])
  else
    $error(
        "tile_acc unit %0d: entry %0d read %h, committed %h",
        UNIT,
        add_entry_reg,
        add_old_reg,
        committed[add_entry_reg]
    );

  // Buffer ownership
  wire [1:0] fill_state = fill_buffer_reg ? state1 : state0;
  wire [1:0] fill_owner = fill_buffer_reg ? tag1 : tag0;
  wire [1:0] add_state = add_entry_reg[6] ? state1 : state0;
  wire [1:0] add_owner = add_entry_reg[6] ? tag1 : tag0;

  one_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((state0 == STATE_FILL) && (state1 == STATE_FILL)))
  else $error("tile_acc unit %0d: both buffers filling", UNIT);

  add_on_busy_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg |-> (add_state != STATE_FREE) && (add_owner == add_tag_reg))
  else
    $error("tile_acc unit %0d: add to entry %0d of a buffer it does not own", UNIT, add_entry_reg);

  beat_on_filling_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_opening |-> (fill_state == STATE_FILL) && (fill_owner == in_tag))
  else $error("tile_acc unit %0d: beat of tag %0d outside its filling buffer", UNIT, in_tag);


  // Induction invariants of the proof, on every index. The last beat taken
  // heads the chain of beats of the filling pass.
  logic       last_first;
  logic       last_last_group;
  logic [5:0] last_index;

  always_ff @(posedge clk) begin
    if (in_live) begin
      last_first      <= in_first_group;
      last_last_group <= in_last_group;
      last_index      <= in_index;
    end
  end

  logic [1:0] state[0:1];
  logic [1:0] owner[0:1];
  logic [7:0] tile [0:1];
  logic [1:0] pass [0:1];
  logic [6:0] count[0:1];

  always_comb begin
    state[0] = state0;
    state[1] = state1;
    owner[0] = tag0;
    owner[1] = tag1;
    tile[0]  = tile0;
    tile[1]  = tile1;
    pass[0]  = pass0;
    pass[1]  = pass1;
    count[0] = count0;
    count[1] = count1;
  end

  wire filling = (state[fill_buffer_reg] == STATE_FILL);
  wire [6:0] fill_buffer_count = count[fill_buffer_reg];
  wire last_end = ({1'b0, last_index} == fill_buffer_count - 7'd1);
  wire last_complete = last_end && last_last_group;
  wire add_complete = add_valid_reg && add_complete_reg;
  wire [1:0] free_buffers = {1'b0, state0 == STATE_FREE} + {1'b0, state1 == STATE_FREE};
  wire [1:0] done_buffers = {1'b0, state0 == STATE_DONE} + {1'b0, state1 == STATE_DONE};
  wire [1:0] queued = {1'b0, queue_valid[0]} + {1'b0, queue_valid[1]} + {1'b0, queue_valid[2]};
  wire tail = m_sm_valid && queue_valid[0] && ({1'b0, out_index} == queue_count[0] - 7'd1);

  function automatic logic count_fits(input logic [6:0] value);
    count_fits = (value != 7'd0) && (value <= 7'd64);
  endfunction

  wire buffer0_fits = (state0 == STATE_FREE) || count_fits(count0);
  wire buffer1_fits = (state1 == STATE_FREE) || count_fits(count1);
  wire buffer_counts_fit = buffer0_fits && buffer1_fits;
  wire input_count_fit = count_fits(in_count) && ({1'b0, in_index} < in_count);

  // Value an entry holds once the add in flight is written
  function automatic logic [27:0] entry_value(input logic [6:0] entry);
    entry_value = (add_valid_reg && (add_entry_reg == entry)) ? add_result : committed[entry];
  endfunction

  wire in_follows_last = (in_tile == tile[fill_buffer_reg]) && (in_pass == pass[fill_buffer_reg]) &&
      (in_count == fill_buffer_count) &&
      (last_end ? (!last_last_group && !in_first_group && (in_index == 6'd0)) :
                  ((in_first_group == last_first) && (in_last_group == last_last_group) &&
                   (in_index == last_index + 6'd1)));

  // Entries of the filling pass that its first group has written
  logic fill_sums_match;
  logic fill_entries_written;

  always_comb begin
    fill_sums_match = 1'b1;
    fill_entries_written = 1'b1;
    for (int index = 0; index < 64; index++) begin
      if (last_first ? (index <= int'(last_index)) : (index < int'(fill_count))) begin
        if (fill_sum[index] != entry_value({fill_buffer_reg, 6'(index)})) fill_sums_match = 1'b0;
        if (!(add_valid_reg && (add_entry_reg == {fill_buffer_reg, 6'(index)})) &&
            !committed_known[{fill_buffer_reg, 6'(index)}]) begin
          fill_entries_written = 1'b0;
        end
      end
    end
  end

  buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state[oldest_reg] == STATE_DONE) ? (state[!oldest_reg] != 2'd3) :
      (state[!oldest_reg] == STATE_FREE) && (state[oldest_reg] != 2'd3))
  else
    $error(
        "tile_acc unit %0d: buffer %0d in state %0d behind the oldest in state %0d",
        UNIT,
        !oldest_reg,
        state[!oldest_reg],
        state[oldest_reg]
    );

  fill_buffer_fills :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state0 != STATE_FILL) || !fill_buffer_reg) && ((state1 != STATE_FILL) || fill_buffer_reg))
  else
    $error(
        "tile_acc unit %0d: buffer %0d fills but is not the fill buffer", UNIT, !fill_buffer_reg
    );

  acc_free_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_free == ({2'd0, free_buffers} > pending_reg))
  else
    $error(
        "tile_acc unit %0d: acc_free %0d with %0d free buffers and %0d claims pending",
        UNIT,
        acc_free,
        free_buffers,
        pending_reg
    );

  buffer_count_fits :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_counts_fit)
  else $error("tile_acc unit %0d: busy buffer with %0d or %0d outputs", UNIT, count0, count1);

  input_count_fits :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> input_count_fit)
  else $error("tile_acc unit %0d: beat %0d of a block of %0d", UNIT, in_index, in_count);

  add_holds_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg |-> filling && (add_entry_reg == {fill_buffer_reg, last_index}) &&
      (add_tag_reg == owner[fill_buffer_reg]) && (add_first_reg == last_first) &&
      (add_complete_reg == last_complete))
  else
    $error("tile_acc unit %0d: add to entry %0d is not the last beat taken", UNIT, add_entry_reg);

  fill_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      filling |-> (fill_tag == owner[fill_buffer_reg]) && (fill_tile == tile[fill_buffer_reg]) &&
      (fill_pass == pass[fill_buffer_reg]) && (fill_count == fill_buffer_count) &&
      ({1'b0, last_index} < fill_count) && (!last_complete || add_complete))
  else
    $error(
        "tile_acc unit %0d: filling buffer %0d against the reference pass", UNIT, fill_buffer_reg
    );

  beat_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_opening |-> filling && (owner[fill_buffer_reg] == in_tag) && in_follows_last)
  else
    $error(
        "tile_acc unit %0d: beat %0d of tag %0d does not follow beat %0d",
        UNIT,
        in_index,
        in_tag,
        last_index
    );

  opening_after_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_opening |-> !filling || last_complete)
  else $error("tile_acc unit %0d: pass opens while buffer %0d still fills", UNIT, fill_buffer_reg);

  queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!queue_valid[1] || queue_valid[0]) && (!queue_valid[2] || queue_valid[1]))
  else $error("tile_acc unit %0d: reference queue has a gap", UNIT);

  queue_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued == {1'b0, tail} + done_buffers + {1'b0, add_complete})
  else
    $error(
        "tile_acc unit %0d: %0d reference passes, %0d complete buffers", UNIT, queued, done_buffers
    );

  out_index_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid[0] |-> {1'b0, out_index} < queue_count[0])
  else $error("tile_acc unit %0d: output %0d past the head pass", UNIT, out_index);

  drain_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid[0] |-> drain_index_reg == (tail ? 6'd0 : out_index + {5'd0, m_sm_valid}))
  else $error("tile_acc unit %0d: drain index %0d at output %0d", UNIT, drain_index_reg, out_index);

  queue_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !queue_valid[0] |-> (out_index == 6'd0) && !m_sm_valid && (drain_index_reg == 6'd0))
  else $error("tile_acc unit %0d: drain busy with no complete pass", UNIT);

  drain_register_holds_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sm_valid |-> (m_sm_tag == queue_tag[0]) && (m_sm_beam == head_beam) &&
      (m_sm_sample == head_sample) && (m_sm_data == queue_sum[0][out_index]))
  else
    $error(
        "tile_acc unit %0d: drain register holds sample %0d, head expects %0d",
        UNIT,
        m_sm_sample,
        head_sample
    );

  fill_sum_matches :
  assert property (@(posedge clk) disable iff (!rst_n) filling |-> fill_sums_match)
  else $error("tile_acc unit %0d: filling pass sums against the buffer", UNIT);

  first_group_wrote :
  assert property (@(posedge clk) disable iff (!rst_n) filling |-> fill_entries_written)
  else $error("tile_acc unit %0d: filling pass entry never written", UNIT);

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin : g_slot
      wire  position = (slot != 0) && !(tail && (slot == 1));
      wire  buffer = position ? !oldest_reg : oldest_reg;
      logic sums_match;

      always_comb begin
        sums_match = 1'b1;
        for (int index = 0; index < 64; index++) begin
          if ((index < int'(queue_count[slot])) && (queue_sum[slot][index] != entry_value(
                  {buffer, 6'(index)}
              ))) begin
            sums_match = 1'b0;
          end
        end
      end

      queued_in_buffer :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_valid[slot] && !(tail && (slot == 0)) |->
          (owner[buffer] == queue_tag[slot]) && (tile[buffer] == queue_tile[slot]) &&
          (pass[buffer] == queue_pass[slot]) && (count[buffer] == queue_count[slot]) &&
          ((state[buffer] == STATE_DONE) || ((state[buffer] == STATE_FILL) && add_complete)))
      else $error("tile_acc unit %0d: reference pass %0d is not in buffer %0d", UNIT, slot, buffer);

      queued_sum :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_valid[slot] && !(tail && (slot == 0)) |-> sums_match)
      else
        $error("tile_acc unit %0d: reference pass %0d sums against buffer %0d", UNIT, slot, buffer);
    end
  endgenerate

endmodule

bind dwd_tile_acc dwd_tile_acc_properties #(
    .UNITS(UNITS),
    .UNIT (UNIT)
) u_tile_acc_properties (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_tag          (in_tag),
    .in_tile         (in_tile),
    .in_pass         (in_pass),
    .in_count        (in_count),
    .in_first_group  (in_first_group),
    .in_last_group   (in_last_group),
    .in_index        (in_index),
    .in_last         (in_last),
    .in_data         (in_data),
    .in_tx_weight    (in_tx_weight),
    .drop_valid      (drop_valid),
    .drop_tag        (drop_tag),
    .state0          (state_reg[0]),
    .state1          (state_reg[1]),
    .tag0            (tag_reg[0]),
    .tag1            (tag_reg[1]),
    .tile0           (tile_reg[0]),
    .tile1           (tile_reg[1]),
    .pass0           (pass_reg[0]),
    .pass1           (pass_reg[1]),
    .count0          (count_reg[0]),
    .count1          (count_reg[1]),
    .fill_buffer_reg (fill_buffer_reg),
    .oldest_reg      (oldest_reg),
    .pending_reg     (pending_reg),
    .acc_free        (acc_free),
    .drain_index_reg (drain_index_reg),
    .add_complete_reg(add_complete_reg),
    .add_valid_reg   (add_valid_reg),
    .add_live        (add_live),
    .add_first_reg   (add_first_reg),
    .add_entry_reg   (add_entry_reg),
    .add_tag_reg     (add_tag_reg),
    .add_old_reg     (add_old_reg),
    .add_result      (add_result),
    .m_sm_valid      (m_sm_valid),
    .m_sm_ready      (m_sm_ready),
    .m_sm_tag        (m_sm_tag),
    .m_sm_beam       (m_sm_beam),
    .m_sm_sample     (m_sm_sample),
    .m_sm_data       (m_sm_data),
    .m_sm_tx_weight  (m_sm_tx_weight)
);
