// Stepper time of the focusing generator per block, bound into dwd_delay_stepper

module dwd_stepper_perf_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic        run,
    input logic        issue,
    input logic        emit,
    input logic        shadow_wait,
    input logic        rounds_wait,
    input logic        buffer_wait,
    input logic        block_end,
    input logic        dropped,
    input logic [33:0] block_context
);

  // Where a stepper cycle goes, first match wins. An anchor wait is a span
  // start whose queue is empty while rounds of the block are still in the
  // pool, a conversion wait one after every round of the block is in.
  localparam integer KINDS = 7;
  localparam integer KIND_OUTPUT = 0;
  localparam integer KIND_PAST_END = 1;
  localparam integer KIND_ANCHORS = 2;
  localparam integer KIND_CONVERT = 3;
  localparam integer KIND_BUFFER = 4;
  localparam integer KIND_HEADERS = 5;
  localparam integer KIND_NO_BLOCK = 6;

  // Context fields
  localparam integer CTX_TILE = 2;
  localparam integer CTX_PASS = 10;
  localparam integer CTX_GROUP = 12;
  localparam integer CTX_COUNT = 16;

  bit shown;

  initial begin
    int minimum;
    shown = $value$plusargs("min_utilization=%d", minimum) && minimum > 0;
  end

  integer kind;

  always_comb begin
    if (!run) kind = KIND_NO_BLOCK;
    else if (issue) kind = emit ? KIND_OUTPUT : KIND_PAST_END;
    else if (shadow_wait) kind = rounds_wait ? KIND_ANCHORS : KIND_CONVERT;
    else if (buffer_wait) kind = KIND_BUFFER;
    else kind = KIND_HEADERS;
  end

  longint cycles[KINDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < KINDS; k++) cycles[k] = 0;
    end else begin
      cycles[kind] = cycles[kind] + 1;
      if (block_end) begin
        if (shown && !dropped)
          $display(
              "focus tag %0d stepper block tile %0d pass %0d group %0d: %0d outputs, cycles: outputs %0d, past end %0d, anchors %0d, conversion %0d, buffer full %0d, header queue full %0d, no block %0d",
              block_context[1:0],
              block_context[CTX_TILE+:8],
              block_context[CTX_PASS+:2],
              block_context[CTX_GROUP+:4],
              block_context[CTX_COUNT+:7],
              cycles[KIND_OUTPUT],
              cycles[KIND_PAST_END],
              cycles[KIND_ANCHORS],
              cycles[KIND_CONVERT],
              cycles[KIND_BUFFER],
              cycles[KIND_HEADERS],
              cycles[KIND_NO_BLOCK]
          );
        for (int k = 0; k < KINDS; k++) cycles[k] = 0;
      end
    end
  end

endmodule

bind dwd_delay_stepper dwd_stepper_perf_monitor u_stepper_perf_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .run(run_reg),
    .issue(issue),
    .emit(emit),
    .shadow_wait(pair_ready != {PAIRS{1'b1}}),
    .rounds_wait(!u_scheduler.head_rounds_in),
    .buffer_wait(emit && !buffer_space),
    .block_end(block_end),
    .dropped(block_dropped),
    .block_context(block_context_reg)
);
