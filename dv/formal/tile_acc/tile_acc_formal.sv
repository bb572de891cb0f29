// Formal harness of the tile accumulator, unit 0 of the small build
`include "dwd_defs.vh"

// Internal properties, bound into the accumulator
module tile_acc_internal (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  opening,
    input logic                  alloc_ok,
    input logic                  acc_free,
    input logic [           1:0] state0,
    input logic [           1:0] state1,
    input logic                  add_valid_reg,
    input logic                  add_live,
    input logic                  add_first_reg,
    input logic [           6:0] add_entry_reg,
    input logic [`DWD_SUM_W-1:0] add_old_reg,
    input logic [`DWD_SUM_W-1:0] add_data_reg,
    input logic [`DWD_SUM_W-1:0] add_result,
    input logic                  drop_valid,
    input logic [           1:0] drop_tag,
    input logic [           1:0] add_tag_reg
);

  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_DONE = 2'd2;
`ifdef COUNT_MAX
  localparam integer DRAIN_BOUND = 2 * `COUNT_MAX;
`else
  localparam integer DRAIN_BOUND = 128;
`endif

  // One entry stands for all of them. It is loaded from an undriven net in
  // reset, which the prover treats as a free input, and held afterwards.
  logic [6:0] entry_seed;
  logic [6:0] watched_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) watched_entry <= entry_seed;
  end
  logic [`DWD_SUM_W-1:0] latest;
  logic                  written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else if (add_live && (add_entry_reg == watched_entry)) begin
      latest  <= add_result;
      written <= 1'b1;
    end
  end

  wire add_dropped = drop_valid && (drop_tag == add_tag_reg);
  wire add_watched = rst_n && add_valid_reg && !add_dropped && (add_entry_reg == watched_entry);

  always_comb begin
    if (add_watched && !add_first_reg) begin
      forwarding_sees_latest : assert (written && (add_old_reg == latest));
    end
    if (rst_n && add_valid_reg && add_first_reg) begin
      first_group_writes : assert (add_result == add_data_reg);
    end
    if (rst_n && acc_free) begin
      acc_free_is_real : assert ((state0 == STATE_FREE) || (state1 == STATE_FREE));
    end
    if (rst_n && opening) begin
      open_on_free_buffer : assert (alloc_ok);
    end
  end

  // Time each buffer spends complete
  logic [7:0] done_cycles[0:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_cycles[0] <= 8'd0;
      done_cycles[1] <= 8'd0;
    end else begin
      done_cycles[0] <= (state0 == STATE_DONE) ? done_cycles[0] + 8'd1 : 8'd0;
      done_cycles[1] <= (state1 == STATE_DONE) ? done_cycles[1] + 8'd1 : 8'd0;
    end
  end

`ifdef ALWAYS_READY
  always_comb begin
    if (rst_n) begin
      drain_within_bound :
      assert ((done_cycles[0] < DRAIN_BOUND) && (done_cycles[1] < DRAIN_BOUND));
    end
  end
`endif

endmodule

bind dwd_tile_acc tile_acc_internal u_internal (
    .clk          (clk),
    .rst_n        (rst_n),
    .opening      (opening),
    .alloc_ok     (alloc_ok),
    .acc_free     (acc_free),
    .state0       (state_reg[0]),
    .state1       (state_reg[1]),
    .add_valid_reg(add_valid_reg),
    .add_live     (add_live),
    .add_first_reg(add_first_reg),
    .add_entry_reg(add_entry_reg),
    .add_old_reg  (add_old_reg),
    .add_data_reg (add_data_reg),
    .add_result   (add_result),
    .drop_valid   (drop_valid),
    .drop_tag     (drop_tag),
    .add_tag_reg  (add_tag_reg)
);

module tile_acc_formal (
    input logic                  clk,
    input logic                  front_valid,
    input logic [           1:0] front_tag,
    input logic [           7:0] front_tile,
    input logic [           1:0] front_pass,
    input logic [           6:0] front_count,
    input logic                  front_first_group,
    input logic                  front_last_group,
    input logic [           5:0] front_index,
    input logic [`DWD_SUM_W-1:0] front_data,
    input logic [          15:0] front_weight,
    input logic                  drop_valid,
    input logic [           1:0] drop_tag,
    input logic                  sm_ready,
    input logic [         511:0] hdr
);

  localparam integer UNITS = 4;
  localparam integer STAGES = 2;
  localparam integer BEAT_W = 2 + 8 + 2 + 7 + 1 + 1 + 6 + `DWD_SUM_W + 16;

  // Reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

`ifdef ALWAYS_READY
  always_comb assume (sm_ready);
