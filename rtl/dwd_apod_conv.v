// Millimetres to Q.12 sample units, (value * scale) >>> 20 in two stages

module dwd_apod_conv (
    input  wire               clk,
    input  wire               enable,
    input  wire signed [20:0] in_value,
    input  wire        [25:0] scale,
    output wire signed [26:0] out_samples
);

  // Partial products on the two halves of the scale
  reg signed  [34:0] high_product_reg;
  reg signed  [34:0] low_product_reg;
  reg signed  [26:0] samples_reg;

  wire signed [47:0] full_product;

  always @(posedge clk) begin
    if (enable) begin
      high_product_reg <= in_value * $signed({1'b0, scale[25:13]});
      low_product_reg  <= in_value * $signed({1'b0, scale[12:0]});
    end
  end

  assign full_product = ({{13{high_product_reg[34]}}, high_product_reg} <<< 13)
      + {{13{low_product_reg[34]}}, low_product_reg};

  always @(posedge clk) begin
    if (enable) begin
      samples_reg <= full_product[46:20];
    end
  end

  assign out_samples = samples_reg;

endmodule
