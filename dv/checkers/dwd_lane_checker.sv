// Lane gating, bound into every dwd_lane
`include "dwd_defs.vh"

module dwd_lane_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      in_zero,
    input logic                      in_over,
    input logic                      live_product_reg,
    input logic                      range_hit,
    input logic [`DWD_PRODUCT_W-1:0] out_product
);

  // A zero or overflowing pair reaches the sum six cycles later as zero
  gated_lane_gives_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && (in_zero || in_over) |-> ##6 out_product == '0);

  idle_lane_gives_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !live_product_reg |-> out_product == '0);

  range_only_when_contributing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && (in_zero || in_over) |=> !range_hit);

endmodule

bind dwd_lane dwd_lane_checker u_lane_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_zero         (in_zero),
    .in_over         (in_over),
    .live_product_reg(live_product_reg),
    .range_hit       (range_hit),
    .out_product     (out_product)
);
