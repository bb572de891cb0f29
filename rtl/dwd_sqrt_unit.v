// Pipelined integer square root, floor(sqrt(radicand)), one root bit per
// stage by the restoring digit recurrence. Latency is IN_W/2 + 1 cycles.
module dwd_sqrt_unit #(
    parameter integer IN_W = 68
) (
    input  wire              clk,
    input  wire [  IN_W-1:0] radicand,
    output wire [IN_W/2-1:0] root
);

  localparam integer ROOT_W = IN_W / 2;
  localparam integer REM_W = ROOT_W + 2;

  reg     [  IN_W-1:0] rest_reg     [  0:ROOT_W];
  reg     [ REM_W-1:0] remainder_reg[  0:ROOT_W];
  reg     [ROOT_W-1:0] root_reg     [  0:ROOT_W];

  reg     [ REM_W-1:0] shifted      [0:ROOT_W-1];
  reg     [ REM_W-1:0] trial        [0:ROOT_W-1];
  reg     [ROOT_W-1:0] taken;

  integer              k;

  // After j root bits the remainder is at most twice the root, so it has
  // j + 1 bits. Clearing the bits above lets synthesis narrow every stage.
  function [REM_W-1:0] remainder_mask;
    input integer bits;
    integer b;
    begin
      for (b = 0; b < REM_W; b = b + 1) begin
        remainder_mask[b] = (b <= bits);
      end
    end
  endfunction

  // Trial subtraction of (4*root + 1) per stage
  always @* begin
    for (k = 0; k < ROOT_W; k = k + 1) begin
      shifted[k] = {remainder_reg[k][ROOT_W-1:0], rest_reg[k][IN_W-1:IN_W-2]};
      trial[k]   = {root_reg[k], 2'b01};
      taken[k]   = (shifted[k] >= trial[k]);
    end
  end

  always @(posedge clk) begin
    rest_reg[0]      <= radicand;
    remainder_reg[0] <= {REM_W{1'b0}};
    root_reg[0]      <= {ROOT_W{1'b0}};
    for (k = 0; k < ROOT_W; k = k + 1) begin
      rest_reg[k+1] <= {rest_reg[k][IN_W-3:0], 2'b00};
      remainder_reg[k+1] <= (taken[k] ? (shifted[k] - trial[k]) : shifted[k]) & remainder_mask(
          k + 1
      );
      root_reg[k+1] <= {root_reg[k][ROOT_W-2:0], taken[k]};
    end
  end

  assign root = root_reg[ROOT_W];

endmodule
