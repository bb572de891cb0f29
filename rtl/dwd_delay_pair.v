// Delay stepper of one (lane, unit) pair. The pair loads the head of its span
// queue where its own span starts, and otherwise steps the differences it
// keeps by additions. Each delay is rounded to 1/16 and clamped so that it
// never falls below the previous output or passes it by more than one sample.
// A block's first output is clamped against the pair's last delay of the
// previous tile.
module dwd_delay_pair #(
    parameter integer LANE   = 0,
    parameter integer DEPTH  = 4,
    parameter integer D0_W   = 54,
    parameter integer DN_W   = 44,
    parameter integer DIFF_W = 274
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] dropped,

    // Stepper control
    input  wire       issue,
    input  wire       block_start,
    input  wire [6:0] index_next,
    input  wire       emit_next,
    input  wire       round_valid,
    input  wire       round_first,
    input  wire       round_same,
    input  wire       round_tile0,
    input  wire       mask,
    output wire       ready,

    // Spans of the pair's unit, from its converter and its near-span store
    input  wire              refill_valid,
    input  wire [       3:0] refill_lane,
    input  wire [DIFF_W-1:0] refill_diffs,
    input  wire [       6:0] refill_end,
    input  wire [       1:0] refill_tag,
    input  wire              refill_dead,
    input  wire              result_local,
    input  wire [       3:0] result_lane,
    input  wire [DIFF_W-1:0] result_diffs,
    input  wire [       6:0] result_end,
    input  wire [       1:0] result_tag,
    input  wire              result_dead,
    output wire              queue_pop,
    output wire              queue_full,
    output wire [       2:0] queue_count,
    output wire [       3:0] queue_busy,

    // Delays
    input  wire [19:0] last_delay,
    output wire [19:0] delay_state,
    output wire [19:0] out_delay
);

  reg [D0_W-1:0] d0_reg;
  reg [DN_W-1:0] d1_reg;
  reg [DN_W-1:0] d2_reg;
  reg [DN_W-1:0] d3_reg;
  reg [DN_W-1:0] d4_reg;
  reg [DN_W-1:0] d5_reg;
  reg [19:0] rounded_reg;
  reg [19:0] delay_reg;

  // Span queue and the start of the pair's next span in the block
  wire queue_valid;
  wire queue_dead;
  wire [6:0] queue_end;
  wire [DIFF_W-1:0] queue_step;
  wire [21:0] queue_whole;
  reg [6:0] next_start_reg;
  reg start_reg;

  assign ready = !start_reg || (queue_valid && !queue_dead);

  wire load = issue && start_reg;

  assign queue_pop = load || (queue_valid && queue_dead);

  localparam [3:0] LANE_ID = LANE[3:0];
  wire refill_here = refill_valid && (refill_lane == LANE_ID);
  wire result_here = result_local && (result_lane == LANE_ID);

  dwd_span_queue #(
      .DEPTH(DEPTH),
      .D0_W (D0_W),
      .DN_W (DN_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .dropped   (dropped),
      .push      (refill_here || result_here),
      .push_diffs(refill_here ? refill_diffs : result_diffs),
      .push_end  (refill_here ? refill_end : result_end),
      .push_tag  (refill_here ? refill_tag : result_tag),
      .push_dead (refill_here ? refill_dead : result_dead),
      .pop       (queue_pop),
      .head_valid(queue_valid),
      .head_dead (queue_dead),
      .head_end  (queue_end),
      .head_step (queue_step),
      .head_whole(queue_whole),
      .full      (queue_full),
      .count     (queue_count),
      .busy      (queue_busy)
  );

  // Whether the pair's next span starts at the next output issued. Every
  // pair has a span at index 0.
  wire start_at_loaded = (queue_end == index_next) && emit_next;
  wire start_at_kept = (next_start_reg == index_next) && emit_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= 1'b0;
    end else if (block_start) begin
      start_reg <= 1'b1;
    end else if (issue) begin
      start_reg <= start_reg ? start_at_loaded : start_at_kept;
    end
    if (load) begin
      next_start_reg <= queue_end;
    end
  end

  // At a span start the pair takes the head of its queue, which holds the
  // span already stepped once and rounded, so no adder sits behind the
  // start's wide fan-out
  wire [DIFF_W-1:0] kept;
  wire [21:0] kept_whole;

  dwd_span_step #(
      .D0_W(D0_W),
      .DN_W(DN_W)
  ) u_step (
      .diffs  ({d0_reg, d1_reg, d2_reg, d3_reg, d4_reg, d5_reg}),
      .stepped(kept),
      .whole  (kept_whole)
  );

  wire [21:0] whole = start_reg ? queue_whole : kept_whole;

  always @(posedge clk) begin
    if (issue) begin
      {d0_reg, d1_reg, d2_reg, d3_reg, d4_reg, d5_reg} <= start_reg ? queue_step : kept;
    end
  end

  // Round half up to 1/16 and clamp to 20 bits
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
  wire [19:0] previous = !round_first ? delay_reg : round_same ? delay_reg : last_delay;
  wire [20:0] ceiling = {1'b0, previous} + 21'd16;
  reg  [19:0] clamped;

  always @* begin
    if (round_first && round_tile0) begin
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
    if (round_valid) begin
      delay_reg <= clamped;
    end
  end

  assign delay_state = delay_reg;
  assign out_delay   = mask ? delay_reg : 20'd0;

endmodule
