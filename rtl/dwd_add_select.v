// Carry-select adder, sum modulo 2^W. The upper half is added twice, with
// and without a carry in, so the carry out of the lower half only selects.
module dwd_add_select #(
    parameter integer W = 44
) (
    input  wire [W-1:0] a,
    input  wire [W-1:0] b,
    output wire [W-1:0] sum
);

  localparam integer LOW_W = W / 2;
  localparam integer HIGH_W = W - LOW_W;

  wire [LOW_W:0] low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
  wire [HIGH_W-1:0] high = a[W-1:LOW_W] + b[W-1:LOW_W];
  wire [HIGH_W-1:0] high_carry = a[W-1:LOW_W] + b[W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, 1'b1};

  assign sum = {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};

endmodule
