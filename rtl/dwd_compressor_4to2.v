// Row of 4:2 compressors in carry-save form
//
// Each bit position is two full adders, with the first adder's carry passed
// one position up as the horizontal carry. That carry does not ripple, since
// it depends only on the inputs, which keeps the row at two adder delays.
module dwd_compressor_4to2 #(
    parameter integer WIDTH = 32
) (
    input  wire [WIDTH-1:0] in_a,
    input  wire [WIDTH-1:0] in_b,
    input  wire [WIDTH-1:0] in_c,
    input  wire [WIDTH-1:0] in_d,
    output wire [WIDTH-1:0] out_sum,
    output wire [WIDTH-1:0] out_carry
);

  wire [WIDTH-1:0] first_sum;
  wire [WIDTH-2:0] first_carry;
  wire [WIDTH-1:0] horizontal_in;
  wire [WIDTH-2:0] second_carry;

  // First full adder per bit
  assign first_sum     = in_a ^ in_b ^ in_c;
  // Carries out of the top position drop, since the sum is modulo 2^WIDTH
  assign first_carry   = (in_a[WIDTH-2:0] & in_b[WIDTH-2:0]) | (in_a[WIDTH-2:0] & in_c[WIDTH-2:0]) |
      (in_b[WIDTH-2:0] & in_c[WIDTH-2:0]);

  // Horizontal carry into the next position
  assign horizontal_in = {first_carry, 1'b0};

  // Second full adder per bit
  assign out_sum       = first_sum ^ in_d ^ horizontal_in;
  assign second_carry  = (first_sum[WIDTH-2:0] & in_d[WIDTH-2:0]) |
      (first_sum[WIDTH-2:0] & horizontal_in[WIDTH-2:0]) | (in_d[WIDTH-2:0] & horizontal_in[WIDTH-2:0]);
  assign out_carry     = {second_carry, 1'b0};

endmodule
