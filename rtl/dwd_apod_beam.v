// Beam terms of one (unit, anchor) item per cycle: aperture centre and
// half-width, the aperture bounds with their stepping sums, the block's point
// in half-samples, and the normalized reciprocal of the half-width.

module dwd_apod_beam #(
    parameter integer TAG_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [TAG_W-1:0] in_item,
    input  wire [     16:0] in_radius,
    input  wire [     19:0] in_origin_x,
    input  wire [     19:0] in_origin_z,
    input  wire [     15:0] in_sin,
    input  wire [     15:0] in_cos,
    input  wire [     19:0] in_centre,
    input  wire [     15:0] in_drift,
    input  wire [     25:0] scale,
    input  wire [     29:0] min_half16,
    input  wire [     15:0] slope,
    output wire             early_valid,
    output wire [TAG_W-1:0] early_item,
    output wire [     35:0] early_centre16,
    output wire [     26:0] early_low,
    output wire [     26:0] early_high,
    output wire [ 4*36-1:0] early_sums,
    output wire [     19:0] early_point_x,
    output wire [     19:0] early_point_z,
    output wire             late_valid,
    output wire [TAG_W-1:0] late_item,
    output wire [     17:0] late_recip,
    output wire [      5:0] late_exponent
);

  localparam signed [35:0] BOUND_MAX = (1 << 26) - 1;
  localparam signed [35:0] BOUND_MIN = -(1 << 26);

  // Stage 1 and 2: conversions and products
  reg [4:0] valid_reg;
  reg [TAG_W-1:0] item_1_reg, item_2_reg, item_3_reg, item_4_reg, item_5_reg;
  reg signed [33:0] drift_product_1_reg, drift_product_2_reg;
  reg [32:0] slope_product_1_reg, slope_product_2_reg;
  reg signed [33:0] sin_product_1_reg, sin_product_2_reg;
  reg signed [33:0] cos_product_1_reg, cos_product_2_reg;
  reg signed [15:0] drift_1_reg, drift_2_reg, drift_3_reg, drift_4_reg;

  wire signed [26:0] centre12;
  wire signed [26:0] origin_x12;
  wire signed [26:0] origin_z12;

  dwd_apod_conv centre_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({in_centre[19], in_centre}),
      .scale(scale),
      .out_samples(centre12)
  );

  dwd_apod_conv origin_x_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({in_origin_x[19], in_origin_x}),
      .scale(scale),
      .out_samples(origin_x12)
  );

  dwd_apod_conv origin_z_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({in_origin_z[19], in_origin_z}),
      .scale(scale),
      .out_samples(origin_z12)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= {valid_reg[3:0], in_valid};
    end
  end

  always @(posedge clk) begin
    item_1_reg <= in_item;
    drift_product_1_reg <= $signed(in_drift) * $signed({1'b0, in_radius});
    slope_product_1_reg <= in_slope_radius(slope, in_radius);
    sin_product_1_reg <= $signed(in_sin) * $signed({1'b0, in_radius});
    cos_product_1_reg <= $signed(in_cos) * $signed({1'b0, in_radius});
    drift_1_reg <= in_drift;

    item_2_reg <= item_1_reg;
    drift_product_2_reg <= drift_product_1_reg;
    slope_product_2_reg <= slope_product_1_reg;
    sin_product_2_reg <= sin_product_1_reg;
    cos_product_2_reg <= cos_product_1_reg;
    drift_2_reg <= drift_1_reg;
  end

  function [32:0] in_slope_radius;
    input [15:0] value;
    input [16:0] radius;
    begin
      in_slope_radius = value * radius;
    end
  endfunction

  // Stage 3: centre, slope term and point
  reg signed [35:0] centre16_3_reg;
  reg [32:0] slope_term_3_reg;
  reg signed [35:0] point_x_3_reg;
  reg signed [35:0] point_z_3_reg;

  always @(posedge clk) begin
    item_3_reg <= item_2_reg;
    drift_3_reg <= drift_2_reg;
    centre16_3_reg <= ({{9{centre12[26]}}, centre12} <<< 4) + {{2{drift_product_2_reg[33]}}, drift_product_2_reg};
    slope_term_3_reg <= slope_product_2_reg;
    point_x_3_reg <= ({{9{origin_x12[26]}}, origin_x12} <<< 4) + {{2{sin_product_2_reg[33]}}, sin_product_2_reg};
    point_z_3_reg <= ({{9{origin_z12[26]}}, origin_z12} <<< 4) + {{2{cos_product_2_reg[33]}}, cos_product_2_reg};
  end

  // Stage 4: half-width and the four bound sums, low sums biased by 15 for
  // the ceiling
  reg signed [35:0] centre16_4_reg;
  reg [32:0] half16_4_reg;
  reg signed [35:0] sum_low_min_4_reg;
  reg signed [35:0] sum_low_slope_4_reg;
  reg signed [35:0] sum_high_min_4_reg;
  reg signed [35:0] sum_high_slope_4_reg;
  reg signed [19:0] point_x_4_reg;
  reg signed [19:0] point_z_4_reg;

  wire signed [35:0] min_half = {6'd0, min_half16};
  wire signed [35:0] slope_term = {3'd0, slope_term_3_reg};

  always @(posedge clk) begin
    item_4_reg <= item_3_reg;
    drift_4_reg <= drift_3_reg;
    centre16_4_reg <= centre16_3_reg;
    half16_4_reg <= (slope_term_3_reg > {3'd0, min_half16}) ? slope_term_3_reg : {3'd0, min_half16};
    sum_low_min_4_reg <= centre16_3_reg - min_half + 36'sd15;
    sum_low_slope_4_reg <= centre16_3_reg - slope_term + 36'sd15;
    sum_high_min_4_reg <= centre16_3_reg + min_half;
    sum_high_slope_4_reg <= centre16_3_reg + slope_term;
    point_x_4_reg <= point_x_3_reg[34:15];
    point_z_4_reg <= point_z_3_reg[34:15];
  end

  // Stage 5: bounds at this output, sums at the next, exponent
  reg signed [35:0] centre16_5_reg;
  reg signed [26:0] low_5_reg;
  reg signed [26:0] high_5_reg;
  reg [4*36-1:0] sums_5_reg;
  reg signed [19:0] point_x_5_reg;
  reg signed [19:0] point_z_5_reg;
  reg [32:0] half_5_reg;
  reg [5:0] exponent_5_reg;

  wire signed [35:0] low_sum = (sum_low_min_4_reg < sum_low_slope_4_reg) ? sum_low_min_4_reg : sum_low_slope_4_reg;
  wire signed [35:0] high_sum = (sum_high_min_4_reg > sum_high_slope_4_reg) ? sum_high_min_4_reg : sum_high_slope_4_reg;
  wire signed [35:0] drift_wide = {{20{drift_4_reg[15]}}, drift_4_reg};
  wire signed [35:0] slope_wide = {20'd0, slope};
  wire [32:0] half_clamped = (half16_4_reg == 33'd0) ? 33'd1 : half16_4_reg;

  function signed [26:0] clamp_bound;
    input signed [35:0] value;
    reg signed [35:0] shifted;
    begin
      shifted = value >>> 4;
      if (shifted > BOUND_MAX) begin
        clamp_bound = BOUND_MAX[26:0];
      end else if (shifted < BOUND_MIN) begin
        clamp_bound = BOUND_MIN[26:0];
      end else begin
        clamp_bound = shifted[26:0];
      end
    end
  endfunction

  wire [5:0] half_length;

  dwd_apod_bit_length #(
      .WIDTH(33)
  ) half_bits (
      .value (half_clamped),
      .length(half_length)
  );

  always @(posedge clk) begin
    item_5_reg <= item_4_reg;
    centre16_5_reg <= centre16_4_reg;
    low_5_reg <= clamp_bound(low_sum);
    high_5_reg <= clamp_bound(high_sum);
    sums_5_reg[0+:36] <= sum_low_min_4_reg + drift_wide;
    sums_5_reg[36+:36] <= sum_low_slope_4_reg + drift_wide - slope_wide;
    sums_5_reg[72+:36] <= sum_high_min_4_reg + drift_wide;
    sums_5_reg[108+:36] <= sum_high_slope_4_reg + drift_wide + slope_wide;
    point_x_5_reg <= point_x_4_reg;
    point_z_5_reg <= point_z_4_reg;
    half_5_reg <= half_clamped;
    exponent_5_reg <= half_length;
  end

  assign early_valid = valid_reg[4];
  assign early_item = item_5_reg;
  assign early_centre16 = centre16_5_reg;
  assign early_low = low_5_reg;
  assign early_high = high_5_reg;
  assign early_sums = sums_5_reg;
  assign early_point_x = point_x_5_reg;
  assign early_point_z = point_z_5_reg;

  // Stage 6: divisor normalized to 18 bits, then the reciprocal
  reg normal_valid_reg;
  reg [17:0] divisor_6_reg;
  reg [TAG_W+5:0] payload_6_reg;

  wire [32:0] normal_right = half_5_reg >> (exponent_5_reg - 6'd18);
  wire [32:0] normal_left = half_5_reg << (6'd18 - exponent_5_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      normal_valid_reg <= 1'b0;
    end else begin
      normal_valid_reg <= valid_reg[4];
    end
  end

  always @(posedge clk) begin
    if (exponent_5_reg >= 6'd18) begin
      divisor_6_reg <= normal_right[17:0];
    end else begin
      divisor_6_reg <= normal_left[17:0];
    end
    payload_6_reg <= {item_5_reg, exponent_5_reg};
  end

  wire [TAG_W+5:0] recip_payload;

  dwd_apod_recip #(
      .PAYLOAD_W(TAG_W + 6)
  ) recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(normal_valid_reg),
      .in_divisor(divisor_6_reg),
      .in_payload(payload_6_reg),
      .out_valid(late_valid),
      .out_quotient(late_recip),
      .out_payload(recip_payload)
  );

  assign late_item = recip_payload[TAG_W+5:6];
  assign late_exponent = recip_payload[5:0];

endmodule
