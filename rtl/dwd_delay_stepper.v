// Delay steppers of the focusing generator. A span controller walks the
// anchor positions of a block, the union of its pairs' anchors, and at each
// one turns the spans of the pairs that start there into forward
// differences. These land in one of two shadow copies per pair, so the next
// conversion overlaps the previous one. A pair's stepper loads a shadow at a
// position only when a span of its own was converted for it, and steps by
// additions in between. Rounding to 1/16 and the step clamp follow, with each
// block starting from the pair's last delay of the previous tile. A drop
// purges the tag's blocks and spans at once, and their rounds are released as
// if the blocks had been stepped.
module dwd_delay_stepper #(
    parameter integer LANES  = 16,
    parameter integer UNITS  = 8,
    parameter integer SLOT_W = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] dropped,

    // Blocks from the planner, in walk order
    input  wire                     blk_valid,
    output wire                     blk_ready,
    input  wire [             33:0] blk_context,
    input  wire [              4:0] blk_last_round,
    input  wire [             64:0] blk_union,
    input  wire [7*LANES*UNITS-1:0] blk_codes,
    input  wire [             63:0] hold_values,

    // Anchor rounds and span conversion
    input  wire                    round_done,
    output reg  [             4:0] slot_release,
    output reg                     conv_valid,
    output reg  [SLOT_W*UNITS-1:0] conv_start_slot,
    output reg  [SLOT_W*UNITS-1:0] conv_end_slot,
    output wire [             3:0] conv_lane,
    output reg  [     3*UNITS-1:0] conv_shift,
    output reg  [       UNITS-1:0] conv_write,
    output wire                    conv_last,
    input  wire                    conv_out_valid,
    input  wire [             3:0] conv_out_lane,
    input  wire                    conv_out_last,
    input  wire [       UNITS-1:0] conv_out_write,
    input  wire [   274*UNITS-1:0] conv_out_diffs,

    // Room downstream, and what was reserved
    input  wire buffer_space,
    input  wire header_space,
    output wire issue_emit,
    output wire issue_header,

    // Delays and block headers
    output reg                       out_valid,
    output wire [20*LANES*UNITS-1:0] out_delay,
    output reg                       out_last,
    output reg                       out_header,
    output reg  [              33:0] out_context,
    output reg  [              15:0] out_hold,

    // Block of a dropped event whose last output was not put out, and the
    // tags that still have work here
    output reg        retire_valid,
    output reg  [1:0] retire_tag,
    output wire [3:0] tag_busy
);

  `include "dwd_defs.vh"
  `include "dwd_build.vh"
  `include "dwd_focus_anchors.vh"

  localparam integer DIFF_W = 274;
  localparam integer D0_W = 54;
  localparam integer DN_W = 44;
  localparam integer LAST_DEPTH = GROUPS_MAX * 4;
  localparam integer LAST_ADDR_W = GROUP_W + 2;
  localparam [6:0] TILE_INDEX = 7'd64;
  localparam [4:0] NORMAL_LAST = 5'd2;

  // Span controller
  localparam [1:0] CTL_IDLE = 2'd0;
  localparam [1:0] CTL_WAIT = 2'd1;
  localparam [1:0] CTL_READ = 2'd2;
  localparam [1:0] CTL_DONE = 2'd3;

  reg [1:0] ctl_state_reg;
  reg [7*PAIRS-1:0] ctl_codes_reg;
  reg [64:0] ctl_union_reg;
  reg [4:0] ctl_last_round_reg;
  reg [33:0] ctl_context_reg;
  reg [6:0] ctl_position_reg;
  reg [6:0] ctl_span_reg;
  reg [4:0] ctl_released_reg;
  reg [3:0] ctl_lane_reg;
  reg [LANES-1:0] ctl_left_reg;
  reg [7:0] ctl_base_reg;
  reg [7:0] rounds_done_reg;
  reg [1:0] inflight_reg;
  reg [1:0] shadow_count_reg;
  reg shadow_write_reg;
  reg shadow_read_reg;

  // Next anchor and its rank for every pair of the block
  reg [6:0] pair_next_reg[0:PAIRS-1];
  reg [4:0] pair_rank_reg[0:PAIRS-1];

  // Handoff queue to the steppers, two entries
  reg [65+33:0] queue_data_reg[0:1];
  reg [1:0] queue_count_reg;
  reg queue_read_reg;
  reg queue_write_reg;

  wire ctl_near_block = (ctl_last_round_reg > NORMAL_LAST);
  wire [4:0] ctl_unreleased = ctl_last_round_reg + 5'd1 - ctl_released_reg;

  // A dropped block leaves the controller as soon as no lane walk is under
  // way, and a block that arrives dropped leaves at intake. Both hand back
  // all their rounds, which the planner issues whether dropped or not. The
  // mark is kept through a lane walk, in case the tag is taken again.
  reg ctl_dead_reg;
  wire ctl_dead_now = ctl_dead_reg || dropped[ctl_context_reg[1:0]];
  wire ctl_dead = ((ctl_state_reg == CTL_WAIT) || (ctl_state_reg == CTL_DONE)) && ctl_dead_now;
  wire ctl_unpushed = (ctl_state_reg == CTL_WAIT) && (ctl_span_reg == 7'd0);
  wire [7:0] rounds_ready = rounds_done_reg - ctl_base_reg;
  wire [2:0] shadow_claims = {1'b0, inflight_reg} + {1'b0, shadow_count_reg};

  // A near pair's span at union index j ends at most in round j + 3, and a
  // normal block's span j in round j + 1
  wire [7:0] near_needed = {1'b0, ctl_span_reg} + 8'd4;
  wire [7:0] block_rounds = {3'd0, ctl_last_round_reg} + 8'd1;
  wire [7:0] rounds_needed = !ctl_near_block ? {1'b0, ctl_span_reg} + 8'd2 :
      ((near_needed < block_rounds) ? near_needed : block_rounds);
  // A short block can leave before its last rounds are done, so the count
  // of the next block's rounds can start below zero
  wire ctl_can_read = (ctl_state_reg == CTL_WAIT) && !ctl_dead && (shadow_claims < 3'd2) &&
      !rounds_ready[7] && (rounds_ready >= rounds_needed) &&
      ((ctl_span_reg != 7'd0) || (queue_count_reg != 2'd2));
  wire ctl_start = (ctl_state_reg == CTL_IDLE) && blk_valid;
  wire intake_purge = ctl_start && dropped[blk_context[1:0]];
  wire ctl_accept = ctl_start && !intake_purge;

  // Lanes of the span: those with a pair whose next anchor is here
  reg [LANES-1:0] ctl_span_lanes;
  integer k;
  integer j;

  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      ctl_span_lanes[k] = 1'b0;
      for (j = 0; j < UNITS; j = j + 1) begin
        if (pair_next_reg[k*UNITS+j] == ctl_position_reg) begin
          ctl_span_lanes[k] = 1'b1;
        end
      end
    end
  end

  wire [LANES-1:0] ctl_pick = (ctl_state_reg == CTL_WAIT) ? ctl_span_lanes : ctl_left_reg;
  wire [LANES-1:0] ctl_rest = ctl_pick & (ctl_pick - 1'b1);
  wire ctl_last_lane = (ctl_left_reg == {LANES{1'b0}});
  wire ctl_pick_take = ctl_can_read || ((ctl_state_reg == CTL_READ) && !ctl_last_lane);
  reg [3:0] ctl_first;

  always @* begin
    ctl_first = 4'd0;
    for (k = LANES - 1; k >= 0; k = k - 1) begin
      if (ctl_pick[k]) begin
        ctl_first = k[3:0];
      end
    end
  end

  // The next union position after this one
  wire [64:0] union_above = ctl_union_reg & ~((65'd2 << ctl_position_reg) - 65'd1);
  reg  [ 6:0] ctl_following;

  always @* begin
    ctl_following = TILE_INDEX;
    for (k = 64; k >= 0; k = k - 1) begin
      if (union_above[k]) begin
        ctl_following = k[6:0];
      end
    end
  end

  // Rounds and span of every unit's pair in the picked lane. Near pairs
  // keep rank 0 in round 0 and rank r in round r + 2, normal pairs rank r in
  // round r, so the two rounds of a span differ in parity.
  reg [6:0] unit_code[0:UNITS-1];
  reg [4:0] unit_rank[0:UNITS-1];
  reg [6:0] unit_next[0:UNITS-1];
  reg [6:0] unit_length[0:UNITS-1];
  reg [4:0] unit_start[0:UNITS-1];
  reg [4:0] unit_end[0:UNITS-1];
  reg [2:0] unit_shift[0:UNITS-1];
  reg [UNITS-1:0] unit_member;

  always @* begin
    for (j = 0; j < UNITS; j = j + 1) begin
      unit_code[j]   = ctl_codes_reg[7*(UNITS*ctl_first[LANE_W-1:0]+j)+:7];
      unit_rank[j]   = pair_rank_reg[UNITS*ctl_first[LANE_W-1:0]+j];
      unit_member[j] = (pair_next_reg[UNITS*ctl_first[LANE_W-1:0]+j] == ctl_position_reg);
      unit_next[j]   = anchor_position(unit_code[j], unit_rank[j] + 5'd1);
      unit_length[j] = unit_next[j] - ctl_position_reg;
      if (unit_code[j] > TILE_INDEX) begin
        unit_start[j] = unit_rank[j];
        unit_end[j]   = unit_rank[j] + 5'd1;
      end else begin
        unit_start[j] = (unit_rank[j] == 5'd0) ? 5'd0 : unit_rank[j] + 5'd2;
        unit_end[j]   = unit_rank[j] + 5'd3;
      end
      unit_shift[j] = 3'd0;
      for (k = 1; k < 6; k = k + 1) begin
        if (unit_length[j][k]) begin
          unit_shift[j] = k[2:0];
        end
      end
    end
  end

  wire queue_push = ctl_can_read && (ctl_span_reg == 7'd0);
  wire shadow_take;
  wire queue_pop;

  // Converter results count only while a conversion is in flight, so that
  // the converter's unreset pipeline cannot fill a shadow after reset
  wire conv_take = conv_out_valid && (inflight_reg != 2'd0);
  wire conv_done = conv_take && conv_out_last;
  wire conv_begin = ctl_can_read;

  assign blk_ready = (ctl_state_reg == CTL_IDLE);
  assign conv_lane = ctl_lane_reg;
  assign conv_last = ctl_last_lane;

  always @(posedge clk) begin
    if (ctl_pick_take) begin
      for (j = 0; j < UNITS; j = j + 1) begin
        conv_start_slot[SLOT_W*j+:SLOT_W] <= ctl_base_reg[SLOT_W-1:0] + unit_start[j][SLOT_W-1:0];
        conv_end_slot[SLOT_W*j+:SLOT_W]   <= ctl_base_reg[SLOT_W-1:0] + unit_end[j][SLOT_W-1:0];
        conv_shift[3*j+:3]                <= unit_shift[j];
        conv_write[j]                     <= unit_member[j];
      end
    end
  end

  // Pairs move to their next anchor as their lane is converted
  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      for (j = 0; j < UNITS; j = j + 1) begin
        if (ctl_accept) begin
          pair_next_reg[k*UNITS+j] <= 7'd0;
          pair_rank_reg[k*UNITS+j] <= 5'd0;
        end else if (ctl_pick_take && (ctl_first == k[3:0]) && unit_member[j]) begin
          pair_next_reg[k*UNITS+j] <= unit_next[j];
          pair_rank_reg[k*UNITS+j] <= unit_rank[j] + 5'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_state_reg   <= CTL_IDLE;
      ctl_span_reg    <= 7'd0;
      ctl_lane_reg    <= 4'd0;
      ctl_base_reg    <= 8'd0;
      rounds_done_reg <= 8'd0;
      inflight_reg    <= 2'd0;
      conv_valid      <= 1'b0;
      slot_release    <= 5'd0;
    end else begin
      slot_release <= 5'd0;
      if (round_done) begin
        rounds_done_reg <= rounds_done_reg + 8'd1;
      end
      inflight_reg <= inflight_reg + {1'b0, conv_begin} - {1'b0, conv_done};
      case (ctl_state_reg)
        CTL_IDLE: begin
          if (intake_purge) begin
            slot_release <= blk_last_round + 5'd1;
            ctl_base_reg <= ctl_base_reg + {3'd0, blk_last_round} + 8'd1;
          end else if (ctl_start) begin
            ctl_codes_reg      <= blk_codes;
            ctl_union_reg      <= blk_union;
            ctl_last_round_reg <= blk_last_round;
            ctl_position_reg   <= 7'd0;
            ctl_span_reg       <= 7'd0;
            ctl_released_reg   <= 5'd0;
            ctl_state_reg      <= CTL_WAIT;
          end
        end
        CTL_WAIT: begin
          if (ctl_dead) begin
            slot_release  <= ctl_unreleased;
            ctl_base_reg  <= ctl_base_reg + {3'd0, ctl_last_round_reg} + 8'd1;
            ctl_state_reg <= CTL_IDLE;
          end else if (ctl_can_read) begin
            conv_valid    <= 1'b1;
            ctl_lane_reg  <= ctl_first;
            ctl_left_reg  <= ctl_rest;
            ctl_state_reg <= CTL_READ;
          end
        end
        CTL_READ: begin
          if (ctl_last_lane) begin
            conv_valid <= 1'b0;
            ctl_state_reg <= CTL_DONE;
          end else begin
            ctl_lane_reg <= ctl_first;
            ctl_left_reg <= ctl_rest;
          end
        end
        default: begin
          // A normal block frees each round once its spans are converted, a
          // block with dense anchors frees them all after its last span. A
          // short last tile stops at its last output.
          if (ctl_dead || (ctl_following >= ctl_context_reg[22:16])) begin
            slot_release  <= ctl_unreleased;
            ctl_base_reg  <= ctl_base_reg + {3'd0, ctl_last_round_reg} + 8'd1;
            ctl_state_reg <= CTL_IDLE;
          end else begin
            if (!ctl_near_block) begin
              slot_release     <= 5'd1;
              ctl_released_reg <= ctl_released_reg + 5'd1;
            end
            ctl_position_reg <= ctl_following;
            ctl_span_reg     <= ctl_span_reg + 7'd1;
            ctl_state_reg    <= CTL_WAIT;
          end
        end
      endcase
    end
  end

  // Context captured for the handoff on span 0

  always @(posedge clk) begin
    if (ctl_start) begin
      ctl_context_reg <= blk_context;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_dead_reg <= 1'b0;
    end else if (ctl_accept) begin
      ctl_dead_reg <= 1'b0;
    end else if (ctl_state_reg != CTL_IDLE) begin
      ctl_dead_reg <= ctl_dead_now;
    end
  end

  // A handoff entry is dead from the cycle its tag is dropped. The mark is
  // kept, so the tag can come back while a dead entry still waits behind a
  // live one.
  reg [1:0] queue_dead_reg;
  reg [1:0] queue_held;
  reg [1:0] queue_newly_dead;
  reg [1:0] queue_tag[0:1];
  reg [1:0] queue_entry_dead;
  integer e;

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      queue_held[e] = (queue_count_reg == 2'd2) ||
          ((queue_count_reg == 2'd1) && (queue_read_reg == e[0]));
      queue_tag[e] = queue_data_reg[e][1:0];
      queue_entry_dead[e] = queue_dead_reg[e] || dropped[queue_tag[e]];
      queue_newly_dead[e] = queue_held[e] && !queue_dead_reg[e] && dropped[queue_tag[e]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= 2'd0;
      queue_read_reg  <= 1'b0;
      queue_write_reg <= 1'b0;
      queue_dead_reg  <= 2'b00;
    end else begin
      queue_dead_reg <= queue_entry_dead;
      if (queue_push) begin
        queue_data_reg[queue_write_reg] <= {ctl_union_reg, ctl_context_reg};
        queue_dead_reg[queue_write_reg] <= 1'b0;
        queue_write_reg <= !queue_write_reg;
      end
      if (queue_pop) begin
        queue_read_reg <= !queue_read_reg;
      end
      queue_count_reg <= queue_count_reg + {1'b0, queue_push} - {1'b0, queue_pop};
    end
  end

  // Stepper control
  reg run_reg;
  reg [33:0] block_context_reg;
  reg [64:0] block_union_reg;
  reg [6:0] index_reg;
  reg previous_valid_reg;
  reg [5:0] previous_place_reg;
  reg same_place_reg;
  reg last_put_reg;

  wire [65+33:0] queue_head = queue_data_reg[queue_read_reg];
  wire [5:0] head_place = {queue_head[11:10], queue_head[15:12]};
  wire head_dead = queue_entry_dead[queue_read_reg];
  wire block_dropped = dropped[block_context_reg[1:0]];
  wire run_purge = run_reg && block_dropped;
  wire emit_index = (index_reg < block_context_reg[22:16]);
  wire emit = emit_index;
  wire span_start = block_union_reg[{1'b0, index_reg[5:0]}] && emit_index;
  wire first = (index_reg == 7'd0);
  wire header = first;
  wire last_index = (index_reg == block_context_reg[22:16] - 7'd1);
  wire shadow_ready;
  reg tail_pending_reg;
  reg [33:0] tail_context_reg;
  wire tail_issue = tail_pending_reg && buffer_space;
  wire issue = run_reg && !block_dropped && !tail_pending_reg && (!span_start || shadow_ready) &&
      (!emit || buffer_space) && (!header || header_space);

  // A block runs to its last output, but at least to index 3. The last-delay
  // write of a place lands two cycles after its block, and a short block in
  // between keeps the next read of that place off the write.
  wire [6:0] end_index = (block_context_reg[22:16] < 7'd4) ? 7'd3 : block_context_reg[22:16] - 7'd1;
  wire block_end = issue && (index_reg == end_index);
  wire next_ready = (queue_count_reg != 2'd0);
  wire live_pop = next_ready && !head_dead && (!run_reg || block_end || run_purge);
  wire dead_pop = next_ready && head_dead;

  // Two shadows, claimed by a conversion as it starts, then filled and taken
  // in turn. Each carries the tag of its span and a sticky dead mark like the
  // handoff entries, and a dead shadow at the head is thrown away.
  reg [1:0] shadow_tag_reg[0:1];
  reg [1:0] shadow_dead_reg;
  reg claim_slot_reg;
  reg [1:0] shadow_claimed;
  reg [1:0] shadow_entry_dead;

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      shadow_claimed[e] = (shadow_claims == 3'd2) ||
          ((shadow_claims == 3'd1) && (shadow_read_reg == e[0]));
      shadow_entry_dead[e] = shadow_dead_reg[e] || dropped[shadow_tag_reg[e]];
    end
  end

  wire shadow_head_dead = shadow_entry_dead[shadow_read_reg];
  wire shadow_discard = (shadow_count_reg != 2'd0) && shadow_head_dead;

  assign shadow_ready = (shadow_count_reg != 2'd0) && !shadow_head_dead;
  assign shadow_take  = (issue && span_start) || shadow_discard;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_count_reg <= 2'd0;
      shadow_write_reg <= 1'b0;
      shadow_read_reg  <= 1'b0;
      claim_slot_reg   <= 1'b0;
      shadow_dead_reg  <= 2'b00;
    end else begin
      shadow_count_reg <= shadow_count_reg + {1'b0, conv_done} - {1'b0, shadow_take};
      shadow_dead_reg  <= shadow_entry_dead;
      if (conv_begin) begin
        shadow_tag_reg[claim_slot_reg]  <= ctl_context_reg[1:0];
        shadow_dead_reg[claim_slot_reg] <= 1'b0;
        claim_slot_reg                  <= !claim_slot_reg;
      end
      if (conv_done) begin
        shadow_write_reg <= !shadow_write_reg;
      end
      if (shadow_take) begin
        shadow_read_reg <= !shadow_read_reg;
      end
    end
  end

  assign queue_pop  = live_pop || dead_pop;
  assign issue_emit = (issue && emit) || tail_issue;

  // A block purged after some of its outputs went out ends with one more
  // beat, marked last, behind them. The unit counts a block until its last
  // beat has left the delay buffer, and a retire here would let that count
  // reach zero while its earlier beats still wait there.
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_pending_reg <= 1'b0;
    end else if (run_purge && (index_reg != 7'd0) && !last_put_reg) begin
      tail_pending_reg <= 1'b1;
    end else if (tail_issue) begin
      tail_pending_reg <= 1'b0;
    end
    if (run_purge) begin
      tail_context_reg <= block_context_reg;
    end
  end
  assign issue_header = issue && header;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg            <= 1'b0;
      index_reg          <= 7'd0;
      previous_valid_reg <= 1'b0;
      last_put_reg       <= 1'b0;
    end else begin
      if (issue) begin
        index_reg <= index_reg + 7'd1;
      end
      if (issue && last_index) begin
        last_put_reg <= 1'b1;
      end
      if (block_end) begin
        previous_valid_reg <= !block_context_reg[25];
        run_reg <= 1'b0;
      end
      if (run_purge) begin
        previous_valid_reg <= 1'b0;
        run_reg <= 1'b0;
      end
      if (live_pop) begin
        run_reg      <= 1'b1;
        index_reg    <= 7'd0;
        last_put_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (block_end) begin
      previous_place_reg <= {block_context_reg[11:10], block_context_reg[15:12]};
    end
    if (live_pop) begin
      block_context_reg <= queue_head[33:0];
      block_union_reg <= queue_head[65+33:34];
      same_place_reg    <= (block_end || previous_valid_reg) &&
          (head_place == (block_end ? {block_context_reg[11:10], block_context_reg[15:12]} :
          previous_place_reg));
    end
  end

  // Retirement of purged blocks. A block is counted once, where it dies: at
  // intake, in the controller before its handoff, in the handoff queue or
  // while it runs, unless its last output was already put out. Several can
  // die in one cycle, so they are counted per tag and reported one a cycle,
  // and only once nothing of the tag is held here. The unit's count of a
  // tag's blocks then cannot reach zero while a lane walk or a conversion of
  // it is still under way.
  localparam integer PENDING_W = 4;

  reg [PENDING_W-1:0] pending_reg[0:3];
  reg [3:0] pending_any;
  reg [3:0] pending_free;
  reg [3:0] holding;
  reg [1:0] report_tag;
  reg [2:0] deaths[0:3];
  integer t;

  always @* begin
    report_tag = 2'd0;
    for (t = 3; t >= 0; t = t - 1) begin
      pending_any[t]  = (pending_reg[t] != {PENDING_W{1'b0}});
      pending_free[t] = pending_any[t] && !holding[t];
      if (pending_free[t]) begin
        report_tag = t[1:0];
      end
    end
    for (t = 0; t < 4; t = t + 1) begin
      deaths[t] = {2'd0, intake_purge && (blk_context[1:0] == t[1:0])} +
          {2'd0, ctl_dead && ctl_unpushed && (ctl_context_reg[1:0] == t[1:0])} +
          {2'd0, queue_newly_dead[0] && (queue_tag[0] == t[1:0])} +
          {2'd0, queue_newly_dead[1] && (queue_tag[1] == t[1:0])} +
          {2'd0, run_purge && (index_reg == 7'd0) && (block_context_reg[1:0] == t[1:0])};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < 4; t = t + 1) begin
        pending_reg[t] <= {PENDING_W{1'b0}};
      end
      retire_valid <= 1'b0;
      retire_tag   <= 2'd0;
    end else begin
      for (t = 0; t < 4; t = t + 1) begin
        pending_reg[t] <= pending_reg[t] + {{(PENDING_W - 3) {1'b0}}, deaths[t]} -
            {{(PENDING_W - 1) {1'b0}}, (pending_free != 4'd0) && (report_tag == t[1:0])};
      end
      retire_valid <= (pending_free != 4'd0);
      retire_tag   <= report_tag;
    end
  end

  // Last delay of every pair, one row per (pass, group)
  wire [   20*PAIRS-1:0] last_delay;
  wire [   20*PAIRS-1:0] delay_state;
  reg                    last_write_reg;
  reg  [LAST_ADDR_W-1:0] last_write_addr_reg;

  dwd_ram_1r1w #(
      .WIDTH (20 * PAIRS),
      .DEPTH (LAST_DEPTH),
      .ADDR_W(LAST_ADDR_W)
  ) u_last (
      .clk    (clk),
      .rd_en  (live_pop),
      .rd_addr({head_place[5:4], head_place[GROUP_W-1:0]}),
      .rd_data(last_delay),
      .wr_en  (last_write_reg),
      .wr_addr(last_write_addr_reg),
      .wr_data(delay_state)
  );

  // Pipeline: issue, round, clamp
  reg        round_valid_reg;
  reg        round_tail_reg;
  reg        round_emit_reg;
  reg        round_first_reg;
  reg        round_header_reg;
  reg        round_end_reg;
  reg        round_last_reg;
  reg        round_tile0_reg;
  reg        round_same_reg;
  reg [33:0] round_context_reg;
  reg [15:0] round_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
      round_tail_reg  <= 1'b0;
      out_valid       <= 1'b0;
      out_header      <= 1'b0;
      last_write_reg  <= 1'b0;
    end else begin
      round_valid_reg <= issue;
      round_tail_reg  <= tail_issue;
      out_valid       <= (round_valid_reg && round_emit_reg) || round_tail_reg;
      out_header      <= round_valid_reg && round_header_reg;
      last_write_reg  <= round_valid_reg && round_end_reg;
    end
  end

  always @(posedge clk) begin
    round_emit_reg      <= emit;
    round_first_reg     <= first;
    round_header_reg    <= header;
    round_end_reg       <= (index_reg == end_index);
    round_last_reg      <= last_index;
    round_tile0_reg     <= (block_context_reg[9:2] == 8'd0);
    round_same_reg      <= same_place_reg;
    round_context_reg   <= tail_issue ? tail_context_reg : block_context_reg;
    out_last            <= round_last_reg || round_tail_reg;
    out_context         <= round_context_reg;
    out_hold            <= round_hold_reg;
    last_write_addr_reg <= {round_context_reg[11:10], round_context_reg[12+GROUP_W-1:12]};
  end

  // The hold of an event's first block is final before that block's first
  // output can issue, because the pool reports it ahead of the block's anchors
  always @(posedge clk) begin
    round_hold_reg <= (block_context_reg[15:2] == 14'd0) ?
        hold_values[16*block_context_reg[1:0]+:16] : 16'd0;
  end

  // Tags with work here. Dead entries and in-flight conversions into a dead
  // shadow do not count: their marks are sticky, so a returning tag cannot
  // revive them.

  always @* begin
    for (t = 0; t < 4; t = t + 1) begin
      holding[t] = ((ctl_state_reg != CTL_IDLE) && (ctl_context_reg[1:0] == t[1:0])) ||
          (run_reg && (block_context_reg[1:0] == t[1:0])) ||
          (tail_pending_reg && (tail_context_reg[1:0] == t[1:0])) ||
          (round_tail_reg && (round_context_reg[1:0] == t[1:0])) ||
          (round_valid_reg && (round_context_reg[1:0] == t[1:0])) ||
          ((out_valid || out_header) && (out_context[1:0] == t[1:0]));
      for (e = 0; e < 2; e = e + 1) begin
        if (queue_held[e] && !queue_entry_dead[e] && (queue_tag[e] == t[1:0])) begin
          holding[t] = 1'b1;
        end
        if (shadow_claimed[e] && !shadow_entry_dead[e] && (shadow_tag_reg[e] == t[1:0])) begin
          holding[t] = 1'b1;
        end
      end
    end
  end

  assign tag_busy = holding | pending_any;

  // Pair steppers
  wire [7:0] out_mask = out_context[33:26];

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      localparam integer LANE = p / UNITS;
      localparam integer UNIT = p % UNITS;
      localparam [3:0] LANE_ID = LANE[3:0];

      reg [DIFF_W-1:0] shadow_reg[0:1];
      reg [1:0] fresh_reg;
      reg [D0_W-1:0] d0_reg;
      reg [DN_W-1:0] d1_reg;
      reg [DN_W-1:0] d2_reg;
      reg [DN_W-1:0] d3_reg;
      reg [DN_W-1:0] d4_reg;
      reg [DN_W-1:0] d5_reg;
      reg [19:0] rounded_reg;
      reg [19:0] delay_reg;

      wire shadow_fill = conv_take && conv_out_lane == LANE_ID && conv_out_write[UNIT];

      always @(posedge clk) begin
        if (shadow_fill) begin
          shadow_reg[shadow_write_reg] <= conv_out_diffs[DIFF_W*UNIT+:DIFF_W];
        end
      end

      // A shadow is fresh from its conversion until the span start that
      // takes it, and the pair loads only a fresh one
      always @(posedge clk) begin
        if (!rst_n) begin
          fresh_reg <= 2'b00;
        end else begin
          if (shadow_fill) begin
            fresh_reg[shadow_write_reg] <= 1'b1;
          end
          if (shadow_take) begin
            fresh_reg[shadow_read_reg] <= 1'b0;
          end
        end
      end

      // Differences of the output being issued
      wire load = span_start && fresh_reg[shadow_read_reg];
      wire [DIFF_W-1:0] shadow = shadow_reg[shadow_read_reg];
      wire [D0_W-1:0] v0 = load ? shadow[273:220] : d0_reg;
      wire [DN_W-1:0] v1 = load ? shadow[219:176] : d1_reg;
      wire [DN_W-1:0] v2 = load ? shadow[175:132] : d2_reg;
      wire [DN_W-1:0] v3 = load ? shadow[131:88] : d3_reg;
      wire [DN_W-1:0] v4 = load ? shadow[87:44] : d4_reg;
      wire [DN_W-1:0] v5 = load ? shadow[43:0] : d5_reg;

      always @(posedge clk) begin
        if (issue) begin
          d0_reg <= v0 + {{(D0_W - DN_W) {v1[DN_W-1]}}, v1};
          d1_reg <= v1 + v2;
          d2_reg <= v2 + v3;
          d3_reg <= v3 + v4;
          d4_reg <= v4 + v5;
          d5_reg <= v5;
        end
      end

      // Round half up to 1/16 and clamp to 20 bits
      wire [D0_W-1:0] biased = v0 + {{(D0_W - 32) {1'b0}}, 32'h8000_0000};
      wire [21:0] whole = biased[D0_W-1:32];

      always @(posedge clk) begin
        if (issue) begin
          if (whole[21]) begin
            rounded_reg <= 20'd0;
          end else if (whole[20]) begin
            rounded_reg <= 20'hFFFFF;
          end else begin
            rounded_reg <= whole[19:0];
          end
        end
      end

      // Step clamp against the previous output
      wire [19:0] previous = !round_first_reg ? delay_reg :
          round_same_reg ? delay_reg : last_delay[20*p+:20];
      wire [20:0] ceiling = {1'b0, previous} + 21'd16;
      reg [19:0] clamped;

      always @* begin
        if (round_first_reg && round_tile0_reg) begin
          clamped = rounded_reg;
        end else if (rounded_reg < previous) begin
          clamped = previous;
        end else if ({1'b0, rounded_reg} > ceiling) begin
          clamped = ceiling[19:0];
        end else begin
          clamped = rounded_reg;
        end
      end

      always @(posedge clk) begin
        if (round_valid_reg) begin
          delay_reg <= clamped;
        end
      end

      assign delay_state[20*p+:20] = delay_reg;
      assign out_delay[20*p+:20]   = out_mask[UNIT] ? delay_reg : 20'd0;
    end
  endgenerate

endmodule
