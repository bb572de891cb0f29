// Delay steppers of the focusing generator. The span scheduler converts every
// pair's spans a block ahead into a short queue per pair, and a pair loads the
// head of its queue where its own span starts, then steps by additions.
// Rounding to 1/16 and the step clamp follow, with each block starting from
// the pair's last delay of the previous tile. A drop purges the tag's blocks
// and spans at once, and their rounds are released as if they were stepped.
module dwd_delay_stepper #(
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
    input  wire [             63:0] hold_values,

    // Anchor rounds and span conversion
    input  wire                    round_done,
    output wire [             4:0] slot_release,
    output wire [       UNITS-1:0] conv_valid,
    output wire [SLOT_W*UNITS-1:0] conv_start_slot,
    output wire [SLOT_W*UNITS-1:0] conv_end_slot,
    output wire [     4*UNITS-1:0] conv_lane,
    output wire [     3*UNITS-1:0] conv_shift,
    output wire [INFO_W*UNITS-1:0] conv_info,
    input  wire [       UNITS-1:0] conv_out_valid,
    input  wire [INFO_W*UNITS-1:0] conv_out_info,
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

    // Tags that still have work here, a cycle late
    output reg [3:0] tag_busy
);

  `include "dwd_defs.vh"
  `include "dwd_build.vh"

  localparam integer DIFF_W = 274;
  localparam integer D0_W = 54;
  localparam integer DN_W = 44;
  localparam integer LAST_DEPTH = GROUPS_MAX * 4;
  localparam integer LAST_ADDR_W = GROUP_W + 2;

  // Dropped tags, registered here so that the wide purge logic starts from a
  // register. Everything below purges a cycle after the drop.
  reg [3:0] dropped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_reg <= 4'd0;
    end else begin
      dropped_reg <= dropped;
    end
  end

  // Span scheduler
  wire head_valid;
  wire [33:0] head_context;
  wire next_valid;
  wire [33:0] next_context;
  wire head_done;
  wire [UNITS-1:0] push_valid;
  wire [4*UNITS-1:0] push_lane;
  wire [SLOTS*UNITS-1:0] lent;
  wire [4*SLOTS*UNITS-1:0] owner;
  wire [SLOTS*UNITS-1:0] ext_empty;
  wire [PAIRS-1:0] queue_full;
  wire [3*PAIRS-1:0] queue_count;
  wire [7*UNITS-1:0] push_end;
  wire [2*UNITS-1:0] push_tag;
  wire [UNITS-1:0] push_dead;
  wire [PAIRS-1:0] queue_pop;
  wire [3:0] scheduler_busy;

  dwd_span_scheduler #(
      .LANES (LANES),
      .UNITS (UNITS),
      .SLOT_W(SLOT_W),
      .DEPTH (DEPTH),
      .SLOTS (SLOTS),
      .EXT   (EXT),
      .INFO_W(INFO_W)
  ) u_scheduler (
      .clk            (clk),
      .rst_n          (rst_n),
      .dropped        (dropped_reg),
      .blk_valid      (blk_valid),
      .blk_ready      (blk_ready),
      .blk_context    (blk_context),
      .blk_last_round (blk_last_round),
      .blk_codes      (blk_codes),
      .round_done     (round_done),
      .slot_release   (slot_release),
      .conv_valid     (conv_valid),
      .conv_start_slot(conv_start_slot),
      .conv_end_slot  (conv_end_slot),
      .conv_lane      (conv_lane),
      .conv_shift     (conv_shift),
      .conv_info      (conv_info),
      .conv_out_valid (conv_out_valid),
      .conv_out_info  (conv_out_info),
      .push_valid     (push_valid),
      .push_lane      (push_lane),
      .push_end       (push_end),
      .push_tag       (push_tag),
      .push_dead      (push_dead),
      .queue_pop      (queue_pop),
      .queue_count    (queue_count),
      .lent           (lent),
      .owner          (owner),
      .ext_empty      (ext_empty),
      .head_valid     (head_valid),
      .head_context   (head_context),
      .next_valid     (next_valid),
      .next_context   (next_context),
      .head_done      (head_done),
      .tag_busy       (scheduler_busy)
  );

  // Stepper control. The running block is the window's head, and the block
  // behind it starts in the cycle the head ends.
  reg run_reg;
  reg [33:0] block_context_reg;
  reg [6:0] index_reg;
  reg previous_valid_reg;
  reg [5:0] previous_place_reg;
  reg same_place_reg;

  wire [PAIRS-1:0] pair_ready;
  wire block_dropped = dropped_reg[block_context_reg[1:0]];
  wire run_purge = run_reg && block_dropped;
  wire emit_index = (index_reg < block_context_reg[22:16]);
  wire emit = emit_index;
  wire first = (index_reg == 7'd0);
  wire header = first;
  wire last_index = (index_reg == block_context_reg[22:16] - 7'd1);
  wire issue = run_reg && !block_dropped && (pair_ready == {PAIRS{1'b1}}) &&
      (!emit || buffer_space) && (!header || header_space);

  // A block runs to its last output, but at least to index 3. The last-delay
  // write of a place lands two cycles after its block, and a short block in
  // between keeps the next read of that place off the write.
  wire [6:0] end_index = (block_context_reg[22:16] < 7'd4) ? 7'd3 : block_context_reg[22:16] - 7'd1;
  wire [6:0] index_next = index_reg + 7'd1;
  wire emit_next = (index_next < block_context_reg[22:16]);
  wire block_end = issue && (index_reg == end_index);
  wire start_next = block_end && next_valid;
  wire start_head = !run_reg && head_valid;
  wire block_start = start_next || start_head;
  wire [33:0] start_context = start_next ? next_context : head_context;
  wire [5:0] start_place = {start_context[11:10], start_context[15:12]};

  assign head_done = block_end;
  assign issue_emit = issue && emit;
  assign issue_header = issue && header;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg            <= 1'b0;
      index_reg          <= 7'd0;
      previous_valid_reg <= 1'b0;
    end else begin
      if (issue) begin
        index_reg <= index_reg + 7'd1;
      end
      if (block_end) begin
        previous_valid_reg <= !block_context_reg[25];
        run_reg <= 1'b0;
      end
      if (run_purge) begin
        previous_valid_reg <= 1'b0;
        run_reg <= 1'b0;
      end
      if (block_start) begin
        run_reg   <= 1'b1;
        index_reg <= 7'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (block_end) begin
      previous_place_reg <= {block_context_reg[11:10], block_context_reg[15:12]};
    end
    if (block_start) begin
      block_context_reg <= start_context;
      same_place_reg    <= (block_end || previous_valid_reg) &&
          (start_place == (block_end ? {block_context_reg[11:10], block_context_reg[15:12]} :
          previous_place_reg));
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
      .rd_en  (block_start),
      .rd_addr({start_place[5:4], start_place[GROUP_W-1:0]}),
      .rd_data(last_delay),
      .wr_en  (last_write_reg),
      .wr_addr(last_write_addr_reg),
      .wr_data(delay_state)
  );

  // Pipeline: issue, round, clamp
  reg        round_valid_reg;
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
      out_valid       <= 1'b0;
      out_header      <= 1'b0;
      last_write_reg  <= 1'b0;
    end else begin
      round_valid_reg <= issue;
      out_valid       <= round_valid_reg && round_emit_reg;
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
    round_context_reg   <= block_context_reg;
    out_last            <= round_last_reg;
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

  // Tags with work here: the block being taken, the window, conversions in
  // flight, live queued spans, the running block and the outputs behind it
  wire [4*PAIRS-1:0] queue_busy;
  wire [UNITS-1:0] result_local;
  wire [UNITS-1:0] refill_valid;
  wire [4*UNITS-1:0] refill_lane;
  wire [DIFF_W*UNITS-1:0] refill_diffs;
  wire [7*UNITS-1:0] refill_end;
  wire [2*UNITS-1:0] refill_tag;
  wire [UNITS-1:0] refill_dead;
  wire [4*UNITS-1:0] near_busy;
  reg [3:0] holding;
  integer t;
  integer q;

  always @* begin
    for (t = 0; t < 4; t = t + 1) begin
      holding[t] = scheduler_busy[t] || (blk_valid && blk_ready && (blk_context[1:0] == t[1:0])) ||
          (run_reg && (block_context_reg[1:0] == t[1:0])) ||
          (round_valid_reg && (round_context_reg[1:0] == t[1:0])) ||
          ((out_valid || out_header) && (out_context[1:0] == t[1:0]));
      for (q = 0; q < PAIRS; q = q + 1) begin
        if (queue_busy[4*q+t]) begin
          holding[t] = 1'b1;
        end
      end
      for (q = 0; q < UNITS; q = q + 1) begin
        if (near_busy[4*q+t]) begin
          holding[t] = 1'b1;
        end
      end
    end
  end

  // Registered for timing. A block taken from the block queue counts from the
  // cycle it is taken, so the unit's guard sees no gap between the queue and
  // the window.
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= 4'd0;
    end else begin
      tag_busy <= holding;
    end
  end

  // Near-span store of every unit, and what goes into each pair's queue

  genvar n;
  generate
    for (n = 0; n < UNITS; n = n + 1) begin : g_near
      wire [LANES-1:0] unit_full;
      genvar m;

      for (m = 0; m < LANES; m = m + 1) begin : g_lane
        assign unit_full[m] = queue_full[m*UNITS+n];
      end

      dwd_near_store #(
          .LANES (LANES),
          .SLOTS (SLOTS),
          .EXT   (EXT),
          .DIFF_W(DIFF_W)
      ) u_near (
          .clk         (clk),
          .rst_n       (rst_n),
          .dropped     (dropped_reg),
          .result_valid(push_valid[n]),
          .result_lane (push_lane[4*n+:4]),
          .result_diffs(conv_out_diffs[DIFF_W*n+:DIFF_W]),
          .result_end  (push_end[7*n+:7]),
          .result_tag  (push_tag[2*n+:2]),
          .result_dead (push_dead[n]),
          .queue_full  (unit_full),
          .result_local(result_local[n]),
          .lent        (lent[SLOTS*n+:SLOTS]),
          .owner       (owner[4*SLOTS*n+:4*SLOTS]),
          .empty       (ext_empty[SLOTS*n+:SLOTS]),
          .refill_valid(refill_valid[n]),
          .refill_lane (refill_lane[4*n+:4]),
          .refill_diffs(refill_diffs[DIFF_W*n+:DIFF_W]),
          .refill_end  (refill_end[7*n+:7]),
          .refill_tag  (refill_tag[2*n+:2]),
          .refill_dead (refill_dead[n]),
          .busy        (near_busy[4*n+:4])
      );
    end
  endgenerate

  // Pair steppers
  wire [7:0] out_mask = out_context[33:26];

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      localparam integer UNIT = p % UNITS;
      localparam integer LANE = p / UNITS;

      dwd_delay_pair #(
          .LANE  (LANE),
          .DEPTH (DEPTH),
          .D0_W  (D0_W),
          .DN_W  (DN_W),
          .DIFF_W(DIFF_W)
      ) u_pair (
          .clk         (clk),
          .rst_n       (rst_n),
          .dropped     (dropped_reg),
          .issue       (issue),
          .block_start (block_start),
          .index_next  (index_next),
          .emit_next   (emit_next),
          .round_valid (round_valid_reg),
          .round_first (round_first_reg),
          .round_same  (round_same_reg),
          .round_tile0 (round_tile0_reg),
          .mask        (out_mask[UNIT]),
          .ready       (pair_ready[p]),
          .refill_valid(refill_valid[UNIT]),
          .refill_lane (refill_lane[4*UNIT+:4]),
          .refill_diffs(refill_diffs[DIFF_W*UNIT+:DIFF_W]),
          .refill_end  (refill_end[7*UNIT+:7]),
          .refill_tag  (refill_tag[2*UNIT+:2]),
          .refill_dead (refill_dead[UNIT]),
          .result_local(result_local[UNIT]),
          .result_lane (push_lane[4*UNIT+:4]),
          .result_diffs(conv_out_diffs[DIFF_W*UNIT+:DIFF_W]),
          .result_end  (push_end[7*UNIT+:7]),
          .result_tag  (push_tag[2*UNIT+:2]),
          .result_dead (push_dead[UNIT]),
          .queue_pop   (queue_pop[p]),
          .queue_full  (queue_full[p]),
          .queue_count (queue_count[3*p+:3]),
          .queue_busy  (queue_busy[4*p+:4]),
          .last_delay  (last_delay[20*p+:20]),
          .delay_state (delay_state[20*p+:20]),
          .out_delay   (out_delay[20*p+:20])
      );
    end
  endgenerate

endmodule
