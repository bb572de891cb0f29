// Pipelined signed multiplier for the focusing pool, fixed latency of 6
//
// Operands are split into 16-bit magnitude chunks so that every stage holds
// at most one 16x16 product or one carry-propagate add.
module dwd_focus_mult #(
    parameter integer A_W = 16,
    parameter integer B_W = 16
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output wire signed [A_W+B_W-1:0] product
);

  localparam integer CHUNK_W = 16;
  localparam integer MAG_W = 48;

  reg     [MAG_W-1:0] a_mag_reg;
  reg     [MAG_W-1:0] b_mag_reg;
  reg     [      5:0] negative_reg;
  reg     [     31:0] partial_reg                              [0:8];
  reg     [     79:0] row_reg                                  [0:2];
  reg     [     95:0] upper_sum_reg;
  reg     [     79:0] row_top_reg;
  reg     [     95:0] sum_reg;
  reg     [     95:0] product_reg;

  wire    [MAG_W-1:0] a_wide = {{(MAG_W - A_W) {a[A_W-1]}}, a};
  wire    [MAG_W-1:0] b_wide = {{(MAG_W - B_W) {b[B_W-1]}}, b};

  integer             i;
  integer             j;

  // Magnitudes and sign
  always @(posedge clk) begin
    a_mag_reg <= a[A_W-1] ? (~a_wide + 1'b1) : a_wide;
    b_mag_reg <= b[B_W-1] ? (~b_wide + 1'b1) : b_wide;
    negative_reg <= {negative_reg[4:0], a[A_W-1] ^ b[B_W-1]};
  end

  // Partial products
  always @(posedge clk) begin
    for (i = 0; i < 3; i = i + 1) begin
      for (j = 0; j < 3; j = j + 1) begin
        partial_reg[3*i+j] <= a_mag_reg[CHUNK_W*i+:CHUNK_W] * b_mag_reg[CHUNK_W*j+:CHUNK_W];
      end
    end
  end

  // Rows: the outer products do not overlap, so one add per row
  always @(posedge clk) begin
    for (i = 0; i < 3; i = i + 1) begin
      row_reg[i] <= {16'd0, partial_reg[3*i+2], partial_reg[3*i]} +
          {32'd0, partial_reg[3*i+1], 16'd0};
    end
  end

  // Column sum in two adds
  always @(posedge clk) begin
    upper_sum_reg <= {16'd0, row_reg[0]} + {row_reg[1], 16'd0};
    row_top_reg   <= row_reg[2];
    sum_reg       <= upper_sum_reg + {row_top_reg[63:0], 32'd0};
  end

  always @(posedge clk) begin
    product_reg <= negative_reg[4] ? (~sum_reg + 1'b1) : sum_reg;
  end

  assign product = product_reg[A_W+B_W-1:0];

endmodule
