// Span conversion ahead of the delay steppers. It holds a window of two
// blocks, the one being stepped and the next, and every pair walks its own
// spans through both, so conversion runs a block ahead also across events. In
// each cycle every unit converts one span of its own pairs, the one with the
// earliest start among those whose rounds are in and whose queue has room. A
// drop removes the tag's blocks from the window at once, and conversions
// still in flight for them come back marked dead.
module dwd_span_scheduler #(
    parameter integer LANES  = 16,
    parameter integer UNITS  = 8,
    parameter integer SLOT_W = 4,
    parameter integer DEPTH  = 4,
    parameter integer SLOTS  = 4,
    parameter integer EXT    = 8,
    parameter integer INFO_W = 13
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] dropped,

    // Blocks from the planner, in walk order
    input  wire                     blk_valid,
    output wire                     blk_ready,
    input  wire [             33:0] blk_context,
    input  wire [              4:0] blk_last_round,
    input  wire [7*LANES*UNITS-1:0] blk_codes,

    // Anchor rounds and span conversion
    input  wire                    round_done,
    output reg  [             4:0] slot_release,
    output reg  [       UNITS-1:0] conv_valid,
    output reg  [SLOT_W*UNITS-1:0] conv_start_slot,
    output reg  [SLOT_W*UNITS-1:0] conv_end_slot,
    output reg  [     4*UNITS-1:0] conv_lane,
    output reg  [     3*UNITS-1:0] conv_shift,
    output reg  [INFO_W*UNITS-1:0] conv_info,
    input  wire [       UNITS-1:0] conv_out_valid,
    input  wire [INFO_W*UNITS-1:0] conv_out_info,

    // Results for the span queues, one per unit
    output wire [        UNITS-1:0] push_valid,
    output reg  [      4*UNITS-1:0] push_lane,
    output reg  [      7*UNITS-1:0] push_end,
    output reg  [      2*UNITS-1:0] push_tag,
    output reg  [        UNITS-1:0] push_dead,
    input  wire [  LANES*UNITS-1:0] queue_pop,
    input  wire [3*LANES*UNITS-1:0] queue_count,

    // Extensions of the near-span store, lent to one pair each
    output reg  [  SLOTS*UNITS-1:0] lent,
    output reg  [4*SLOTS*UNITS-1:0] owner,
    input  wire [  SLOTS*UNITS-1:0] ext_empty,

    // Window for the steppers: the oldest block and the one behind it
    output wire        head_valid,
    output wire [33:0] head_context,
    output wire        next_valid,
    output wire [33:0] next_context,
    input  wire        head_done,

    // Tags with work here
    output reg [3:0] tag_busy
);

  `include "dwd_build.vh"
  `include "dwd_focus_anchors.vh"

  localparam [6:0] TILE_INDEX = 7'd64;
  localparam integer CLAIM_W = 4;
  localparam [CLAIM_W-1:0] OWN_ROOM = DEPTH[CLAIM_W-1:0];
  localparam [7:0] KEY_NONE = 8'hFF;

  // Window of two blocks
  reg [1:0] count_reg;
  reg head_reg;
  reg [33:0] context_reg[0:1];
  reg [7*PAIRS-1:0] codes_reg[0:1];
  reg [4:0] last_round_reg[0:1];
  reg [7:0] base_reg[0:1];
  reg [1:0] released_reg;
  reg [7:0] next_base_reg;
  reg [7:0] rounds_done_reg;

  wire tail_index = !head_reg;
  wire have_head = (count_reg != 2'd0);
  wire have_next = (count_reg == 2'd2);
  wire head_tag_dead = dropped[context_reg[head_reg][1:0]];
  wire next_tag_dead = dropped[context_reg[tail_index][1:0]];
  wire head_dies = have_head && head_tag_dead;
  wire next_dies = have_next && next_tag_dead;

  // A dead block leaves at once. A block arriving dead never enters, and
  // intake waits a cycle while a block leaves.
  wire head_leaves = head_dies || (have_head && head_done);
  wire window_moves = head_leaves || next_dies;
  wire intake_take = blk_valid && !window_moves && (count_reg != 2'd2);
  wire intake_dead = intake_take && dropped[blk_context[1:0]];
  wire intake_push = intake_take && !intake_dead;

  assign blk_ready = !window_moves && (count_reg != 2'd2);
  assign head_valid = have_head && !head_tag_dead;
  assign head_context = context_reg[head_reg];
  assign next_valid = have_next && !next_tag_dead;
  assign next_context = context_reg[tail_index];

  wire [7:0] head_ready_rounds = rounds_done_reg - base_reg[head_reg];
  wire [7:0] next_ready_rounds = rounds_done_reg - base_reg[tail_index];

  // Every round of the oldest block is in, for the stepper's monitor
  wire head_rounds_in = have_head && !head_ready_rounds[7] &&
      (head_ready_rounds > {3'd0, last_round_reg[head_reg]});

  // Per pair: block (0 head, 1 next), rank and start of the next span to
  // convert, and queue entries claimed (queued or in flight)
  reg [PAIRS-1:0] ahead_reg;
  reg [4:0] rank_reg[0:PAIRS-1];
  reg [6:0] position_reg[0:PAIRS-1];
  reg [CLAIM_W-1:0] claims_reg[0:PAIRS-1];

  // A pair holding an extension has room for EXT more spans, as long as the
  // spans in flight and in the extension stay within EXT beyond what its own
  // queue holds, because a result goes to the extension once that holds any.
  // A near pair whose own queue is claimed in full may take a free one of its
  // unit.
  reg [PAIRS-1:0] pair_lent;
  reg [UNITS-1:0] unit_free;
  integer v;
  integer w;

  always @* begin
    for (v = 0; v < UNITS; v = v + 1) begin
      unit_free[v] = (lent[SLOTS*v+:SLOTS] != {SLOTS{1'b1}});
      for (w = 0; w < LANES; w = w + 1) begin
        pair_lent[UNITS*w+v] = 1'b0;
      end
      for (w = 0; w < SLOTS; w = w + 1) begin
        if (lent[SLOTS*v+w]) begin
          pair_lent[UNITS*owner[4*(SLOTS*v+w)+:LANE_W]+v] = 1'b1;
        end
      end
    end
  end

  reg [PAIRS-1:0] eligible;
  reg [PAIRS-1:0] head_finished;
  reg [7:0] pair_key[0:PAIRS-1];
  reg [7:0] pair_key_reg[0:PAIRS-1];
  reg [PAIRS-1:0] pair_issue;
  reg [6:0] pair_code[0:PAIRS-1];
  reg [4:0] pair_start_round[0:PAIRS-1];
  reg [4:0] pair_end_round[0:PAIRS-1];
  integer p;

  always @* begin
    for (p = 0; p < PAIRS; p = p + 1) begin
      pair_code[p] = ahead_reg[p] ? codes_reg[tail_index][7*p+:7] : codes_reg[head_reg][7*p+:7];
      // Near pairs keep rank 0 in round 0 and rank r in round r + 2, normal
      // pairs rank r in round r, so the two rounds of a span differ in parity
      if (pair_code[p] > TILE_INDEX) begin
        pair_start_round[p] = rank_reg[p];
        pair_end_round[p]   = rank_reg[p] + 5'd1;
      end else begin
        pair_start_round[p] = (rank_reg[p] == 5'd0) ? 5'd0 : rank_reg[p] + 5'd2;
        pair_end_round[p]   = rank_reg[p] + 5'd3;
      end
      head_finished[p] = ahead_reg[p] || (position_reg[p] >= context_reg[head_reg][22:16]);
      eligible[p] = (pair_lent[p] ?
          (claims_reg[p] < EXT[CLAIM_W-1:0] + {1'b0, queue_count[3*p+:3]}) :
          ((claims_reg[p] != OWN_ROOM) || (unit_free[p%UNITS] && (pair_code[p] <= TILE_INDEX)))) &&
          (ahead_reg[p] ?
          (next_valid && (position_reg[p] < context_reg[tail_index][22:16]) &&
          !next_ready_rounds[7] && (next_ready_rounds > {3'd0, pair_end_round[p]})) :
          (head_valid && (position_reg[p] < context_reg[head_reg][22:16]) &&
          !head_ready_rounds[7] && (head_ready_rounds > {3'd0, pair_end_round[p]})));
      pair_key[p] = eligible[p] ? {ahead_reg[p], position_reg[p]} : KEY_NONE;
    end
  end

  // Every unit picks the lane of its earliest eligible span, from keys
  // registered a cycle before. The pair issuing now and the one issued a
  // cycle ago are left out, because their keys are older than their last
  // conversion and a second pick of them would mostly be lost. Eligibility
  // is taken again at the issue, from the state of that cycle.
  always @(posedge clk) begin
    for (p = 0; p < PAIRS; p = p + 1) begin
      pair_key_reg[p] <= pair_issue[p] ? KEY_NONE : pair_key[p];
    end
  end

  reg [7:0] unit_best[0:UNITS-1];
  reg [3:0] unit_lane[0:UNITS-1];
  reg [UNITS-1:0] pick_valid_reg;
  reg [3:0] pick_lane_reg[0:UNITS-1];
  integer l;
  integer u;

  always @* begin
    for (u = 0; u < UNITS; u = u + 1) begin
      unit_best[u] = KEY_NONE;
      unit_lane[u] = 4'd0;
      for (l = 0; l < LANES; l = l + 1) begin
        if ((pair_key_reg[l*UNITS+u] < unit_best[u]) &&
            !(pick_valid_reg[u] && (pick_lane_reg[u] == l[3:0]))) begin
          unit_best[u] = pair_key_reg[l*UNITS+u];
          unit_lane[u] = l[3:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (u = 0; u < UNITS; u = u + 1) begin
      if (!rst_n) begin
        pick_valid_reg[u] <= 1'b0;
      end else begin
        pick_valid_reg[u] <= (unit_best[u] != KEY_NONE);
      end
      pick_lane_reg[u] <= unit_lane[u];
    end
  end

  // Conversion of each unit's picked pair
  reg [UNITS-1:0] unit_take;
  reg [UNITS-1:0] unit_ahead;
  reg [6:0] unit_next[0:UNITS-1];
  reg [6:0] unit_length[0:UNITS-1];
  reg [2:0] unit_shift[0:UNITS-1];
  reg [7:0] unit_base[0:UNITS-1];
  reg [4:0] unit_start_round[0:UNITS-1];
  reg [4:0] unit_end_round[0:UNITS-1];
  reg [1:0] unit_tag[0:UNITS-1];
  integer b;

  always @* begin
    for (u = 0; u < UNITS; u = u + 1) begin
      unit_take[u] = pick_valid_reg[u] && eligible[UNITS*pick_lane_reg[u][LANE_W-1:0]+u];
      unit_ahead[u] = ahead_reg[UNITS*pick_lane_reg[u][LANE_W-1:0]+u];
      unit_next[u] = anchor_position(
        pair_code[UNITS*pick_lane_reg[u][LANE_W-1:0]+u],
        rank_reg[UNITS*pick_lane_reg[u][LANE_W-1:0]+u] + 5'd1
      );
      unit_length[u] = unit_next[u] - position_reg[UNITS*pick_lane_reg[u][LANE_W-1:0]+u];
      unit_base[u] = unit_ahead[u] ? base_reg[tail_index] : base_reg[head_reg];
      unit_tag[u] = unit_ahead[u] ? context_reg[tail_index][1:0] : context_reg[head_reg][1:0];
      unit_start_round[u] = pair_start_round[UNITS*pick_lane_reg[u][LANE_W-1:0]+u];
      unit_end_round[u] = pair_end_round[UNITS*pick_lane_reg[u][LANE_W-1:0]+u];
      unit_shift[u] = 3'd0;
      for (b = 1; b < 6; b = b + 1) begin
        if (unit_length[u][b]) begin
          unit_shift[u] = b[2:0];
        end
      end
    end
  end

  // The converter carries the span's lane, tag and end back with its result
  always @(posedge clk) begin
    for (u = 0; u < UNITS; u = u + 1) begin
      if (!rst_n) begin
        conv_valid[u] <= 1'b0;
      end else begin
        conv_valid[u] <= unit_take[u];
      end
      conv_lane[4*u+:4] <= pick_lane_reg[u];
      conv_info[INFO_W*u+:INFO_W] <= {unit_next[u], unit_tag[u], pick_lane_reg[u]};
      conv_start_slot[SLOT_W*u+:SLOT_W] <= unit_base[u][SLOT_W-1:0] +
          unit_start_round[u][SLOT_W-1:0];
      conv_end_slot[SLOT_W*u+:SLOT_W] <= unit_base[u][SLOT_W-1:0] + unit_end_round[u][SLOT_W-1:0];
      conv_shift[3*u+:3] <= unit_shift[u];
    end
  end

  // Pair walk. A block that leaves takes the pairs still in it back to the
  // start of the next one, and a pair that has converted its last span of the
  // oldest block moves on to the next block.

  always @* begin
    pair_issue = {PAIRS{1'b0}};
    for (u = 0; u < UNITS; u = u + 1) begin
      pair_issue[UNITS*pick_lane_reg[u][LANE_W-1:0]+u] = unit_take[u];
    end
  end

  // A pair still in the block that leaves, or in the block behind it when
  // that one dies, starts over. A conversion issued in that cycle belongs to
  // the dead block and comes back dead.
  reg [PAIRS-1:0] pair_restart;

  always @* begin
    for (p = 0; p < PAIRS; p = p + 1) begin
      pair_restart[p] = (head_leaves && !ahead_reg[p]) || (next_dies && ahead_reg[p]);
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (!rst_n) begin
        ahead_reg[p]    <= 1'b0;
        rank_reg[p]     <= 5'd0;
        position_reg[p] <= 7'd0;
      end else begin
        if (pair_restart[p]) begin
          rank_reg[p]     <= 5'd0;
          position_reg[p] <= 7'd0;
        end else if (pair_issue[p]) begin
          rank_reg[p]     <= rank_reg[p] + 5'd1;
          position_reg[p] <= unit_next[p%UNITS];
        end else if (!ahead_reg[p] && have_head &&
                     (position_reg[p] >= context_reg[head_reg][22:16])) begin
          rank_reg[p]     <= 5'd0;
          position_reg[p] <= 7'd0;
        end
        if (head_leaves) begin
          ahead_reg[p] <= 1'b0;
        end else if (!ahead_reg[p] && !pair_issue[p] && have_head &&
                     (position_reg[p] >= context_reg[head_reg][22:16])) begin
          ahead_reg[p] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (!rst_n) begin
        claims_reg[p] <= {CLAIM_W{1'b0}};
      end else begin
        claims_reg[p] <= claims_reg[p] + {{(CLAIM_W - 1) {1'b0}}, pair_issue[p]} -
            {{(CLAIM_W - 1) {1'b0}}, queue_pop[p]};
      end
    end
  end

  // Lending. A pair that issues past its own queue takes the unit's lowest
  // free extension. An extension comes back once it is empty and its pair's
  // claims fit the pair's own queue with room to spare, so no span in flight
  // can still need it.
  reg [SLOTS-1:0] lend_pick[0:UNITS-1];
  reg [SLOTS-1:0] give_back[0:UNITS-1];
  reg lend_found;

  always @* begin
    for (v = 0; v < UNITS; v = v + 1) begin
      lend_found = 1'b0;
      for (w = 0; w < SLOTS; w = w + 1) begin
        lend_pick[v][w] = 1'b0;
        if (!lent[SLOTS*v+w] && !lend_found) begin
          lend_pick[v][w] = unit_take[v] && !pair_lent[UNITS*pick_lane_reg[v][LANE_W-1:0]+v] &&
              (claims_reg[UNITS*pick_lane_reg[v][LANE_W-1:0]+v] == OWN_ROOM);
          lend_found = 1'b1;
        end
        give_back[v][w] = lent[SLOTS*v+w] && ext_empty[SLOTS*v+w] &&
            (claims_reg[UNITS*owner[4*(SLOTS*v+w)+:LANE_W]+v] < OWN_ROOM);
      end
    end
  end

  always @(posedge clk) begin
    for (v = 0; v < UNITS; v = v + 1) begin
      for (w = 0; w < SLOTS; w = w + 1) begin
        if (!rst_n) begin
          lent[SLOTS*v+w] <= 1'b0;
        end else if (lend_pick[v][w]) begin
          lent[SLOTS*v+w] <= 1'b1;
        end else if (give_back[v][w]) begin
          lent[SLOTS*v+w] <= 1'b0;
        end
        if (lend_pick[v][w]) begin
          owner[4*(SLOTS*v+w)+:4] <= pick_lane_reg[v];
        end
      end
    end
  end

  // Window and rounds. The rounds of the oldest block are freed once every
  // pair has converted it, or when it leaves. Rounds of a block behind it that
  // dies are owed until then, because the planner frees rounds in order.
  wire head_converted = have_head && (head_finished == {PAIRS{1'b1}});
  wire [4:0] head_rounds = last_round_reg[head_reg] + 5'd1;
  wire [4:0] next_rounds = last_round_reg[tail_index] + 5'd1;
  wire head_free = have_head && !released_reg[head_reg] && (head_converted || head_leaves);
  reg [7:0] owed_reg;
  reg [7:0] deferred_reg;
  wire head_released_now = have_head && (released_reg[head_reg] || head_free);
  wire [7:0] owed_add = (head_free ? {3'd0, head_rounds} + deferred_reg : 8'd0) +
      ((next_dies && head_released_now) ? {3'd0, next_rounds} : 8'd0) +
      (intake_dead ? {3'd0, blk_last_round} + 8'd1 : 8'd0);
  wire [7:0] owed_total = owed_reg + owed_add;
  wire [4:0] release_now = (owed_reg > 8'd31) ? 5'd31 : owed_reg[4:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg       <= 2'd0;
      head_reg        <= 1'b0;
      released_reg    <= 2'b00;
      next_base_reg   <= 8'd0;
      rounds_done_reg <= 8'd0;
      owed_reg        <= 8'd0;
      deferred_reg    <= 8'd0;
      slot_release    <= 5'd0;
    end else begin
      if (round_done) begin
        rounds_done_reg <= rounds_done_reg + 8'd1;
      end
      slot_release <= release_now;
      owed_reg <= owed_total - {3'd0, release_now};
      if (head_free) begin
        released_reg[head_reg] <= 1'b1;
        deferred_reg <= 8'd0;
      end
      if (next_dies && !head_released_now) begin
        deferred_reg <= deferred_reg + {3'd0, next_rounds};
      end
      if (intake_take) begin
        next_base_reg <= next_base_reg + {3'd0, blk_last_round} + 8'd1;
      end
      count_reg <= count_reg - {1'b0, head_leaves} - {1'b0, next_dies} + {1'b0, intake_push};
      if (head_leaves) begin
        head_reg <= !head_reg;
      end
      if (intake_push) begin
        released_reg[head_reg^(count_reg==2'd1)] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (intake_push) begin
      context_reg[head_reg^(count_reg==2'd1)]    <= blk_context;
      codes_reg[head_reg^(count_reg==2'd1)]      <= blk_codes;
      last_round_reg[head_reg^(count_reg==2'd1)] <= blk_last_round;
      base_reg[head_reg^(count_reg==2'd1)]       <= next_base_reg;
    end
  end

  // Conversions in flight per unit and tag. A tag with conversions in flight
  // stays busy, so a result is dead exactly when its tag is dropped. The
  // converters have no reset, and a result with nothing in flight is left.
  reg [3:0] flight_reg[0:UNITS-1][0:3];
  reg [3:0] unit_flight_reg[0:UNITS-1];
  reg [UNITS-1:0] unit_result;
  reg [1:0] result_tag[0:UNITS-1];
  reg [3:0] in_flight;
  reg flight_full;
  integer t;

  always @* begin
    in_flight   = 4'd0;
    flight_full = 1'b0;
    for (u = 0; u < UNITS; u = u + 1) begin
      result_tag[u]  = conv_out_info[INFO_W*u+4+:2];
      unit_result[u] = conv_out_valid[u] && (unit_flight_reg[u] != 4'd0);
      for (t = 0; t < 4; t = t + 1) begin
        if (flight_reg[u][t] != 4'd0) begin
          in_flight[t] = 1'b1;
        end
        if (flight_reg[u][t] == 4'hF) begin
          flight_full = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (u = 0; u < UNITS; u = u + 1) begin
      if (!rst_n) begin
        unit_flight_reg[u] <= 4'd0;
      end else begin
        unit_flight_reg[u] <= unit_flight_reg[u] + {3'd0, unit_take[u]} - {3'd0, unit_result[u]};
      end
      for (t = 0; t < 4; t = t + 1) begin
        if (!rst_n) begin
          flight_reg[u][t] <= 4'd0;
        end else begin
          flight_reg[u][t] <= flight_reg[u][t] +
              {3'd0, unit_take[u] && (unit_tag[u] == t[1:0])} -
              {3'd0, unit_result[u] && (result_tag[u] == t[1:0])};
        end
      end
    end
  end

  // Results go to the unit's pair in the lane they carry
  always @* begin
    for (u = 0; u < UNITS; u = u + 1) begin
      push_lane[4*u+:4] = conv_out_info[INFO_W*u+:4];
      push_end[7*u+:7] = conv_out_info[INFO_W*u+6+:7];
      push_tag[2*u+:2] = result_tag[u];
      push_dead[u] = dropped[result_tag[u]];
    end
  end

  assign push_valid = unit_result;

  // Tags with work: blocks in the window and conversions in flight

  always @* begin
    for (t = 0; t < 4; t = t + 1) begin
      tag_busy[t] = in_flight[t] ||
          (head_valid && (context_reg[head_reg][1:0] == t[1:0])) ||
          (next_valid && (context_reg[tail_index][1:0] == t[1:0]));
    end
  end

endmodule