`endif

  // Blocks and passes as the window bank sends them
  logic       block_open;
  logic [5:0] next_index;
  logic [1:0] block_tag;
  logic [7:0] block_tile;
  logic [1:0] block_pass;
  logic [6:0] block_count;
  logic       block_first_group;
  logic       block_last_group;
  logic       pass_open;
  logic [1:0] pass_tag;
  logic [7:0] pass_tile;
  logic [1:0] pass_pass;
  logic [6:0] pass_count;
  logic       acc_free;

  wire        front_live = front_valid && !(drop_valid && (drop_tag == front_tag));
  wire        front_last = ({1'b0, front_index} == front_count - 7'd1);

  always_comb begin
    if (rst_n && front_valid) begin
      if (!block_open) begin
        // a block starts at index 0 with 1 to 64 outputs
        assume (front_index == 6'd0);
        assume ((front_count != 7'd0) && (front_count <= 7'd64));
`ifdef COUNT_MAX
        assume (front_count <= 7'(`COUNT_MAX));
`endif
        // a pass starts only on acc_free, and its later groups repeat its context
        if (front_first_group) begin
          assume (!pass_open && acc_free);
        end else begin
          assume (pass_open && (front_tag == pass_tag) && (front_tile == pass_tile) &&
                  (front_pass == pass_pass) && (front_count == pass_count));
        end
      end else begin
        // outputs of a block follow each other in index order
        assume ((front_index == next_index) && (front_tag == block_tag) &&
                (front_tile == block_tile) && (front_pass == block_pass) &&
                (front_count == block_count) && (front_first_group == block_first_group) &&
                (front_last_group == block_last_group));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_open <= 1'b0;
      pass_open  <= 1'b0;
    end else begin
      if (front_live) begin
        block_open        <= !front_last;
        next_index        <= front_index + 6'd1;
        block_tag         <= front_tag;
        block_tile        <= front_tile;
        block_pass        <= front_pass;
        block_count       <= front_count;
        block_first_group <= front_first_group;
        block_last_group  <= front_last_group;
        if (front_first_group && (front_index == 6'd0)) begin
          pass_open  <= 1'b1;
          pass_tag   <= front_tag;
          pass_tile  <= front_tile;
          pass_pass  <= front_pass;
          pass_count <= front_count;
        end
        if (front_last_group && front_last) begin
          pass_open <= 1'b0;
        end
      end

      // A drop ends the work of its tag upstream
      if (!front_live && drop_valid && (drop_tag == block_tag)) begin
        block_open <= 1'b0;
      end
      if (!front_live && drop_valid && (drop_tag == pass_tag)) begin
        pass_open <= 1'b0;
      end
    end
  end

  // The beam unit has eight stages between its front and the accumulator. Two
  // are enough for claims in flight and their cancels, and save proof depth.
  logic stage_valid[0:STAGES-1];
  logic [BEAT_W-1:0] stage_beat[0:STAGES-1];
  logic stage_killed[0:STAGES-1];
  logic stage_claim[0:STAGES-1];
  logic [3:0] claim_cancel;

  wire [BEAT_W-1:0] front_beat = {
    front_weight,
    front_data,
    front_index,
    front_last_group,
    front_first_group,
    front_count,
    front_pass,
    front_tile,
    front_tag
  };
  wire claim = front_live && front_first_group && (front_index == 6'd0);

  always_comb begin
    claim_cancel = 4'd0;
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_killed[stage] = stage_valid[stage] && drop_valid &&
          (stage_beat[stage][1:0] == drop_tag);
      stage_claim[stage] = stage_beat[stage][19] && (stage_beat[stage][26:21] == 6'd0);
      claim_cancel = claim_cancel + {3'd0, stage_killed[stage] && stage_claim[stage]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) stage_valid[stage] <= 1'b0;
    end else begin
      stage_valid[0] <= front_live;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_valid[stage] <= stage_valid[stage-1] && !stage_killed[stage-1];
      end
    end
    stage_beat[0] <= front_beat;
    for (int stage = 1; stage < STAGES; stage++) stage_beat[stage] <= stage_beat[stage-1];
  end

  wire  [    BEAT_W-1:0] in_beat = stage_beat[STAGES-1];
  wire                   in_valid = stage_valid[STAGES-1];
  wire  [           1:0] in_tag = in_beat[1:0];
  wire  [           7:0] in_tile = in_beat[9:2];
  wire  [           1:0] in_pass = in_beat[11:10];
  wire  [           6:0] in_count = in_beat[18:12];
  wire                   in_first_group = in_beat[19];
  wire                   in_last_group = in_beat[20];
  wire  [           5:0] in_index = in_beat[26:21];
  wire  [`DWD_SUM_W-1:0] in_data = in_beat[27+:`DWD_SUM_W];
  wire  [          15:0] in_weight = in_beat[BEAT_W-1-:16];
  wire                   in_last = ({1'b0, in_index} == in_count - 7'd1);

  logic                  sm_valid;
  logic [           1:0] sm_tag;
  logic [           3:0] sm_beam;
  logic [          13:0] sm_sample;
  logic                  sm_line_last;
  logic [`DWD_SUM_W-1:0] sm_data;
  logic [          15:0] sm_weight;
  logic [           1:0] hdr_tag;

  dwd_tile_acc #(
      .UNITS(UNITS),
      .UNIT (0)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .claim         (claim),
      .claim_cancel  (claim_cancel),
      .acc_free      (acc_free),
      .in_valid      (in_valid),
      .in_tag        (in_tag),
      .in_tile       (in_tile),
      .in_pass       (in_pass),
      .in_count      (in_count),
      .in_first_group(in_first_group),
      .in_last_group (in_last_group),
      .in_index      (in_index),
      .in_last       (in_last),
      .in_data       (in_data),
      .in_tx_weight  (in_weight),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .hdr_tag       (hdr_tag),
      .hdr           (hdr),
      .m_sm_valid    (sm_valid),
      .m_sm_ready    (sm_ready),
      .m_sm_tag      (sm_tag),
      .m_sm_beam     (sm_beam),
      .m_sm_sample   (sm_sample),
      .m_sm_line_last(sm_line_last),
      .m_sm_data     (sm_data),
      .m_sm_tx_weight(sm_weight)
  );

  // Reference passes: the one filling and the complete ones. A pass can have
  // left both buffers while its last output waits in the drain register, so
  // three complete passes can be outstanding.
  localparam integer QUEUE = 3;

  logic [5:0] index_seed;
  logic [5:0] watched_index;

  always_ff @(posedge clk) begin
    if (!rst_n) watched_index <= index_seed;
  end

  wire in_live = in_valid && !(drop_valid && (drop_tag == in_tag));
  wire in_watched = in_live && (in_index == watched_index);
  wire in_complete = in_live && in_last_group && in_last;
  wire in_opening = in_first_group && (in_index == 6'd0);

  logic [`DWD_SUM_W-1:0] fill_sum;
  logic [15:0] fill_weight;
  logic [1:0] fill_tag;
  logic [7:0] fill_tile;
  logic [1:0] fill_pass;
  logic [6:0] fill_count;
  logic queue_valid[0:QUEUE-1];
  logic [1:0] queue_tag[0:QUEUE-1];
  logic [7:0] queue_tile[0:QUEUE-1];
  logic [1:0] queue_pass[0:QUEUE-1];
  logic [6:0] queue_count[0:QUEUE-1];
  logic [`DWD_SUM_W-1:0] queue_sum[0:QUEUE-1];
  logic [15:0] queue_weight[0:QUEUE-1];
  logic [5:0] out_index;

  wire [`DWD_SUM_W-1:0] sum_now = !in_watched ? fill_sum : in_first_group ? in_data : fill_sum + in_data;
  wire [15:0] weight_now = (in_watched && in_first_group) ? in_weight : fill_weight;
  wire [1:0] tag_now = in_opening ? in_tag : fill_tag;
  wire [7:0] tile_now = in_opening ? in_tile : fill_tile;
  wire [1:0] pass_now = in_opening ? in_pass : fill_pass;
  wire [6:0] count_now = in_opening ? in_count : fill_count;

  // Drain stream against the head of the queue
  wire out_take = rst_n && sm_valid && sm_ready;
  wire head_done = out_take && ({1'b0, out_index} == queue_count[0] - 7'd1);

  always_comb begin
    if (out_take) begin
      drain_has_pass : assert (queue_valid[0]);
      drain_tag : assert (sm_tag == queue_tag[0]);
      drain_beam : assert (sm_beam == {queue_pass[0], 2'b00});
      drain_sample_in_order : assert (sm_sample == {queue_tile[0], out_index});
      if (out_index == watched_index) begin
        drain_sum : assert (sm_data == queue_sum[0]);
        drain_weight : assert (sm_weight == queue_weight[0]);
      end
    end
    if (rst_n && in_complete) begin
      complete_has_room : assert (!queue_valid[QUEUE-1] || head_done);
    end
  end

  logic                  next_valid     [0:QUEUE-1];
  logic [           1:0] next_tag       [0:QUEUE-1];
  logic [           7:0] next_tile      [0:QUEUE-1];
  logic [           1:0] next_pass      [0:QUEUE-1];
  logic [           6:0] next_count     [0:QUEUE-1];
  logic [`DWD_SUM_W-1:0] next_sum       [0:QUEUE-1];
  logic [          15:0] next_weight    [0:QUEUE-1];
  logic [           5:0] next_out_index;
  logic                  placed;

  always_comb begin
    for (int slot = 0; slot < QUEUE; slot++) begin
      next_valid[slot]  = queue_valid[slot];
      next_tag[slot]    = queue_tag[slot];
      next_tile[slot]   = queue_tile[slot];
      next_pass[slot]   = queue_pass[slot];
      next_count[slot]  = queue_count[slot];
      next_sum[slot]    = queue_sum[slot];
      next_weight[slot] = queue_weight[slot];
    end
    next_out_index = out_take ? out_index + 6'd1 : out_index;

    // pop
    if (head_done) begin
      for (int slot = 0; slot < QUEUE - 1; slot++) begin
        next_valid[slot]  = next_valid[slot+1];
        next_tag[slot]    = next_tag[slot+1];
        next_tile[slot]   = next_tile[slot+1];
        next_pass[slot]   = next_pass[slot+1];
        next_count[slot]  = next_count[slot+1];
        next_sum[slot]    = next_sum[slot+1];
        next_weight[slot] = next_weight[slot+1];
      end
      next_valid[QUEUE-1] = 1'b0;
      next_out_index = 6'd0;
    end

    // push
    placed = 1'b0;
    for (int slot = 0; slot < QUEUE; slot++) begin
      if (in_complete && !placed && !next_valid[slot]) begin
        placed            = 1'b1;
        next_valid[slot]  = 1'b1;
        next_tag[slot]    = tag_now;
        next_tile[slot]   = tile_now;
        next_pass[slot]   = pass_now;
        next_count[slot]  = count_now;
        next_sum[slot]    = sum_now;
        next_weight[slot] = weight_now;
      end
    end

    // A drop removes its passes, and the queue closes up behind them
    if (drop_valid) begin
      if (next_valid[0] && (next_tag[0] == drop_tag)) begin
        next_out_index = 6'd0;
      end
      for (int pass_slot = 0; pass_slot < QUEUE; pass_slot++) begin
        if (next_valid[pass_slot] && (next_tag[pass_slot] == drop_tag)) begin
          next_valid[pass_slot] = 1'b0;
        end
      end
      for (int round = 0; round < QUEUE - 1; round++) begin
        for (int slot = 0; slot < QUEUE - 1; slot++) begin
          if (!next_valid[slot] && next_valid[slot+1]) begin
            next_valid[slot]   = 1'b1;
            next_tag[slot]     = next_tag[slot+1];
            next_tile[slot]    = next_tile[slot+1];
            next_pass[slot]    = next_pass[slot+1];
            next_count[slot]   = next_count[slot+1];
            next_sum[slot]     = next_sum[slot+1];
            next_weight[slot]  = next_weight[slot+1];
            next_valid[slot+1] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < QUEUE; slot++) queue_valid[slot] <= 1'b0;
      out_index <= 6'd0;
    end else begin
      for (int slot = 0; slot < QUEUE; slot++) begin
        queue_valid[slot]  <= next_valid[slot];
        queue_tag[slot]    <= next_tag[slot];
        queue_tile[slot]   <= next_tile[slot];
        queue_pass[slot]   <= next_pass[slot];
        queue_count[slot]  <= next_count[slot];
        queue_sum[slot]    <= next_sum[slot];
        queue_weight[slot] <= next_weight[slot];
      end
      out_index <= next_out_index;
    end
    if (in_live) begin
      fill_sum    <= sum_now;
      fill_weight <= weight_now;
      fill_tag    <= tag_now;
      fill_tile   <= tile_now;
      fill_pass   <= pass_now;
      fill_count  <= count_now;
    end
  end

  // Invariants of the pass bookkeeping, checked to the bounded depth. They are
  // not enough for an induction of this harness, which also needs the
  // reference queue tied to the buffers.
  wire [1:0] stage_claims = {1'b0, stage_valid[0] && stage_claim[0]} +
      {1'b0, stage_valid[1] && stage_claim[1]};
  wire pass_opening_queued = (stage_valid[0] && stage_claim[0] && (stage_beat[0][1:0] == pass_tag)) ||
      (stage_valid[1] && stage_claim[1] && (stage_beat[1][1:0] == pass_tag));
  function automatic logic completion_queued(input logic [1:0] tag);
    completion_queued = (dut.add_valid_reg && dut.add_complete_reg && (dut.add_tag_reg == tag));
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage_valid[stage] && stage_beat[stage][20] && (stage_beat[stage][1:0] == tag) &&
          ({1'b0, stage_beat[stage][26:21]} == stage_beat[stage][18:12] - 7'd1)) begin
        completion_queued = 1'b1;
      end
    end
  endfunction

  wire [1:0] free_buffers = {1'b0, dut.state_reg[0] == 2'd0} + {1'b0, dut.state_reg[1] == 2'd0};

  always_comb begin
    if (rst_n) begin
      claims_in_flight : assert (dut.pending_reg == {2'd0, stage_claims});
      claims_covered : assert (free_buffers >= stage_claims);
      if (dut.add_valid_reg) begin
        add_on_busy_buffer :
        assert ((dut.state_reg[dut.add_entry_reg[6]] != 2'd0) &&
                                     (dut.tag_reg[dut.add_entry_reg[6]] == dut.add_tag_reg));
      end
      if (dut.state_reg[0] == 2'd1) begin
        filling_has_pass0 :
        assert ((pass_open && (pass_tag == dut.tag_reg[0])) || completion_queued(dut.tag_reg[0]));
      end
      if (dut.state_reg[1] == 2'd1) begin
        filling_has_pass1 :
        assert ((pass_open && (pass_tag == dut.tag_reg[1])) || completion_queued(dut.tag_reg[1]));
      end
      one_filling : assert (!((dut.state_reg[0] == 2'd1) && (dut.state_reg[1] == 2'd1)));
      if (pass_open && !pass_opening_queued) begin
        open_pass_has_buffer :
        assert ((dut.state_reg[dut.fill_buffer_reg] == 2'd1) &&
                                       (dut.tag_reg[dut.fill_buffer_reg] == pass_tag));
      end
      if (in_valid && !in_opening) begin
        beat_on_filling_buffer :
        assert ((dut.state_reg[dut.fill_buffer_reg] == 2'd1) &&
                                         (dut.tag_reg[dut.fill_buffer_reg] == in_tag));
      end
    end
  end


  // Strengthening invariants. Every beat in the stages follows the one ahead
  // of it in its pass, the last beat the accumulator took (last_*) stands at
  // the head of that chain, and the reference passes match the buffers.
  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_FILL = 2'd1;
  localparam logic [1:0] STATE_DONE = 2'd2;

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

  // Beat fields in the stages
  function automatic logic [1:0] beat_tag(input logic [BEAT_W-1:0] beat);
    beat_tag = beat[1:0];
  endfunction
  function automatic logic [16:0] beat_context(input logic [BEAT_W-1:0] beat);
    beat_context = beat[18:2];
  endfunction
  function automatic logic beat_end(input logic [BEAT_W-1:0] beat);
    beat_end = ({1'b0, beat[26:21]} == beat[18:12] - 7'd1);
  endfunction
  function automatic logic beat_opens(input logic [BEAT_W-1:0] beat);
    beat_opens = beat[19] && (beat[26:21] == 6'd0);
  endfunction

  // A beat that does not open a pass follows the one before it: the next
  // index of the same block, or index 0 of a later group after a block end.
  function automatic logic follows(input logic [16:0] previous_context, input logic previous_first,
                                   input logic previous_last_group,
                                   input logic [5:0] previous_index, input logic [BEAT_W-1:0] beat);
    logic previous_end;
    previous_end = ({1'b0, previous_index} == previous_context[16:10] - 7'd1);
    follows = (beat_context(beat) == previous_context) &&
        (previous_end ? (!previous_last_group && !beat[19] && (beat[26:21] == 6'd0)) :
         ((beat[19] == previous_first) && (beat[20] == previous_last_group) &&
          (beat[26:21] == previous_index + 6'd1)));
  endfunction

  wire filling = (dut.state_reg[dut.fill_buffer_reg] == STATE_FILL);
  wire [1:0] fill_owner = dut.tag_reg[dut.fill_buffer_reg];
  wire [16:0] fill_context = {
    dut.count_reg[dut.fill_buffer_reg],
    dut.pass_reg[dut.fill_buffer_reg],
    dut.tile_reg[dut.fill_buffer_reg]
  };
  wire last_end = ({1'b0, last_index} == dut.count_reg[dut.fill_buffer_reg] - 7'd1);
  wire last_complete = last_end && last_last_group;
  wire add_complete = dut.add_valid_reg && dut.add_complete_reg;

  // The watched index was written in this pass, before or by the last beat
  wire written_before_last = last_first ? (watched_index < last_index) :
      ({1'b0, watched_index} < fill_count);
  wire written_with_last = last_first ? (watched_index <= last_index) :
      ({1'b0, watched_index} < fill_count);

  // The most recent beat of the pass at the front
  wire stage0_valid = stage_valid[0];
  wire [BEAT_W-1:0] stage0_beat = stage_beat[0];
  wire latest_in_stage = stage0_valid || in_valid;
  wire [BEAT_W-1:0] latest_beat = stage0_valid ? stage0_beat : in_beat;
  wire latest_exists = latest_in_stage || filling;
  wire [16:0] latest_context = latest_in_stage ? beat_context(latest_beat) : fill_context;
  wire [1:0] latest_tag = latest_in_stage ? beat_tag(latest_beat) : fill_owner;
  wire latest_first = latest_in_stage ? latest_beat[19] : last_first;
  wire latest_last_group = latest_in_stage ? latest_beat[20] : last_last_group;
  wire [5:0] latest_index = latest_in_stage ? latest_beat[26:21] : last_index;
  wire latest_end = latest_in_stage ? beat_end(latest_beat) : last_end;
  wire [16:0] pass_context = {pass_count, pass_pass, pass_tile};
  wire [16:0] block_context = {block_count, block_pass, block_tile};

  wire [1:0] stage0_tag = beat_tag(stage0_beat);
  wire input_follows_last = follows(fill_context, last_first, last_last_group, last_index, in_beat);
  wire stage0_follows_input = follows(
      beat_context(in_beat), in_first_group, in_last_group, in_index, stage0_beat
  );
  wire stage0_follows_last = follows(
      fill_context, last_first, last_last_group, last_index, stage0_beat
  );

  always_comb begin
    if (rst_n) begin
      // Buffers: the oldest is busy whenever one is, and only the newer one fills
      buffer_order :
      assert (
          ((dut.state_reg[dut.oldest_reg] == STATE_FREE) &&
           (dut.state_reg[!dut.oldest_reg] == STATE_FREE)) ||
          (((dut.state_reg[dut.oldest_reg] == STATE_FILL)) &&
           (dut.state_reg[!dut.oldest_reg] == STATE_FREE)) ||
          ((dut.state_reg[dut.oldest_reg] == STATE_DONE) &&
           (dut.state_reg[!dut.oldest_reg] != 2'd3)));
      fill_buffer_fills :
      assert (((dut.state_reg[0] != STATE_FILL) || !dut.fill_buffer_reg) &&
              ((dut.state_reg[1] != STATE_FILL) || dut.fill_buffer_reg));
      acc_free_matches : assert (acc_free == ({2'd0, free_buffers} > dut.pending_reg));

      // The add stage holds the last beat taken, on the filling buffer
      if (dut.add_valid_reg) begin
        add_holds_last :
        assert (filling && (dut.add_entry_reg == {dut.fill_buffer_reg, last_index}) &&
                (dut.add_tag_reg == fill_owner) && (dut.add_first_reg == last_first) &&
                (dut.add_complete_reg == last_complete));
      end
      if (filling) begin
        fill_matches_reference :
        assert ((fill_tag == fill_owner) && ({fill_count, fill_pass, fill_tile} == fill_context) &&
                ({1'b0, last_index} < fill_count) && (!last_complete || add_complete));
      end

      // Pass order through the stages
      if (in_valid && !in_opening) begin
        beat_follows_last : assert (filling && (fill_owner == in_tag) && input_follows_last);
      end
      if (in_valid && in_opening) begin
        opening_after_complete : assert (!filling || last_complete);
      end
      if (stage0_valid && !beat_opens(stage0_beat)) begin
        if (in_valid) begin
          stage_follows_stage : assert ((stage0_tag == in_tag) && stage0_follows_input);
        end else begin
          stage_follows_last :
          assert (filling && (fill_owner == stage0_tag) && stage0_follows_last);
        end
      end
      if (stage0_valid && beat_opens(stage0_beat)) begin
        stage_opening_after_complete :
        assert (in_valid ? (in_last_group && in_last) : (!filling || last_complete));
      end
      if (pass_open) begin
        front_follows_latest :
        assert (latest_exists && (latest_tag == pass_tag) && (latest_context == pass_context) &&
                !(latest_end && latest_last_group));
        if (block_open) begin
          block_follows_latest :
          assert ((block_tag == pass_tag) && (block_context == pass_context) && !latest_end &&
                  (latest_index + 6'd1 == next_index) && (latest_first == block_first_group) &&
                  (latest_last_group == block_last_group));
        end else begin
          between_blocks : assert (latest_end);
        end
      end else begin
        closed_pass_complete :
        assert (!block_open && (!latest_exists || (latest_end && latest_last_group)));
      end
    end
  end

  // Block sizes stay as the front sent them
`ifdef COUNT_MAX
  localparam logic [6:0] COUNT_LIMIT = 7'(`COUNT_MAX);
`else
  localparam logic [6:0] COUNT_LIMIT = 7'd64;
`endif

  function automatic logic count_fits(input logic [6:0] count);
    count_fits = (count != 7'd0) && (count <= COUNT_LIMIT);
  endfunction

  wire buffer0_fits = (dut.state_reg[0] == STATE_FREE) || count_fits(dut.count_reg[0]);
  wire buffer1_fits = (dut.state_reg[1] == STATE_FREE) || count_fits(dut.count_reg[1]);
  wire [6:0] stage0_count = stage0_beat[18:12];
  wire [5:0] stage0_index = stage0_beat[26:21];
  wire stage0_fits = count_fits(stage0_count) && ({1'b0, stage0_index} < stage0_count);

  always_comb begin
    if (rst_n) begin
      buffer_count_fits : assert (buffer0_fits && buffer1_fits);
      if (stage0_valid) begin
        stage_count_fits : assert (stage0_fits);
      end
      if (in_valid) begin
        input_count_fits : assert (count_fits(in_count) && ({1'b0, in_index} < in_count));
      end
      if (pass_open) begin
        pass_count_fits : assert (count_fits(pass_count));
      end
    end
  end

  // Reference passes against the buffers. The head can have left its buffer
  // with its last output still in the drain register (tail). The others sit
  // in complete buffers, oldest first, and the newest may still be filling
  // with its last add in flight.
  wire [1:0] done_buffers = {1'b0, dut.state_reg[0] == STATE_DONE} +
      {1'b0, dut.state_reg[1] == STATE_DONE};
  wire [1:0] queued = {1'b0, queue_valid[0]} + {1'b0, queue_valid[1]} + {1'b0, queue_valid[2]};
  wire tail = sm_valid && queue_valid[0] && ({1'b0, out_index} == queue_count[0] - 7'd1);

  // The weight store is written by first groups only
  function automatic logic [15:0] committed_weight(input logic buffer);
    if (dut.add_valid_reg && dut.add_first_reg &&
        (dut.add_entry_reg == {buffer, watched_index})) begin
      committed_weight = dut.add_weight_reg;
    end else begin
      committed_weight = dut.weight_mem[{buffer, watched_index}];
    end
  endfunction

  function automatic logic [`DWD_SUM_W-1:0] committed(input logic buffer);
    if (dut.add_valid_reg && (dut.add_entry_reg == {buffer, watched_index})) begin
      committed = dut.add_result;
    end else begin
      committed = dut.entry_mem[{buffer, watched_index}];
    end
  endfunction

  always_comb begin
    if (rst_n) begin
      queue_packed :
      assert ((!queue_valid[1] || queue_valid[0]) && (!queue_valid[2] || queue_valid[1]));
      queue_length : assert (queued == {1'b0, tail} + done_buffers + {1'b0, add_complete});
      if (queue_valid[0]) begin
        out_index_in_pass : assert ({1'b0, out_index} < queue_count[0]);
        drain_index_matches :
        assert (dut.drain_index_reg == (tail ? 6'd0 : out_index + {5'd0, sm_valid}));
      end else begin
        queue_empty_idle :
        assert ((out_index == 6'd0) && !sm_valid && (dut.drain_index_reg == 6'd0));
      end
      if (sm_valid) begin
        drain_register_holds_head :
        assert (
            (sm_tag == queue_tag[0]) && (sm_beam == {queue_pass[0], 2'b00}) &&
            (sm_sample == {queue_tile[0], out_index}) &&
            ((out_index != watched_index) ||
             ((sm_data == queue_sum[0]) && (sm_weight == queue_weight[0]))));
      end
      // The filling pass's sum once its first group has passed the index
      if (filling && written_with_last) begin
        fill_sum_matches : assert (fill_sum == committed(dut.fill_buffer_reg));
        fill_weight_matches : assert (fill_weight == committed_weight(dut.fill_buffer_reg));
      end
      weight_write_with_first :
      assert (dut.first_write_reg == (dut.add_valid_reg && dut.add_first_reg));
    end
  end

  for (genvar slot = 0; slot < QUEUE; slot++) begin : g_slot
    wire position = (slot != 0) && !(tail && (slot == 1));
    wire buffer = position ? !dut.oldest_reg : dut.oldest_reg;

    always_comb begin
      if (rst_n && queue_valid[slot] && !(tail && (slot == 0))) begin
        queued_in_buffer :
        assert ((dut.tag_reg[buffer] == queue_tag[slot]) &&
                (dut.tile_reg[buffer] == queue_tile[slot]) &&
                (dut.pass_reg[buffer] == queue_pass[slot]) &&
                (dut.count_reg[buffer] == queue_count[slot]) &&
                ((dut.state_reg[buffer] == STATE_DONE) ||
                 ((dut.state_reg[buffer] == STATE_FILL) && add_complete)));
        if ({1'b0, watched_index} < queue_count[slot]) begin
          queued_sum : assert (queue_sum[slot] == committed(buffer));
          queued_weight : assert (queue_weight[slot] == committed_weight(buffer));
        end
      end
    end
  end

  // The forwarding checker's entry is the watched index of a free buffer
  wire [6:0] checked_entry = dut.u_internal.watched_entry;

  always_comb begin
    if (rst_n) begin
      assume (checked_entry[5:0] == watched_index);
      if (dut.u_internal.written) begin
        latest_in_memory : assert (dut.u_internal.latest == dut.entry_mem[checked_entry]);
      end
      if (filling && (dut.fill_buffer_reg == checked_entry[6]) &&
          (written_before_last || (written_with_last && !dut.add_valid_reg))) begin
        first_group_wrote : assert (dut.u_internal.written);
      end
    end
  end

  // Drain handshake
  logic past_stall;
  localparam integer PAYLOAD_W = 2 + 4 + 14 + 1 + `DWD_SUM_W + 16;

  logic [PAYLOAD_W-1:0] past_payload;
  wire  [PAYLOAD_W-1:0] payload = {sm_tag, sm_beam, sm_sample, sm_line_last, sm_data, sm_weight};

  always_ff @(posedge clk) begin
    past_stall   <= rst_n && sm_valid && !sm_ready && !(drop_valid && (drop_tag == sm_tag));
    past_payload <= payload;
  end

  always_comb begin
    if (rst_n && past_stall) begin
      drain_valid_holds : assert (sm_valid);
      drain_payload_holds : assert (payload == past_payload);
    end
  end

`ifdef COVER
  // Every antecedent above is reached, a forwarded read and a drop of the
  // draining pass included
  always_comb begin
    if (rst_n) begin
      cover_forwarded_read :
      cover (dut.forward && dut.take && !in_first_group &&
                                    (dut.read_entry == dut.u_internal.watched_entry));
      cover_later_group :
      cover (dut.add_valid_reg && !dut.add_first_reg &&
                                 (dut.add_entry_reg == dut.u_internal.watched_entry));
      cover_first_group : cover (dut.add_valid_reg && dut.add_first_reg);
      cover_acc_free : cover (acc_free && (free_buffers == 2'd1));
      cover_opening : cover (dut.opening);
      cover_complete_two_groups : cover (in_complete && !in_first_group);
      cover_drain_watched : cover (out_take && (out_index == watched_index) && (out_index != 6'd0));
      cover_third_pass_waits : cover (queue_valid[QUEUE-1]);
      cover_drop_in_drain :
      cover (drop_valid && queue_valid[0] && (queue_tag[0] == drop_tag) && (out_index != 6'd0));
      cover_stall : cover (past_stall);
      cover_open_pass : cover (pass_open && !pass_opening_queued);
      cover_fill_state1 : cover (dut.state_reg[1] == 2'd1);
      cover_later_beat : cover (in_valid && !in_opening);
      cover_later_group_other_weight :
      cover (in_watched && !in_first_group && (in_weight != fill_weight));

      // and those of the induction invariants
      cover_tail_waits : cover (tail && queue_valid[1]);
      cover_tail_slot1_filling : cover (tail && queue_valid[1] && add_complete);
      cover_head_filling :
      cover (queue_valid[0] && !tail && add_complete && ({1'b0, watched_index} < queue_count[0]));
      cover_drain_register_mid_pass :
      cover (sm_valid && !tail && (out_index == watched_index) && (out_index != 6'd0));
      cover_third_pass_sum : cover (queue_valid[2] && ({1'b0, watched_index} < queue_count[2]));
      cover_fill_sum : cover (filling && written_with_last && !last_first && !dut.add_valid_reg);
      cover_first_group_wrote :
      cover (filling && (dut.fill_buffer_reg == checked_entry[6]) &&
                                       written_before_last && dut.add_valid_reg);
      cover_stage_follows_stage :
      cover (stage0_valid && !beat_opens(
          stage0_beat
      ) && in_valid && !in_opening && !in_first_group);
      cover_stage_follows_last :
      cover (stage0_valid && !beat_opens(
          stage0_beat
      ) && !in_valid && beat_end(
          stage0_beat
      ) && !stage0_beat[19]);
      cover_stage_opening_behind : cover (stage0_valid && beat_opens(stage0_beat) && in_valid);
      cover_opening_on_completing : cover (in_valid && in_opening && filling && last_complete);
      cover_between_blocks : cover (pass_open && !block_open && latest_exists && !latest_in_stage);
      cover_block_in_later_group : cover (pass_open && block_open && !block_first_group);
      cover_closed_behind_complete : cover (!pass_open && latest_in_stage);
      cover_two_claims : cover (stage_claims == 2'd2);
    end
  end
`endif

endmodule
