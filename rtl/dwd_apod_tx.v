// Transmit weight of transmit model 3, one (unit, anchor) item per cycle
// beside the beam pipeline. Each item takes its point's axial and lateral
// offsets from the focus, the capped transmit width and one reciprocal of it,
// which gives both the window position and the spacing factor. Items of a
// dropped tag are removed at every stage, because the pipeline is longer
// than the discard window of the beam terms.

module dwd_apod_tx #(
    parameter integer ITEM_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [       3:0] discard,
    // Event fields
    input  wire [      25:0] scale,
    input  wire [      15:0] tx_sin,
    input  wire [      15:0] tx_cos,
    input  wire [      19:0] tx_origin_x,
    input  wire [      19:0] tx_origin_z,
    input  wire [      19:0] focus,
    input  wire [      15:0] tx_slope,
    input  wire [       5:0] lines,
    input  wire [      19:0] focal_width,
    input  wire [      19:0] line_spacing,
    input  wire [      19:0] growth,
    // Items
    input  wire              in_valid,
    input  wire [ITEM_W-1:0] in_item,
    input  wire [      16:0] in_radius,
    input  wire [      19:0] in_origin_x,
    input  wire [      19:0] in_origin_z,
    input  wire [      15:0] in_sin,
    input  wire [      15:0] in_cos,
    // Transmit window, even and odd entries one cycle after the read
    output wire              win_rd_en,
    output wire [       7:0] win_rd_index,
    input  wire [      15:0] win_even,
    input  wire [      15:0] win_odd,
    output wire              out_valid,
    output wire [ITEM_W-1:0] out_item,
    output wire [      15:0] out_weight
);

  localparam integer STAGES = 33;
  localparam integer RECIP_FIRST = 17;
  localparam integer LINES_MAX = 32;
  localparam [16:0] FACTOR_ONE = 17'h10000;

  // Event constants, settled four cycles after the fields change, well
  // before the first item of the event needs them
  reg [32:0] focus_high_reg;
  reg [32:0] focus_low_reg;
  reg [29:0] focal16_reg;
  reg signed [45:0] focal_x_product_reg;
  reg signed [45:0] focal_z_product_reg;
  reg signed [31:0] focal_x_reg;
  reg signed [31:0] focal_z_reg;
  reg [5:0] lines_reg;
  reg [16:0] factor_min_reg;

  // Rounded products of which the arithmetic keeps a slice
  // verilator lint_off UNUSEDSIGNAL
  wire [46:0] focus_product = ({14'd0, focus_high_reg} << 13) + {14'd0, focus_low_reg} + 47'h8000;
  wire signed [45:0] focal_x_rounded = focal_x_product_reg + 46'sh4000;
  wire signed [45:0] focal_z_rounded = focal_z_product_reg + 46'sh4000;
  // verilator lint_on UNUSEDSIGNAL
  wire [5:0] lines_clamped = (lines == 6'd0) ? 6'd1 : (lines > LINES_MAX[5:0]) ? LINES_MAX[5:0] : lines;

  // Constant table of floor(2^17 / M), held at 2^16 for M of 1 and 2
  function [16:0] factor_floor;
    input [5:0] count;
    integer entry;
    // verilator lint_off UNUSEDSIGNAL
    integer quotient;
    // verilator lint_on UNUSEDSIGNAL
    begin
      factor_floor = FACTOR_ONE;
      for (entry = 3; entry <= LINES_MAX; entry = entry + 1) begin
        quotient = 131072 / entry;
        if (count == entry[5:0]) begin
          factor_floor = quotient[16:0];
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    focus_high_reg <= focus * scale[25:13];
    focus_low_reg <= focus * scale[12:0];
    focal16_reg <= focus_product[45:16];
    focal_x_product_reg <= $signed({1'b0, focal16_reg}) * $signed(tx_sin);
    focal_z_product_reg <= $signed({1'b0, focal16_reg}) * $signed(tx_cos);
    focal_x_reg <= {focal_x_rounded[45], focal_x_rounded[45:15]};
    focal_z_reg <= {focal_z_rounded[45], focal_z_rounded[45:15]};
    lines_reg <= lines_clamped;
    factor_min_reg <= factor_floor(lines_clamped);
  end

  // Both are positive, so the sign bit falls away
  // verilator lint_off UNUSEDSIGNAL
  wire signed [26:0] half_min12;
  wire signed [26:0] spacing12;
  // verilator lint_on UNUSEDSIGNAL

  dwd_apod_conv half_min_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({1'b0, focal_width}),
      .scale(scale),
      .out_samples(half_min12)
  );

  dwd_apod_conv spacing_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({1'b0, line_spacing}),
      .scale(scale),
      .out_samples(spacing12)
  );

  wire [34:0] half_min16 = {5'd0, half_min12[25:0], 4'd0};
  wire [35:0] spacing0_16 = {6'd0, spacing12[25:0], 4'd0};

  // Valid and item of every stage
  reg [STAGES:1] valid_reg;
  reg [ITEM_W-1:0] item_reg[1:STAGES];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg[1] <= in_valid && !discard[in_item[ITEM_W-1-:2]];
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1] && !discard[item_reg[stage-1][ITEM_W-1-:2]];
      end
    end
  end

  always @(posedge clk) begin
    item_reg[1] <= in_item;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      item_reg[stage] <= item_reg[stage-1];
    end
  end

  // Stage 1: offsets from the transmit origin and the radial step
  reg signed [20:0] offset_x_1_reg;
  reg signed [20:0] offset_z_1_reg;
  reg signed [32:0] radial_x_1_reg;
  reg signed [32:0] radial_z_1_reg;

  always @(posedge clk) begin
    offset_x_1_reg <= $signed(
        {in_origin_x[19], in_origin_x}
    ) - $signed(
        {tx_origin_x[19], tx_origin_x}
    );
    offset_z_1_reg <= $signed(
        {in_origin_z[19], in_origin_z}
    ) - $signed(
        {tx_origin_z[19], tx_origin_z}
    );
    radial_x_1_reg <= $signed({1'b0, in_radius}) * $signed(in_sin);
    radial_z_1_reg <= $signed({1'b0, in_radius}) * $signed(in_cos);
  end

  // Stage 2 and 3: offsets in samples, rounded to 16 fraction bits
  reg signed [34:0] offset_x_high_2_reg;
  reg signed [34:0] offset_x_low_2_reg;
  reg signed [34:0] offset_z_high_2_reg;
  reg signed [34:0] offset_z_low_2_reg;
  reg signed [32:0] radial_x_2_reg;
  reg signed [32:0] radial_z_2_reg;
  reg signed [31:0] sample_x_3_reg;
  reg signed [31:0] sample_z_3_reg;
  reg signed [32:0] radial_x_3_reg;
  reg signed [32:0] radial_z_3_reg;

  // verilator lint_off UNUSEDSIGNAL
  wire signed [47:0] sample_x_wide = ({{13{offset_x_high_2_reg[34]}}, offset_x_high_2_reg} <<< 13)
      + {{13{offset_x_low_2_reg[34]}}, offset_x_low_2_reg} + 48'sh8000;
  wire signed [47:0] sample_z_wide = ({{13{offset_z_high_2_reg[34]}}, offset_z_high_2_reg} <<< 13)
      + {{13{offset_z_low_2_reg[34]}}, offset_z_low_2_reg} + 48'sh8000;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    offset_x_high_2_reg <= offset_x_1_reg * $signed({1'b0, scale[25:13]});
    offset_x_low_2_reg <= offset_x_1_reg * $signed({1'b0, scale[12:0]});
    offset_z_high_2_reg <= offset_z_1_reg * $signed({1'b0, scale[25:13]});
    offset_z_low_2_reg <= offset_z_1_reg * $signed({1'b0, scale[12:0]});
    radial_x_2_reg <= radial_x_1_reg;
    radial_z_2_reg <= radial_z_1_reg;

    sample_x_3_reg <= sample_x_wide[47:16];
    sample_z_3_reg <= sample_z_wide[47:16];
    radial_x_3_reg <= radial_x_2_reg;
    radial_z_3_reg <= radial_z_2_reg;
  end

  // Stage 4: the point relative to the focus. Taking w and h as u . v and
  // u x v of this vector gives w0 + R*du and c0 + R*dv with the same bits.
  reg signed [33:0] point_x_4_reg;
  reg signed [33:0] point_z_4_reg;

  always @(posedge clk) begin
    point_x_4_reg <= {{2{sample_x_3_reg[31]}}, sample_x_3_reg} - {{2{focal_x_reg[31]}}, focal_x_reg}
        + {radial_x_3_reg[32], radial_x_3_reg};
    point_z_4_reg <= {{2{sample_z_3_reg[31]}}, sample_z_3_reg} - {{2{focal_z_reg[31]}}, focal_z_reg}
        + {radial_z_3_reg[32], radial_z_3_reg};
  end

  // Stage 5 to 7: axial offset w and lateral offset h, 31 fraction bits, from
  // 17-bit halves of the point
  reg signed [33:0] axial_low_5_reg[0:1];
  reg signed [32:0] axial_high_5_reg[0:1];
  reg signed [33:0] lateral_low_5_reg[0:1];
  reg signed [32:0] lateral_high_5_reg[0:1];
  reg signed [34:0] axial_low_6_reg;
  reg signed [33:0] axial_high_6_reg;
  reg signed [34:0] lateral_low_6_reg;
  reg signed [33:0] lateral_high_6_reg;
  reg signed [50:0] axial_7_reg;
  reg signed [50:0] lateral_7_reg;

  wire signed [17:0] point_x_low = {1'b0, point_x_4_reg[16:0]};
  wire signed [17:0] point_z_low = {1'b0, point_z_4_reg[16:0]};
  wire signed [16:0] point_x_high = point_x_4_reg[33:17];
  wire signed [16:0] point_z_high = point_z_4_reg[33:17];

  always @(posedge clk) begin
    axial_low_5_reg[0] <= point_x_low * $signed(tx_sin);
    axial_low_5_reg[1] <= point_z_low * $signed(tx_cos);
    axial_high_5_reg[0] <= point_x_high * $signed(tx_sin);
    axial_high_5_reg[1] <= point_z_high * $signed(tx_cos);
    lateral_low_5_reg[0] <= point_x_low * $signed(tx_cos);
    lateral_low_5_reg[1] <= point_z_low * $signed(tx_sin);
    lateral_high_5_reg[0] <= point_x_high * $signed(tx_cos);
    lateral_high_5_reg[1] <= point_z_high * $signed(tx_sin);

    axial_low_6_reg <= {axial_low_5_reg[0][33], axial_low_5_reg[0]}
        + {axial_low_5_reg[1][33], axial_low_5_reg[1]};
    axial_high_6_reg <= {axial_high_5_reg[0][32], axial_high_5_reg[0]}
        + {axial_high_5_reg[1][32], axial_high_5_reg[1]};
    lateral_low_6_reg <= {lateral_low_5_reg[0][33], lateral_low_5_reg[0]}
        - {lateral_low_5_reg[1][33], lateral_low_5_reg[1]};
    lateral_high_6_reg <= {lateral_high_5_reg[0][32], lateral_high_5_reg[0]}
        - {lateral_high_5_reg[1][32], lateral_high_5_reg[1]};

    axial_7_reg <= ({axial_high_6_reg, 17'd0}) + {{16{axial_low_6_reg[34]}}, axial_low_6_reg};
    lateral_7_reg <= ({lateral_high_6_reg, 17'd0}) + {{16{lateral_low_6_reg[34]}}, lateral_low_6_reg};
  end

  // Stage 8: magnitudes and the depth sum
  reg [33:0] axial_size_8_reg;
  reg [33:0] lateral_size_8_reg;
  // verilator lint_off UNUSEDSIGNAL
  reg signed [50:0] depth_sum_8_reg;
  wire [50:0] axial_magnitude = axial_7_reg[50] ? -axial_7_reg : axial_7_reg;
  wire [50:0] lateral_magnitude = lateral_7_reg[50] ? -lateral_7_reg : lateral_7_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    axial_size_8_reg <= axial_magnitude[48:15];
    lateral_size_8_reg <= lateral_magnitude[48:15];
    depth_sum_8_reg <= {6'd0, focal16_reg, 15'd0} + axial_7_reg;
  end

  // Stage 9 to 11: beam half-width and the spacing growth at the point's depth
  reg  [32:0] cone_low_9_reg;
  reg  [32:0] cone_high_9_reg;
  reg  [34:0] depth_9_reg;
  reg  [33:0] lateral_size_9_reg;
  reg  [34:0] cone_10_reg;
  reg  [37:0] growth_low_10_reg;
  reg  [36:0] growth_high_10_reg;
  reg  [33:0] lateral_size_10_reg;
  reg  [34:0] half_11_reg;
  reg  [34:0] growth_term_11_reg;
  reg  [33:0] lateral_size_11_reg;

  // verilator lint_off UNUSEDSIGNAL
  wire [50:0] cone_sum = {cone_high_9_reg, 17'd0} + {17'd0, cone_low_9_reg};
  wire [55:0] growth_sum = {growth_high_10_reg, 18'd0} + {17'd0, growth_low_10_reg};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    cone_low_9_reg <= tx_slope * axial_size_8_reg[16:0];
    cone_high_9_reg <= tx_slope * axial_size_8_reg[33:17];
    depth_9_reg <= depth_sum_8_reg[50] ? 35'd0 : depth_sum_8_reg[49:15];
    lateral_size_9_reg <= lateral_size_8_reg;

    cone_10_reg <= cone_sum[49:15];
    growth_low_10_reg <= growth * depth_9_reg[17:0];
    growth_high_10_reg <= growth * depth_9_reg[34:18];
    lateral_size_10_reg <= lateral_size_9_reg;

    half_11_reg <= (cone_10_reg > half_min16) ? cone_10_reg : half_min16;
    growth_term_11_reg <= growth_sum[54:20];
    lateral_size_11_reg <= lateral_size_10_reg;
  end

  // Stage 12 to 15: line spacing, capped width and its bit length
  reg [34:0] half_12_reg;
  reg [35:0] spacing_12_reg;
  reg [33:0] lateral_size_12_reg;
  reg [34:0] half_13_reg;
  reg [39:0] event_width_13_reg;
  reg [35:0] spacing_13_reg;
  reg [33:0] lateral_size_13_reg;
  reg [34:0] width_14_reg;
  reg [35:0] spacing_14_reg;
  reg [33:0] lateral_size_14_reg;
  reg [34:0] width_15_reg;
  reg [5:0] exponent_15_reg;
  reg [35:0] spacing_15_reg;
  reg [33:0] lateral_size_15_reg;

  // verilator lint_off UNUSEDSIGNAL
  wire [41:0] lines_spacing = lines_reg * spacing_12_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [34:0] width = ({5'd0, half_13_reg} < event_width_13_reg) ? half_13_reg : event_width_13_reg[34:0];

  wire [5:0] width_length;

  dwd_apod_bit_length #(
      .WIDTH(35)
  ) width_bits (
      .value (width_14_reg),
      .length(width_length)
  );

  always @(posedge clk) begin
    half_12_reg <= half_11_reg;
    spacing_12_reg <= spacing0_16 + {1'b0, growth_term_11_reg};
    lateral_size_12_reg <= lateral_size_11_reg;

    half_13_reg <= half_12_reg;
    event_width_13_reg <= lines_spacing[40:1];
    spacing_13_reg <= spacing_12_reg;
    lateral_size_13_reg <= lateral_size_12_reg;

    width_14_reg <= (width == 35'd0) ? 35'd1 : width;
    spacing_14_reg <= spacing_13_reg;
    lateral_size_14_reg <= lateral_size_13_reg;

    width_15_reg <= width_14_reg;
    exponent_15_reg <= width_length;
    spacing_15_reg <= spacing_14_reg;
    lateral_size_15_reg <= lateral_size_14_reg;
  end

  // Stage 16: width, lateral offset and spacing normalized by one shift. A
  // value at or above 2^e normalizes to 2^18 or more, which saturates its
  // product with the reciprocal.
  reg [17:0] divisor_16_reg;
  reg [17:0] lateral_16_reg;
  reg [17:0] spacing_16_reg;
  reg lateral_over_16_reg;
  reg spacing_over_16_reg;

  wire right = exponent_15_reg >= 6'd18;
  wire [5:0] right_shift = exponent_15_reg - 6'd18;
  wire [5:0] left_shift = 6'd18 - exponent_15_reg;
  // verilator lint_off UNUSEDSIGNAL
  wire [34:0] width_right = width_15_reg >> right_shift;
  wire [34:0] width_left = width_15_reg << left_shift;
  wire [33:0] lateral_right = lateral_size_15_reg >> right_shift;
  wire [33:0] lateral_left = lateral_size_15_reg << left_shift;
  wire [35:0] spacing_right = spacing_15_reg >> right_shift;
  wire [35:0] spacing_left = spacing_15_reg << left_shift;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    divisor_16_reg <= right ? width_right[17:0] : width_left[17:0];
    lateral_16_reg <= right ? lateral_right[17:0] : lateral_left[17:0];
    spacing_16_reg <= right ? spacing_right[17:0] : spacing_left[17:0];
    lateral_over_16_reg <= (lateral_size_15_reg >> exponent_15_reg) != 34'd0;
    spacing_over_16_reg <= (spacing_15_reg >> exponent_15_reg) != 36'd0;
  end

  // Stage 17 to 25: reciprocal of the width
  wire [17:0] recip;
  wire [37:0] recip_payload;

  dwd_apod_recip #(
      .PAYLOAD_W(38)
  ) width_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_reg[RECIP_FIRST-1]),
      .in_divisor(divisor_16_reg),
      .in_payload({lateral_over_16_reg, spacing_over_16_reg, lateral_16_reg, spacing_16_reg}),
      .out_valid(),
      .out_quotient(recip),
      .out_payload(recip_payload)
  );

  wire lateral_over_25 = recip_payload[37];
  wire spacing_over_25 = recip_payload[36];
  wire [17:0] lateral_25 = recip_payload[35:18];
  wire [17:0] spacing_25 = recip_payload[17:0];

  // Stage 26: window position and spacing ratio products
  // verilator lint_off UNUSEDSIGNAL
  reg [35:0] position_26_reg;
  reg [35:0] ratio_26_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg lateral_over_26_reg;
  reg spacing_over_26_reg;

  always @(posedge clk) begin
    position_26_reg <= lateral_25 * recip;
    ratio_26_reg <= spacing_25 * recip;
    lateral_over_26_reg <= lateral_over_25;
    spacing_over_26_reg <= spacing_over_25;
  end

  // Stage 27: window index and fraction, spacing factor, window read
  reg [7:0] index_27_reg;
  reg [15:0] fraction_27_reg;
  reg outside_27_reg;
  reg [16:0] factor_27_reg;

  wire [16:0] ratio = ratio_26_reg[35:19];
  wire [16:0] ratio_floored = (ratio > factor_min_reg) ? ratio : factor_min_reg;

  always @(posedge clk) begin
    index_27_reg <= position_26_reg[34:27];
    fraction_27_reg <= position_26_reg[26:11];
    outside_27_reg <= lateral_over_26_reg || position_26_reg[35];
    factor_27_reg <= (spacing_over_26_reg || ratio_floored > FACTOR_ONE) ? FACTOR_ONE : ratio_floored;
  end

  assign win_rd_en = valid_reg[27];
  assign win_rd_index = index_27_reg;

  // Stage 28 to 31: window entries on both sides, read during stage 28, and
  // interpolation. Past the last entry the window continues to zero.
  reg index_odd_28_reg;
  reg index_last_28_reg;
  reg [15:0] fraction_28_reg;
  reg outside_28_reg;
  reg [16:0] factor_28_reg;
  reg [15:0] low_29_reg;
  reg signed [16:0] delta_29_reg;
  reg [15:0] fraction_29_reg;
  reg outside_29_reg;
  reg [16:0] factor_29_reg;
  reg signed [33:0] interp_30_reg;
  reg [15:0] low_30_reg;
  reg outside_30_reg;
  reg [16:0] factor_30_reg;
  reg [15:0] window_31_reg;
  reg [16:0] factor_31_reg;

  wire [15:0] window_low = index_odd_28_reg ? win_odd : win_even;
  wire [15:0] window_high = index_last_28_reg ? 16'd0 : index_odd_28_reg ? win_even : win_odd;

  // The low 16 bits fall away in the rounding shifts
  // verilator lint_off UNUSEDSIGNAL
  wire signed [33:0] interp_rounded = interp_30_reg + 34'sh8000;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    index_odd_28_reg <= index_27_reg[0];
    index_last_28_reg <= index_27_reg == 8'd255;
    fraction_28_reg <= fraction_27_reg;
    outside_28_reg <= outside_27_reg;
    factor_28_reg <= factor_27_reg;

    low_29_reg <= window_low;
    delta_29_reg <= $signed({1'b0, window_high}) - $signed({1'b0, window_low});
    fraction_29_reg <= fraction_28_reg;
    outside_29_reg <= outside_28_reg;
    factor_29_reg <= factor_28_reg;

    interp_30_reg <= delta_29_reg * $signed({1'b0, fraction_29_reg});
    low_30_reg <= low_29_reg;
    outside_30_reg <= outside_29_reg;
    factor_30_reg <= factor_29_reg;

    window_31_reg <= outside_30_reg ? 16'd0 : low_30_reg + interp_rounded[31:16];
    factor_31_reg <= factor_30_reg;
  end

  // Stage 32 and 33: weight
  reg  [32:0] product_32_reg;
  reg  [15:0] weight_33_reg;

  // verilator lint_off UNUSEDSIGNAL
  wire [32:0] product_rounded = product_32_reg + 33'h8000;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    product_32_reg <= window_31_reg * factor_31_reg;
    weight_33_reg  <= product_rounded[31:16];
  end

  assign out_valid  = valid_reg[STAGES];
  assign out_item   = item_reg[STAGES];
  assign out_weight = weight_33_reg;

endmodule
