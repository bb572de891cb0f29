// Purge and queue invariants of the delay steppers and their span scheduler
module dwd_stepper_checker #(
    parameter integer LANES = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] dropped,
    input logic [3:0] tag_busy,
    input logic       issue,
    input logic [1:0] block_tag
);

  // The converters' latency and the window's removal of a dead block bound it
  localparam integer PURGE_BOUND = LANES + 16;

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_tag
      a_purge_in_time :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last)) $rose(
          dropped[t]
      ) |-> ##[0:PURGE_BOUND] !tag_busy[t])
      else $error("tag %0d still busy %0d cycles after its drop", t, PURGE_BOUND);
    end
  endgenerate

  a_no_dropped_output :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !dropped[block_tag])
  else $error("output issued for dropped tag %0d", block_tag);

endmodule

// Span queue: no push into a full queue, no pop of an empty one
module dwd_span_queue_checker #(
    parameter integer DEPTH = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       pop,
    input logic       head_valid,
    input logic [2:0] body_count
);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !pop |-> !(head_valid && (body_count == 3'(DEPTH - 1))))
  else $error("span queue of %0d entries pushed when full", DEPTH);

  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("span queue popped when empty");

endmodule

// Span scheduler: the window holds two blocks, and a unit's count of
// conversions in flight per tag never wraps
module dwd_span_scheduler_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flight_full,
    input logic [1:0] window_count
);

  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) !flight_full)
  else $error("a unit's count of conversions in flight reached 15");

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) window_count <= 2'd2)
  else $error("window of two blocks holds %0d", window_count);

endmodule

// Near-span store: an extension is never written when full, and a result
// goes to exactly one place
module dwd_near_store_checker #(
    parameter integer SLOTS = 4,
    parameter integer EXT   = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SLOTS-1:0] store,
    input logic [SLOTS-1:0] refill,
    input logic [SLOTS-1:0] room
);

  a_extension_room :
  assert property (@(posedge clk) disable iff (!rst_n) (store & ~refill & ~room) == '0)
  else $error("extension of %0d entries written when full", EXT);

  a_one_extension :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store))
  else $error("one result written to two extensions");

endmodule

bind dwd_delay_stepper dwd_stepper_checker #(
    .LANES(LANES)
) u_stepper_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .dropped  (dropped_reg),
    .tag_busy (tag_busy),
    .issue    (issue),
    .block_tag(block_context_reg[1:0])
);

bind dwd_span_queue dwd_span_queue_checker #(
    .DEPTH(DEPTH)
) u_span_queue_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .body_count(body_count_reg)
);

bind dwd_span_scheduler dwd_span_scheduler_checker u_span_scheduler_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flight_full (flight_full),
    .window_count(count_reg)
);

bind dwd_near_store dwd_near_store_checker #(
    .SLOTS(SLOTS),
    .EXT  (EXT)
) u_near_store_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .store (result_store),
    .refill(refill_pick),
    .room  (extension_room)
);
