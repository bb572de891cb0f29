// Sum of the lane products of one beam unit: a 4:2 compressor tree in
// carry-save form, a pipeline register, then one carry-propagate adder.

`include "dwd_defs.vh"

module dwd_lane_sum #(
    parameter integer LANES = 16
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            in_valid,
    input  wire [LANES*`DWD_PRODUCT_W-1:0] in_products,
    output wire [          `DWD_SUM_W-1:0] out_sum
);

  localparam integer PRODUCT_W = `DWD_PRODUCT_W;
  localparam integer SUM_W = `DWD_SUM_W;
  localparam integer LEVELS = (LANES == 16) ? 3 : 2;

  // Vectors of level l start at 2*LANES - (2*LANES >> l)
  wire [SUM_W-1:0] vector    [0:2*LANES-1];

  reg              valid_reg;
  reg  [SUM_W-1:0] sum_reg;
  reg  [SUM_W-1:0] carry_reg;
  reg  [SUM_W-1:0] total_reg;

  genvar lane;
  genvar level;
  genvar group;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_extend
      assign vector[lane] = {
        {(SUM_W - PRODUCT_W) {in_products[PRODUCT_W*lane+PRODUCT_W-1]}},
        in_products[PRODUCT_W*lane+:PRODUCT_W]
      };
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (group = 0; group < (LANES >> level) / 4; group = group + 1) begin : g_group
        dwd_compressor_4to2 #(
            .WIDTH(SUM_W)
        ) u_compressor (
            .in_a     (vector[2*LANES-(2*LANES>>level)+4*group]),
            .in_b     (vector[2*LANES-(2*LANES>>level)+4*group+1]),
            .in_c     (vector[2*LANES-(2*LANES>>level)+4*group+2]),
            .in_d     (vector[2*LANES-(2*LANES>>level)+4*group+3]),
            .out_sum  (vector[2*LANES-(LANES>>level)+2*group]),
            .out_carry(vector[2*LANES-(LANES>>level)+2*group+1])
        );
      end
    end
  endgenerate

  // Carry-save register, then the final add
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      sum_reg   <= vector[2*LANES-(2*LANES>>LEVELS)];
      carry_reg <= vector[2*LANES-(2*LANES>>LEVELS)+1];
    end
    if (valid_reg) begin
      total_reg <= sum_reg + carry_reg;
    end
  end

  assign out_sum = total_reg;

endmodule
