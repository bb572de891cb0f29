// Purge and queue invariants of the delay steppers, bound into dwd_delay_stepper
module dwd_stepper_checker #(
    parameter integer LANES = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] dropped,
    input logic [3:0] tag_busy,
    input logic       issue,
    input logic [1:0] block_tag,
    input logic [1:0] queue_count,
    input logic [1:0] shadow_count,
    input logic [2:0] shadow_claims,
    input logic       conv_begin,
    input logic [1:0] conv_tag,
    input logic       queue_push,
    input logic       queue_pop,
    input logic       shadow_take,
    input logic       conv_done,
    input logic [3:0] pending_any,
    input logic [3:0] pending_top
);

  // The slowest purge waits for a lane walk of the span controller, then
  // reports up to eight purged blocks one a cycle
  localparam integer PURGE_BOUND = LANES + 16;

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_tag
      a_purge_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          dropped[t]
      ) |-> ##[0:PURGE_BOUND] !tag_busy[t])
      else $error("tag %0d still busy %0d cycles after its drop", t, PURGE_BOUND);
    end
  endgenerate

  a_no_dropped_output :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !dropped[block_tag])
  else $error("output issued for dropped tag %0d", block_tag);

  a_no_dropped_conversion :
  assert property (@(posedge clk) disable iff (!rst_n) conv_begin |-> !dropped[conv_tag])
  else $error("conversion started for dropped tag %0d", conv_tag);

  a_handoff_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_count <= 2'd2) && !(queue_push && !queue_pop && queue_count == 2'd2) &&
      !(queue_pop && queue_count == 2'd0))
  else $error("handoff queue of two entries over- or underflows, count %0d", queue_count);

  a_shadow_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_claims <= 3'd2) && !(shadow_take && !conv_done && shadow_count == 2'd0))
  else $error("shadows over- or underflow, %0d claimed", shadow_claims);

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_top & pending_any) == 4'd0)
  else $error("purged blocks waiting to be reported overflow their count");

endmodule

bind dwd_delay_stepper dwd_stepper_checker #(
    .LANES(LANES)
) u_stepper_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .dropped      (dropped),
    .tag_busy     (tag_busy),
    .issue        (issue),
    .block_tag    (block_context_reg[1:0]),
    .queue_count  (queue_count_reg),
    .shadow_count (shadow_count_reg),
    .shadow_claims(shadow_claims),
    .conv_begin   (conv_begin),
    .conv_tag     (ctl_context_reg[1:0]),
    .queue_push   (queue_push),
    .queue_pop    (queue_pop),
    .shadow_take  (shadow_take),
    .conv_done    (conv_done),
    .pending_any  (pending_any),
    .pending_top  ({pending_reg[3][3], pending_reg[2][3], pending_reg[1][3], pending_reg[0][3]})
);
