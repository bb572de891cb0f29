// Assertions on the focusing generator ports
module dwd_focus_checker #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      tbl_ready,
    input wire                      fb_valid,
    input wire                      fb_ready,
    input wire [              33:0] fb_context,
    input wire [20*LANES*UNITS-1:0] fb_first_delay,
    input wire [              15:0] fb_hold_sample,
    input wire                      fc_valid,
    input wire                      fc_ready,
    input wire [20*LANES*UNITS-1:0] fc_delay,
    input wire                      fc_last,
    input wire [               1:0] fc_tag,
    input wire                      drop_valid,
    input wire [               1:0] drop_tag,
    input wire                      plan_valid,
    input wire                      plan_ready,
    input wire [              33:0] plan_context,
    input wire [               4:0] plan_last_round,
    input wire [ 7*LANES*UNITS-1:0] plan_codes
);

  localparam integer PAIRS = LANES * UNITS;
  localparam integer DELAY_W = 20 * PAIRS;

  // A beat or header may be withdrawn without a transfer once its tag is
  // dropped, and only then. The drop is sampled in the same cycle as the
  // stall it ends.
  wire fb_drop = drop_valid && (drop_tag == fb_context[1:0]);
  wire fc_drop = drop_valid && (drop_tag == fc_tag);

  property hold_until_taken(valid, ready, dropped, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready && !dropped |=> valid && $stable(
        payload
    );
  endproperty

  a_fb_stable :
  assert property (hold_until_taken(
      fb_valid, fb_ready, fb_drop, {fb_context, fb_first_delay, fb_hold_sample}
  ));
  a_fc_stable :
  assert property (hold_until_taken(fc_valid, fc_ready, fc_drop, {fc_delay, fc_last, fc_tag}));
  a_tbl_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ready |=> !tbl_ready);

  // Dense rounds only for a block with a near pair. A block without one has
  // its rounds at 0, 32 and 64, and only the first two when it holds 32
  // outputs or fewer.
  wire [6:0] plan_count = plan_context[22:16];
  reg plan_has_near;
  integer pair;

  always @* begin
    plan_has_near = 1'b0;
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (plan_codes[7*pair+:7] <= 7'd64) begin
        plan_has_near = 1'b1;
      end
    end
  end

  a_dense_near :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && plan_ready |-> (plan_last_round > 5'd2) == plan_has_near);
  a_normal_rounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && plan_ready && !plan_has_near |->
      plan_last_round == ((plan_count <= 7'd32) ? 5'd1 : 5'd2));

  // Block order: headers queue up ahead of their outputs. The headers of a
  // dropped tag are voided and skipped, and the other events go on.
  // Headers taken ahead of their beats. With one-output blocks every beat
  // of the delay buffer can belong to its own block, so the queue is deeper
  // than the buffer.
  localparam integer QUEUE_W = 8;
  localparam integer QUEUE_DEPTH = 1 << QUEUE_W;

  reg [33:0] context_queue[0:QUEUE_DEPTH-1];
  reg [DELAY_W-1:0] first_queue[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] void_queue;
  reg [QUEUE_W-1:0] queue_write;
  reg [QUEUE_W-1:0] queue_read;
  reg [QUEUE_W:0] queue_count;
  reg [6:0] index;
  reg [DELAY_W-1:0] previous;
  reg [DELAY_W-1:0] last_by_place[0:63];
  reg [63:0] place_valid;

  wire fb_take = fb_valid && fb_ready;
  wire fc_take = fc_valid && fc_ready;
  wire [33:0] block_context = context_queue[queue_read];
  wire [6:0] count = block_context[22:16];
  wire [7:0] mask = block_context[33:26];
  wire [5:0] place = {block_context[11:10], block_context[15:12]};
  wire tile0 = (block_context[9:2] == 8'd0);

  reg header_known;
  reg first_matches;
  reg tag_matches;
  reg steps_ok;
  reg last_ok;
  integer p;

  always @* begin
    header_known  = (queue_count != {(QUEUE_W + 1) {1'b0}});
    first_matches = (index != 7'd0) || (fc_delay == first_queue[queue_read]);
    tag_matches   = (fc_tag == block_context[1:0]);
    last_ok       = (fc_last == (index == count - 7'd1));
    steps_ok      = 1'b1;
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (mask[p%UNITS]) begin
        if (index != 7'd0) begin
          if (fc_delay[20*p+:20] < previous[20*p+:20] ||
              fc_delay[20*p+:20] > previous[20*p+:20] + 20'd16) begin
            steps_ok = 1'b0;
          end
        end else if (!tile0 && place_valid[place]) begin
          if (fc_delay[20*p+:20] < last_by_place[place][20*p+:20] ||
              fc_delay[20*p+:20] > last_by_place[place][20*p+:20] + 20'd16) begin
            steps_ok = 1'b0;
          end
        end
      end else if (fc_delay[20*p+:20] != 20'd0) begin
        steps_ok = 1'b0;
      end
    end
  end

  a_checker_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_take |-> queue_count < QUEUE_DEPTH[QUEUE_W:0]);
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) fc_take |-> header_known);
  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) fc_take && header_known |-> tag_matches);
  a_first_delay :
  assert property (@(posedge clk) disable iff (!rst_n) fc_take && header_known |-> first_matches);
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) fc_take && header_known |-> last_ok);
  a_monotone :
  assert property (@(posedge clk) disable iff (!rst_n) fc_take && header_known |-> steps_ok);

  reg [QUEUE_W-1:0] next_read;
  reg [QUEUE_W:0] next_count;
  reg [QUEUE_DEPTH-1:0] next_void;
  reg [6:0] next_index;
  reg pop;
  reg [QUEUE_W-1:0] slot;
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= {QUEUE_W{1'b0}};
      queue_read  <= {QUEUE_W{1'b0}};
      queue_count <= {(QUEUE_W + 1) {1'b0}};
      void_queue  <= {QUEUE_DEPTH{1'b0}};
      index       <= 7'd0;
      place_valid <= 64'd0;
    end else begin
      next_read  = queue_read;
      next_count = queue_count;
      next_void  = void_queue;
      next_index = index;
      pop        = 1'b0;
      if (fb_take) begin
        context_queue[queue_write] <= fb_context;
        first_queue[queue_write]   <= fb_first_delay;
        next_void[queue_write] = 1'b0;
        next_count = next_count + 1'b1;
        queue_write <= queue_write + 1'b1;
      end
      if (fc_take && header_known) begin
        previous <= fc_delay;
        if (fc_last) begin
          next_index = 7'd0;
          pop = 1'b1;
          last_by_place[place] <= fc_delay;
          place_valid[place]   <= !block_context[25];
          if (block_context[25]) begin
            place_valid <= 64'd0;
          end
        end else begin
          next_index = index + 7'd1;
        end
      end

      // Drop: void every queued header of the tag, including one taken in
      // this cycle, and give up a block of the tag in progress
      if (drop_valid) begin
        for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
          slot = queue_read + i[QUEUE_W-1:0];
          if (i[QUEUE_W:0] < queue_count && context_queue[slot][1:0] == drop_tag) begin
            next_void[slot] = 1'b1;
          end
        end
        if (fb_take && fb_context[1:0] == drop_tag) begin
          next_void[queue_write] = 1'b1;
        end
        if (header_known && !pop && block_context[1:0] == drop_tag) begin
          pop = 1'b1;
          next_index = 7'd0;
        end
        place_valid <= 64'd0;
      end
      if (pop) begin
        next_read  = next_read + 1'b1;
        next_count = next_count - 1'b1;
      end

      // Skip voided headers, so that the next block's head is in place
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        if (next_count != {(QUEUE_W + 1) {1'b0}} && next_void[next_read]) begin
          next_void[next_read] = 1'b0;
          next_read = next_read + 1'b1;
          next_count = next_count - 1'b1;
        end
      end
      queue_read  <= next_read;
      queue_count <= next_count;
      void_queue  <= next_void;
      index       <= next_index;
    end
  end

endmodule

bind dwd_focus dwd_focus_checker #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_focus_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .tbl_ready      (tbl_ready),
    .fb_valid       (fb_valid),
    .fb_ready       (fb_ready),
    .fb_context     (fb_context),
    .fb_first_delay (fb_first_delay),
    .fb_hold_sample (fb_hold_sample),
    .fc_valid       (fc_valid),
    .fc_ready       (fc_ready),
    .fc_delay       (fc_delay),
    .fc_last        (fc_last),
    .fc_tag         (fc_tag),
    .drop_valid     (drop_valid),
    .drop_tag       (drop_tag),
    .plan_valid     (plan_valid),
    .plan_ready     (plan_ready),
    .plan_context   (plan_context),
    .plan_last_round(plan_last_round),
    .plan_codes     (plan_codes)
);

// Assertions on the planner's two event contexts
module dwd_planner_checker (
    input wire clk,
    input wire rst_n,
    input wire round_issue,
    input wire next_issue,
    input wire next_final,
    input wire hold_wait,
    input wire hold_done,
    input wire promote,
    input wire current_idle,
    input wire hold_pending
);

  // The pool takes one context per cycle
  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(round_issue && next_issue));

  // One hold pass in the pool at a time: no hold evaluation is issued between
  // a hold pass's last evaluation and its hold
  a_hold_wait :
  assert property (@(posedge clk) disable iff (!rst_n) next_final |=> hold_wait);
  a_hold_blocks_next_pass :
  assert property (@(posedge clk) disable iff (!rst_n) hold_wait |-> !next_issue);
  a_hold_done_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) hold_done |-> hold_wait);

  // The next event becomes current only behind an idle current context
  a_promote_idle :
  assert property (@(posedge clk) disable iff (!rst_n) promote |-> current_idle);

  // The hold pass needs no room anywhere downstream: it takes every pool cycle
  // that the current event leaves, even while the store or the steppers are
  // full
  a_hold_pass_issues :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_pending |-> round_issue || next_issue);

endmodule

bind dwd_block_planner dwd_planner_checker u_planner_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .round_issue (round_issue),
    .next_issue  (next_issue),
    .next_final  (next_final),
    .hold_wait   (hold_wait_reg),
    .hold_done   (hold_done),
    .promote     (promote),
    .current_idle(state_reg == S_IDLE),
    .hold_pending((next_state_reg == N_SOURCE || next_state_reg == N_ROUND) && !next_stop &&
        !hold_wait_reg)
);

// Transmit model 3 in the planner: every pass of a model 3 event has its two
// offsets issued before its first hold round, and every pass of the event
// before its first block
module dwd_planner_virtual_order_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       intake,
    input wire       promote,
    input wire       next_virtual_source,
    input wire       next_virtual_issue,
    input wire [1:0] virtual_step,
    input wire [1:0] next_pass,
    input wire       next_beam_issue,
    input wire [5:0] next_beams,
    input wire [2:0] unit_w
);

  reg [3:0] offsets_done_reg;
  wire [5:0] passes_m1 = (next_beams - 6'd1) >> unit_w;
  wire [3:0] passes_needed = (4'd2 << passes_m1[1:0]) - 4'd1;

  always @(posedge clk) begin
    if (!rst_n || intake) begin
      offsets_done_reg <= 4'd0;
    end else if (next_virtual_issue && virtual_step == 2'd3) begin
      offsets_done_reg[next_pass] <= 1'b1;
    end
  end

  a_offsets_before_hold_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_beam_issue && next_virtual_source |-> offsets_done_reg[next_pass]);

  a_offsets_before_first_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      promote && next_virtual_source |-> (offsets_done_reg & passes_needed) == passes_needed);

  // Probes and offsets belong to model 3 events only
  a_virtual_issue_model3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_virtual_issue |-> next_virtual_source);

endmodule

bind dwd_block_planner dwd_planner_virtual_order_checker u_planner_virtual_order_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .intake             (intake),
    .promote            (promote),
    .next_virtual_source(next_virtual_source),
    .next_virtual_issue (next_virtual_issue),
    .virtual_step       (virtual_step_reg),
    .next_pass          (next_pass_reg),
    .next_beam_issue    (next_beam_issue),
    .next_beams         (next_beams_reg),
    .unit_w             (UNIT_W[2:0])
);

// Zone tiles and branches of transmit model 3: the first zone tile never
// lies past the first far tile or the line, and a unit changes branch only
// where its block moves to another tile or pass
module dwd_planner_virtual_checker #(
    parameter integer UNITS = 8
) (
    input wire               clk,
    input wire               rst_n,
    input wire               promote,
    input wire               search_done,
    input wire [        8:0] tiles,
    input wire [9*UNITS-1:0] next_near_tiles,
    input wire [9*UNITS-1:0] next_far_tiles,
    input wire [        7:0] tile,
    input wire [        1:0] pass,
    input wire [2*UNITS-1:0] branch
);

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  reg ordered;
  integer u;

  always @* begin
    ordered = 1'b1;
    for (u = 0; u < UNITS; u = u + 1) begin
      if (next_near_tiles[9*u+:9] > next_far_tiles[9*u+:9] || next_far_tiles[9*u+:9] > tiles) begin
        ordered = 1'b0;
      end
    end
  end

  a_zone_tiles_ordered :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      $rose(search_done) |-> ordered);

  a_branch_on_tile_start :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      $stable(tile) && $stable(pass) && !$past(promote) |-> $stable(branch));

endmodule

bind dwd_planner_virtual dwd_planner_virtual_checker #(
    .UNITS(UNITS)
) u_planner_virtual_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .promote        (promote),
    .search_done    (searched[0]),
    .tiles          (tiles_reg),
    .next_near_tiles(next_near_tiles),
    .next_far_tiles (next_far_tiles),
    .tile           (tile),
    .pass           (pass),
    .branch         (branch)
);

// The planner's positions are registered one cycle ahead of the pair they
// serve. Here they are taken again from the walk, as the anchor rule states
// them, in every round that is not being closed after a drop.
module dwd_planner_position_checker #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     round_state,
    input wire                     abandon,
    input wire [              4:0] round,
    input wire [              4:0] step,
    input wire [              3:0] lane,
    input wire [      5*LANES-1:0] lane_last,
    input wire [7*LANES*UNITS-1:0] codes,
    input wire [        LANES-1:0] round_lanes,
    input wire [      7*UNITS-1:0] positions,
    input wire [        UNITS-1:0] moved,
    input wire [      7*UNITS-1:0] beam_positions
);

  `include "dwd_build.vh"
  `include "dwd_focus_anchors.vh"

  localparam [4:0] NORMAL_LAST = 5'd2;

  logic dense;
  logic [LANES-1:0] lanes;
  logic [LANE_W-1:0] target;
  logic [6:0] code;
  logic [7*UNITS-1:0] expected;
  logic [UNITS-1:0] expected_moved;

  always_comb begin
    dense = (round > NORMAL_LAST);
    target = lane[LANE_W-1:0];
    for (int k = 0; k < LANES; k++) begin
      lanes[k] = !dense || (lane_last[5*k+:5] >= round);
    end
    if (step == 5'd0) begin
      for (int k = LANES - 1; k >= 0; k--) begin
        if (lanes[k]) target = k[LANE_W-1:0];
      end
    end
    for (int u = 0; u < UNITS; u++) begin
      code = codes[7*(UNITS*target+u)+:7];
      expected[7*u+:7] = {round[1:0], 5'd0};
      if (dense) begin
        expected[7*u+:7] = beam_positions[7*u+:7];
        if (code <= 7'd64 && anchor_count(code) + 5'd1 >= round) begin
          expected[7*u+:7] = anchor_position(code, round - 5'd2);
        end
      end
      expected_moved[u] = dense && (expected[7*u+:7] != beam_positions[7*u+:7]);
    end
  end

  a_round_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_state && !abandon && (step == 5'd0) |-> round_lanes == lanes);
  a_positions :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_state && !abandon |-> positions == expected);
  a_positions_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_state && !abandon |-> moved == expected_moved);

endmodule

bind dwd_block_planner dwd_planner_position_checker #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_planner_position_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .round_state   (state_reg == S_ROUND),
    .abandon       (abandon_reg),
    .round         (round_reg),
    .step          (step_reg),
    .lane          (lane_reg),
    .lane_last     (lane_last_reg),
    .codes         (codes_reg),
    .round_lanes   (round_lanes_reg),
    .positions     (positions_reg),
    .moved         (position_moved_reg),
    .beam_positions(beam_positions_reg)
);

// Assertions on the planner's anchor rows
module dwd_planner_rows_checker #(
    parameter integer NEAR_DEPTH  = 32,
    parameter integer NEAR_ADDR_W = 5
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 row_write_next,
    input wire                 next_busy,
    input wire [NEAR_ADDR_W:0] rows_done,
    input wire [NEAR_ADDR_W:0] rows_used,
    input wire [NEAR_ADDR_W:0] next_rows_done
);

  // Rows of the next event only while it is held, and no half of the row
  // memory ever holds more rows than it has
  a_next_rows :
  assert property (@(posedge clk) disable iff (!rst_n) row_write_next |-> next_busy);
  a_rows_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_done - rows_used <= NEAR_DEPTH[NEAR_ADDR_W:0]);
  a_rows_next :
  assert property (@(posedge clk) disable iff (!rst_n) next_rows_done <= NEAR_DEPTH[NEAR_ADDR_W:0]);

endmodule

bind dwd_planner_rows dwd_planner_rows_checker #(
    .NEAR_DEPTH (NEAR_DEPTH),
    .NEAR_ADDR_W(NEAR_ADDR_W)
) u_planner_rows_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .row_write_next(row_write_next),
    .next_busy     (next_busy),
    .rows_done     (rows_done_reg),
    .rows_used     (rows_used_reg),
    .next_rows_done(next_rows_done_reg)
);

// Assertions on tag reuse and drops in the focusing generator
module dwd_focus_tag_checker #(
    parameter integer BUFFER_DEPTH = 128,
    parameter integer COUNT_W      = 8,
    parameter integer HEADER_PTR_W = 2
) (
    input wire       clk,
    input wire       rst_n,
    input wire       evt_take,
    input wire [1:0] evt_tag,
    input wire       drop_valid,
    input wire [1:0] drop_tag,
    input wire       issue_valid,
    input wire [1:0] issue_tag,
    input wire       result_valid,
    input wire [1:0] result_tag,
    input wire       fb_valid,
    input wire [1:0] fb_tag,
    input wire       fc_valid,
    input wire [1:0] fc_tag,
    input wire                    out_header,
    input wire [  HEADER_PTR_W:0] header_level,
    input wire                    buffer_write,
    input wire [     COUNT_W-1:0] buffer_filled,
    input wire                    buffer_held,
    input wire [     COUNT_W-1:0] buffer_reserved
);

  localparam [HEADER_PTR_W:0] HEADER_DEPTH = 1 << HEADER_PTR_W;
  localparam [COUNT_W-1:0] BUFFER_SIZE = BUFFER_DEPTH[COUNT_W-1:0];


  // Evaluations of every tag between the pool's issue register and the end
  // of its pipelines
  reg [7:0] in_flight[0:3];
  reg [3:0] dropped;
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped <= 4'd0;
      for (t = 0; t < 4; t = t + 1) begin
        in_flight[t] <= 8'd0;
      end
    end else begin
      for (t = 0; t < 4; t = t + 1) begin
        in_flight[t] <= in_flight[t] + {7'd0, issue_valid && issue_tag == t[1:0]} -
            {7'd0, result_valid && result_tag == t[1:0]};
        if (drop_valid && drop_tag == t[1:0]) begin
          dropped[t] <= 1'b1;
        end else if (evt_take && evt_tag == t[1:0]) begin
          dropped[t] <= 1'b0;
        end
      end
    end
  end

  // No evaluation of a tag is in flight when an event of that tag is taken
  a_accept_pool_idle :
  assert property (@(posedge clk) disable iff (!rst_n) evt_take |-> in_flight[evt_tag] == 8'd0);
  a_pool_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(result_valid && in_flight[result_tag] == 8'd0));

  // From the cycle after a drop until the tag is taken again, nothing of the
  // tag leaves the unit
  a_dropped_header :
  assert property (@(posedge clk) disable iff (!rst_n) fb_valid |-> !dropped[fb_tag]);
  a_dropped_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fc_valid |-> !dropped[fc_tag]);

  // The header queue and the delay buffer always have the room that was
  // reserved
  a_header_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_header |-> header_level != HEADER_DEPTH);
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write |-> buffer_filled + {{(COUNT_W - 1) {1'b0}}, buffer_held} < BUFFER_SIZE);
  a_buffer_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_reserved <= BUFFER_SIZE &&
      buffer_filled + {{(COUNT_W - 1) {1'b0}}, buffer_held} <= buffer_reserved);

endmodule

bind dwd_focus dwd_focus_tag_checker #(
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .COUNT_W     (COUNT_W),
    .HEADER_PTR_W(HEADER_PTR_W)
) u_focus_tag_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .evt_take       (evt_valid && evt_ready),
    .evt_tag        (evt_tag),
    .drop_valid     (drop_valid),
    .drop_tag       (drop_tag),
    .issue_valid    (issue_valid),
    .issue_tag      (issue_tag),
    .result_valid   (u_pool.unit0_take),
    .result_tag     (u_pool.unit0_tag),
    .fb_valid       (fb_valid),
    .fb_tag         (fb_context[1:0]),
    .fc_valid       (fc_valid),
    .fc_tag         (fc_tag),
    .out_header     (out_header),
    .header_level   (header_level),
    .buffer_write   (buffer_write),
    .buffer_filled  (filled_reg),
    .buffer_held    (fc_valid_reg),
    .buffer_reserved(reserved_reg)
);

// Assertions on the purging tag FIFO
module dwd_tag_fifo_checker #(
    parameter integer DEPTH = 4,
    parameter integer PTR_W = 2
) (
    input wire           clk,
    input wire           rst_n,
    input wire [    3:0] dropped,
    input wire           drop_valid,
    input wire [    1:0] drop_tag,
    input wire [    3:0] held,
    input wire           m_valid,
    input wire           m_ready,
    input wire [    1:0] m_tag,
    input wire [PTR_W:0] level
);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH[PTR_W:0]);
  a_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> level != {(PTR_W + 1) {1'b0}});
  a_no_dropped_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (held & dropped) == 4'd0);
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready && !(drop_valid && drop_tag == m_tag) |=> m_valid);

endmodule

bind dwd_tag_fifo dwd_tag_fifo_checker #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_tag_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .dropped   (dropped),
    .drop_valid(drop_valid),
    .drop_tag  (drop_tag),
    .held      (held),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_tag     (m_tag),
    .level     (level)
);
