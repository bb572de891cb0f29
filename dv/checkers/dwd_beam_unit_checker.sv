// Transmit weight through the beam unit, bound into every dwd_beam_unit and
// watching the accumulator's own input ports
`include "dwd_defs.vh"

module dwd_beam_unit_checker (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     unit_valid,
    input logic [`DWD_WEIGHT_W-1:0] tx_weight,
    input logic                     acc_valid,
    input logic [`DWD_WEIGHT_W-1:0] acc_tx_weight
);

  // Six lane stages and two sum stages
  localparam integer STAGES = 8;

  // $past looks STAGES cycles back here, so the check waits that long after a
  // reset. A disable condition reads current values, hence $sampled.
  logic [STAGES-1:0] reset_recent;

  always_ff @(posedge clk) reset_recent <= {reset_recent[STAGES-2:0], !rst_n};

  // A beat reaches the accumulator with the weight it came in with
  weight_with_its_beat :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(|reset_recent))
      acc_valid |-> $past(
      unit_valid, STAGES
  ) && (acc_tx_weight == $past(
      tx_weight, STAGES
  )));

endmodule

bind dwd_beam_unit dwd_beam_unit_checker u_beam_unit_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .unit_valid   (unit_valid),
    .tx_weight    (tx_weight),
    .acc_valid    (u_tile_acc.in_valid),
    .acc_tx_weight(u_tile_acc.in_tx_weight)
);
