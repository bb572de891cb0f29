// Plan of one (element, beam) pair per cycle: converts the element words,
// turns the normal by the acceptance angle, forms the acceptance sums and
// evaluates the window at the three anchors of the block. The result is the
// starting state of the pair's stepper and its activity bit.

module dwd_apod_pair #(
    parameter integer INDEX_W = 8
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [INDEX_W-1:0] in_index,
    input  wire [       19:0] in_element_x,
    input  wire [       19:0] in_element_z,
    input  wire [       19:0] in_element_a,
    input  wire [       15:0] in_normal_sin,
    input  wire [       15:0] in_normal_cos,
    input  wire               in_present,
    input  wire [   3*36-1:0] in_centre16,
    input  wire [   3*18-1:0] in_recip,
    input  wire [    3*6-1:0] in_exponent,
    input  wire [       26:0] in_low_first,
    input  wire [       26:0] in_high_first,
    input  wire [       26:0] in_low_last,
    input  wire [       26:0] in_high_last,
    input  wire [       19:0] in_point_x,
    input  wire [       19:0] in_point_z,
    input  wire [       15:0] in_sin,
    input  wire [       15:0] in_cos,
    input  wire [       25:0] scale,
    input  wire [       15:0] accept_sin,
    input  wire [       14:0] accept_cos,
    input  wire               accept_enable,
    output wire [    3*8-1:0] win_index,
    input  wire [   3*16-1:0] win_low,
    input  wire [   3*16-1:0] win_high,
    output wire               out_valid,
    output wire [INDEX_W-1:0] out_index,
    output wire [       15:0] out_weight0,
    output wire [       16:0] out_step0,
    output wire [       16:0] out_step1,
    output wire [        6:0] out_accept_limit1,
    output wire [        6:0] out_accept_limit2,
    output wire               out_accept_falling1,
    output wire               out_accept_falling2,
    output wire [       25:0] out_aperture,
    output wire               out_active
);

  localparam integer STAGES = 11;
  localparam signed [27:0] CENTRE = 28'sd8355840;
  localparam signed [27:0] TOP = 28'sd16711680;
  localparam signed [39:0] ACCEPT_LIMIT = 40'sd16777216;
  localparam integer SEARCH_W = 30;

  reg [STAGES-1:0] valid_reg;
  reg [INDEX_W-1:0] index_reg[1:STAGES];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    index_reg[1] <= in_index;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      index_reg[stage] <= index_reg[stage-1];
    end
  end

  // Stage 1: inputs
  reg signed [19:0] element_x_1_reg, element_z_1_reg, element_a_1_reg;
  reg signed [15:0] normal_sin_1_reg, normal_cos_1_reg;
  reg present_1_reg;
  reg [3*36-1:0] centre16_1_reg;
  reg [3*18-1:0] recip_1_reg;
  reg [3*6-1:0] exponent_1_reg;
  reg signed [26:0] low_first_1_reg, high_first_1_reg, low_last_1_reg, high_last_1_reg;
  reg signed [19:0] point_x_1_reg, point_z_1_reg;
  reg signed [15:0] sin_1_reg, cos_1_reg;

  always @(posedge clk) begin
    element_x_1_reg <= in_element_x;
    element_z_1_reg <= in_element_z;
    element_a_1_reg <= in_element_a;
    normal_sin_1_reg <= in_normal_sin;
    normal_cos_1_reg <= in_normal_cos;
    present_1_reg <= in_present;
    centre16_1_reg <= in_centre16;
    recip_1_reg <= in_recip;
    exponent_1_reg <= in_exponent;
    low_first_1_reg <= in_low_first;
    high_first_1_reg <= in_high_first;
    low_last_1_reg <= in_low_last;
    high_last_1_reg <= in_high_last;
    point_x_1_reg <= in_point_x;
    point_z_1_reg <= in_point_z;
    sin_1_reg <= in_sin;
    cos_1_reg <= in_cos;
  end

  // Stage 2 and 3: element conversions and the turned normals
  wire signed [26:0] element_x12;
  wire signed [26:0] element_z12;
  wire signed [26:0] element_a12;

  dwd_apod_conv x_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({element_x_1_reg[19], element_x_1_reg}),
      .scale(scale),
      .out_samples(element_x12)
  );

  dwd_apod_conv z_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({element_z_1_reg[19], element_z_1_reg}),
      .scale(scale),
      .out_samples(element_z12)
  );

  dwd_apod_conv a_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({element_a_1_reg[19], element_a_1_reg}),
      .scale(scale),
      .out_samples(element_a12)
  );

  reg signed [32:0] sin_sin_2_reg, cos_cos_2_reg, sin_cos_2_reg, cos_sin_2_reg;
  reg present_2_reg, present_3_reg;
  reg [3*36-1:0] centre16_2_reg, centre16_3_reg;
  reg [3*18-1:0] recip_2_reg, recip_3_reg;
  reg [3*6-1:0] exponent_2_reg, exponent_3_reg;
  reg signed [26:0] low_2_reg, high_2_reg, low_3_reg, high_3_reg;
  reg signed [19:0] point_x_2_reg, point_z_2_reg, point_x_3_reg, point_z_3_reg;
  reg signed [15:0] sin_2_reg, cos_2_reg, sin_3_reg, cos_3_reg;
  reg signed [17:0] turn1_x_3_reg, turn1_z_3_reg, turn2_x_3_reg, turn2_z_3_reg;

  wire signed [16:0] accept_sin_signed = {1'b0, accept_sin};
  wire signed [16:0] accept_cos_signed = {2'b0, accept_cos};

  wire signed [33:0] turn1_x = {sin_sin_2_reg[32], sin_sin_2_reg} - {cos_cos_2_reg[32], cos_cos_2_reg};
  wire signed [33:0] turn1_z = {sin_cos_2_reg[32], sin_cos_2_reg} + {cos_sin_2_reg[32], cos_sin_2_reg};
  wire signed [33:0] turn2_x = {sin_sin_2_reg[32], sin_sin_2_reg} + {cos_cos_2_reg[32], cos_cos_2_reg};
  wire signed [33:0] turn2_z = {sin_cos_2_reg[32], sin_cos_2_reg} - {cos_sin_2_reg[32], cos_sin_2_reg};

  always @(posedge clk) begin
    sin_sin_2_reg <= accept_sin_signed * normal_sin_1_reg;
    cos_cos_2_reg <= accept_cos_signed * normal_cos_1_reg;
    sin_cos_2_reg <= accept_sin_signed * normal_cos_1_reg;
    cos_sin_2_reg <= accept_cos_signed * normal_sin_1_reg;
    present_2_reg <= present_1_reg;
    centre16_2_reg <= centre16_1_reg;
    recip_2_reg <= recip_1_reg;
    exponent_2_reg <= exponent_1_reg;
    low_2_reg <= (low_first_1_reg < low_last_1_reg) ? low_first_1_reg : low_last_1_reg;
    high_2_reg <= (high_first_1_reg > high_last_1_reg) ? high_first_1_reg : high_last_1_reg;
    point_x_2_reg <= point_x_1_reg;
    point_z_2_reg <= point_z_1_reg;
    sin_2_reg <= sin_1_reg;
    cos_2_reg <= cos_1_reg;

    turn1_x_3_reg <= turn1_x[32:15];
    turn1_z_3_reg <= turn1_z[32:15];
    turn2_x_3_reg <= turn2_x[32:15];
    turn2_z_3_reg <= turn2_z[32:15];
    present_3_reg <= present_2_reg;
    centre16_3_reg <= centre16_2_reg;
    recip_3_reg <= recip_2_reg;
    exponent_3_reg <= exponent_2_reg;
    low_3_reg <= low_2_reg;
    high_3_reg <= high_2_reg;
    point_x_3_reg <= point_x_2_reg;
    point_z_3_reg <= point_z_2_reg;
    sin_3_reg <= sin_2_reg;
    cos_3_reg <= cos_2_reg;
  end

  // Stage 4: halves of the anchor offsets, acceptance vector, aperture bound check
  reg [17:0] offset_low_4_reg[0:2];
  reg offset_borrow_4_reg[0:2];
  reg [17:0] offset_high_4_reg[0:2];
  reg [17:0] offset_high_less_4_reg[0:2];
  reg [3*18-1:0] recip_4_reg;
  reg [3*6-1:0] exponent_4_reg;
  reg signed [25:0] aperture_4_reg;
  reg aperture_possible_4_reg;
  reg present_4_reg;
  reg signed [33:0] step_product_4_reg[0:3];
  reg signed [19:0] vector_x_4_reg, vector_z_4_reg;
  reg signed [17:0] turn_4_reg[0:3];

  wire signed [35:0] aperture16 = {{9{element_a12[26]}}, element_a12} <<< 4;
  wire signed [26:0] element_hx = element_x12 >>> 11;
  wire signed [26:0] element_hz = element_z12 >>> 11;
  integer anchor;

  // The element terms are the same in all four pair pipelines, so synthesis
  // shares them and their load slows the anchor offsets. Each 36-bit offset
  // is formed from two 18-bit halves, and the lower half's borrow is
  // registered with both values of the upper half. Stage 5 picks one. With
  // the pick in this stage, flat synthesis merged the halves into one ripple
  // chain that missed the clock.
  reg [18:0] offset_low[0:2];

  always @(*) begin
    for (anchor = 0; anchor < 3; anchor = anchor + 1) begin
      offset_low[anchor] = {1'b0, aperture16[17:0]} - {1'b0, centre16_3_reg[anchor*36+:18]};
    end
  end

  always @(posedge clk) begin
    for (anchor = 0; anchor < 3; anchor = anchor + 1) begin
      offset_low_4_reg[anchor] <= offset_low[anchor][17:0];
      offset_borrow_4_reg[anchor] <= offset_low[anchor][18];
      offset_high_4_reg[anchor] <= aperture16[35:18] - centre16_3_reg[anchor*36+18+:18];
      offset_high_less_4_reg[anchor] <= aperture16[35:18] + ~centre16_3_reg[anchor*36+18+:18];
    end
    recip_4_reg <= recip_3_reg;
    exponent_4_reg <= exponent_3_reg;
    aperture_4_reg <= element_a12[25:0];
    aperture_possible_4_reg <= ($signed(
        element_a12
    ) >= low_3_reg) && ($signed(
        element_a12
    ) <= high_3_reg);
    present_4_reg <= present_3_reg;
    step_product_4_reg[0] <= sin_3_reg * turn1_x_3_reg;
    step_product_4_reg[1] <= cos_3_reg * turn1_z_3_reg;
    step_product_4_reg[2] <= sin_3_reg * turn2_x_3_reg;
    step_product_4_reg[3] <= cos_3_reg * turn2_z_3_reg;
    vector_x_4_reg <= point_x_3_reg - element_hx[19:0];
    vector_z_4_reg <= point_z_3_reg - element_hz[19:0];
    turn_4_reg[0] <= turn1_x_3_reg;
    turn_4_reg[1] <= turn1_z_3_reg;
    turn_4_reg[2] <= turn2_x_3_reg;
    turn_4_reg[3] <= turn2_z_3_reg;
  end

  // Stage 5: anchor offsets and their normalized values, acceptance products and steps
  reg signed [18:0] normal_offset_5_reg[0:2];
  reg above_5_reg[0:2];
  reg below_5_reg[0:2];
  reg [3*18-1:0] recip_5_reg;
  reg signed [25:0] aperture_5_reg;
  reg aperture_possible_5_reg;
  reg present_5_reg;
  reg signed [37:0] accept_product_5_reg[0:3];
  reg signed [18:0] accept_step_5_reg[0:1];

  wire signed [34:0] step_sum1 = step_product_4_reg[0] + step_product_4_reg[1];
  wire signed [34:0] step_sum2 = step_product_4_reg[2] + step_product_4_reg[3];
  wire signed [53:0] shifted[0:2];

  genvar slot;
  generate
    for (slot = 0; slot < 3; slot = slot + 1) begin : g_shift
      wire [5:0] exponent = exponent_4_reg[slot*6+:6];
      wire [17:0] offset_high = offset_borrow_4_reg[slot] ? offset_high_less_4_reg[slot]
          : offset_high_4_reg[slot];
      wire signed [53:0] offset_wide = {{18{offset_high[17]}}, offset_high, offset_low_4_reg[slot]};
      assign shifted[slot] = (exponent >= 6'd18) ? (offset_wide >>> (exponent - 6'd18))
          : (offset_wide <<< (6'd18 - exponent));
    end
  endgenerate

  always @(posedge clk) begin
    for (anchor = 0; anchor < 3; anchor = anchor + 1) begin
      normal_offset_5_reg[anchor] <= shifted[anchor][18:0];
      above_5_reg[anchor] <= (shifted[anchor] >= 54'sd262144);
      below_5_reg[anchor] <= (shifted[anchor] < -54'sd262144);
    end
    recip_5_reg <= recip_4_reg;
    aperture_5_reg <= aperture_4_reg;
    aperture_possible_5_reg <= aperture_possible_4_reg;
    present_5_reg <= present_4_reg;
    accept_product_5_reg[0] <= vector_x_4_reg * turn_4_reg[0];
    accept_product_5_reg[1] <= vector_z_4_reg * turn_4_reg[1];
    accept_product_5_reg[2] <= vector_x_4_reg * turn_4_reg[2];
    accept_product_5_reg[3] <= vector_z_4_reg * turn_4_reg[3];
    accept_step_5_reg[0] <= step_sum1[33:15];
    accept_step_5_reg[1] <= step_sum2[33:15];
  end

  // Stage 6: position products and acceptance sums
  reg signed [37:0] position_product_6_reg[0:2];
  reg above_6_reg[0:2];
  reg below_6_reg[0:2];
  reg signed [25:0] aperture_6_reg;
  reg aperture_possible_6_reg;
  reg present_6_reg;
  reg signed [39:0] accept_6_reg[0:1];
  reg signed [18:0] accept_step_6_reg[0:1];

  always @(posedge clk) begin
    for (anchor = 0; anchor < 3; anchor = anchor + 1) begin
      position_product_6_reg[anchor] <= normal_offset_5_reg[anchor] * $signed(
          {1'b0, recip_5_reg[anchor*18+:18]}
      );
      above_6_reg[anchor] <= above_5_reg[anchor];
      below_6_reg[anchor] <= below_5_reg[anchor];
    end
    aperture_6_reg <= aperture_5_reg;
    aperture_possible_6_reg <= aperture_possible_5_reg;
    present_6_reg <= present_5_reg;
    accept_6_reg[0] <= {{2{accept_product_5_reg[0][37]}}, accept_product_5_reg[0]}
        + {{2{accept_product_5_reg[1][37]}}, accept_product_5_reg[1]};
    accept_6_reg[1] <= {{2{accept_product_5_reg[2][37]}}, accept_product_5_reg[2]}
        + {{2{accept_product_5_reg[3][37]}}, accept_product_5_reg[3]};
    accept_step_6_reg[0] <= accept_step_5_reg[0];
    accept_step_6_reg[1] <= accept_step_5_reg[1];
  end

  // Stage 7: window positions, acceptance at the block ends, saturation
  reg [7:0] position_index_7_reg[0:2];
  reg [15:0] position_fraction_7_reg[0:2];
  reg signed [25:0] aperture_7_reg;
  reg aperture_possible_7_reg;
  reg accept_possible_7_reg;
  reg present_7_reg;
  reg signed [25:0] accept_7_reg[0:1];
  reg signed [18:0] accept_step_7_reg[0:1];

  wire [27:0] position[0:2];
  wire accept_side[0:1];
  wire signed [25:0] accept_clamped[0:1];

  generate
    for (slot = 0; slot < 3; slot = slot + 1) begin : g_position
      wire signed [45:0] product_wide = {
        {8{position_product_6_reg[slot][37]}}, position_product_6_reg[slot]
      };
      wire signed [45:0] scaled = (product_wide <<< 8) - product_wide;
      wire signed [45:0] shifted_scaled = scaled >>> 20;
      wire signed [27:0] centred = shifted_scaled[27:0] + CENTRE;
      // The flags come from the full offset and must win over both compares,
      // because centred is formed from the 19-bit offset that wraps past them.
      assign position[slot] = above_6_reg[slot] ? TOP : below_6_reg[slot] ? 28'd0
          : (centred > TOP) ? TOP : (centred < 0) ? 28'd0 : centred;
    end
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_accept
      wire signed [39:0] step_wide = {{21{accept_step_6_reg[slot][18]}}, accept_step_6_reg[slot]};
      wire signed [39:0] accept_end = accept_6_reg[slot] + (step_wide <<< 6);
      assign accept_side[slot] = !accept_6_reg[slot][39] || !accept_end[39];
      assign accept_clamped[slot] = (accept_6_reg[slot] > ACCEPT_LIMIT) ? ACCEPT_LIMIT[25:0]
          : (accept_6_reg[slot] < -ACCEPT_LIMIT) ? -ACCEPT_LIMIT[25:0] : accept_6_reg[slot][25:0];
    end
  endgenerate

  always @(posedge clk) begin
    for (anchor = 0; anchor < 3; anchor = anchor + 1) begin
      position_index_7_reg[anchor] <= position[anchor][23:16];
      position_fraction_7_reg[anchor] <= position[anchor][15:0];
    end
    accept_7_reg[0] <= accept_clamped[0];
    accept_7_reg[1] <= accept_clamped[1];
    accept_step_7_reg[0] <= accept_step_6_reg[0];
    accept_step_7_reg[1] <= accept_step_6_reg[1];
    accept_possible_7_reg <= !accept_enable || (accept_side[0] && accept_side[1]);
    aperture_7_reg <= aperture_6_reg;
    aperture_possible_7_reg <= aperture_possible_6_reg;
    present_7_reg <= present_6_reg;
  end

  generate
    for (slot = 0; slot < 3; slot = slot + 1) begin : g_port
      assign win_index[slot*8+:8] = position_index_7_reg[slot];
    end
  endgenerate

  // Stage 8: window entries on both sides of the position, and the start of
  // the acceptance search
  //
  // Each acceptance sum of the block is linear in the output index, so its
  // sign turns at most once. While the window is read and interpolated we
  // find the first output at which it turns, two index bits per stage, and
  // the stepper compares the output index with that limit instead of
  // stepping the sums. The search keeps the sum at one output before the
  // resolved part of the index.
  wire signed [SEARCH_W-1:0] accept_wide[0:1];
  wire signed [SEARCH_W-1:0] accept_step_wide[0:1];
  integer side;

  assign accept_wide[0] = {{(SEARCH_W - 26) {accept_7_reg[0][25]}}, accept_7_reg[0]};
  assign accept_wide[1] = {{(SEARCH_W - 26) {accept_7_reg[1][25]}}, accept_7_reg[1]};
  assign accept_step_wide[0] = {{(SEARCH_W - 19) {accept_step_7_reg[0][18]}}, accept_step_7_reg[0]};
  assign accept_step_wide[1] = {{(SEARCH_W - 19) {accept_step_7_reg[1][18]}}, accept_step_7_reg[1]};

  reg [15:0] low_8_reg[0:2];
  reg [15:0] high_8_reg[0:2];
  reg [15:0] fraction_8_reg[0:2];
  reg signed [25:0] aperture_8_reg;
  reg possible_8_reg;
  reg signed [SEARCH_W-1:0] search_8_reg[0:1];
  reg signed [SEARCH_W-1:0] search_step_8_reg[0:1];
  reg signed [SEARCH_W-1:0] search_triple_8_reg[0:1];
  reg falling_8_reg[0:1];

  // Acceptance search
  reg signed [SEARCH_W-1:0] search_9_reg[0:1];
  reg signed [SEARCH_W-1:0] search_step_9_reg[0:1];
  reg signed [SEARCH_W-1:0] search_triple_9_reg[0:1];
  reg falling_9_reg[0:1];
  reg [1:0] limit_9_reg[0:1];
  reg beyond_9_reg[0:1];
  wire signed [SEARCH_W-1:0] search_8_pick[0:1];
  wire [1:0] search_8_count[0:1];
  wire search_8_beyond[0:1];

  reg signed [SEARCH_W-1:0] search_10_reg[0:1];
  reg signed [SEARCH_W-1:0] search_step_10_reg[0:1];
  reg signed [SEARCH_W-1:0] search_triple_10_reg[0:1];
  reg falling_10_reg[0:1];
  reg [3:0] limit_10_reg[0:1];
  reg beyond_10_reg[0:1];
  wire signed [SEARCH_W-1:0] search_9_pick[0:1];
  wire [1:0] search_9_count[0:1];

  reg [6:0] limit_11_reg[0:1];
  reg falling_11_reg[0:1];
  wire [1:0] search_10_count[0:1];

  always @(posedge clk) begin
    for (anchor = 0; anchor < 3; anchor = anchor + 1) begin
      low_8_reg[anchor] <= win_low[anchor*16+:16];
      high_8_reg[anchor] <= (position_index_7_reg[anchor] == 8'd255) ? win_low[anchor*16+:16] : win_high[anchor*16+:16];
      fraction_8_reg[anchor] <= position_fraction_7_reg[anchor];
    end
    aperture_8_reg <= aperture_7_reg;
    possible_8_reg <= present_7_reg && aperture_possible_7_reg && accept_possible_7_reg;
    for (side = 0; side < 2; side = side + 1) begin
      search_8_reg[side] <= accept_wide[side] - accept_step_wide[side];
      search_step_8_reg[side] <= accept_step_wide[side];
      search_triple_8_reg[side] <= accept_step_wide[side] + (accept_step_wide[side] <<< 1);
      falling_8_reg[side] <= accept_step_7_reg[side][18];
    end
  end

  // Search steps: outputs 16j-1, 4j-1 and j-1 past the resolved index, for
  // j = 1 to 3. A sum that has not yet turned there moves the index on.
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_search
      wire signed [SEARCH_W-1:0] first_8 = search_8_reg[slot] + (search_step_8_reg[slot] <<< 4);
      wire signed [SEARCH_W-1:0] second_8 = search_8_reg[slot] + (search_step_8_reg[slot] <<< 5);
      wire signed [SEARCH_W-1:0] third_8 = search_8_reg[slot] + (search_triple_8_reg[slot] <<< 4);
      wire signed [SEARCH_W-1:0] end_8 = search_8_reg[slot] + (search_step_8_reg[slot] <<< 6);
      wire signed [SEARCH_W-1:0] first_9 = search_9_reg[slot] + (search_step_9_reg[slot] <<< 2);
      wire signed [SEARCH_W-1:0] second_9 = search_9_reg[slot] + (search_step_9_reg[slot] <<< 3);
      wire signed [SEARCH_W-1:0] third_9 = search_9_reg[slot] + (search_triple_9_reg[slot] <<< 2);
      wire signed [SEARCH_W-1:0] first_10 = search_10_reg[slot] + search_step_10_reg[slot];
      wire signed [SEARCH_W-1:0] second_10 = search_10_reg[slot] + (search_step_10_reg[slot] <<< 1);
      wire signed [SEARCH_W-1:0] third_10 = search_10_reg[slot] + search_triple_10_reg[slot];

      // Not yet turned: the sign is still that of the block's start side
      wire before1_8 = first_8[SEARCH_W-1] ^ falling_8_reg[slot];
      wire before2_8 = second_8[SEARCH_W-1] ^ falling_8_reg[slot];
      wire before3_8 = third_8[SEARCH_W-1] ^ falling_8_reg[slot];
      wire before1_9 = first_9[SEARCH_W-1] ^ falling_9_reg[slot];
      wire before2_9 = second_9[SEARCH_W-1] ^ falling_9_reg[slot];
      wire before3_9 = third_9[SEARCH_W-1] ^ falling_9_reg[slot];
      wire before1_10 = first_10[SEARCH_W-1] ^ falling_10_reg[slot];
      wire before2_10 = second_10[SEARCH_W-1] ^ falling_10_reg[slot];
      wire before3_10 = third_10[SEARCH_W-1] ^ falling_10_reg[slot];

      assign search_8_pick[slot] = before3_8 ? third_8 : before2_8 ? second_8
          : before1_8 ? first_8 : search_8_reg[slot];
      assign search_8_count[slot] = before3_8 ? 2'd3 : before2_8 ? 2'd2 : before1_8 ? 2'd1 : 2'd0;
      assign search_8_beyond[slot] = end_8[SEARCH_W-1] ^ falling_8_reg[slot];
      assign search_9_pick[slot] = before3_9 ? third_9 : before2_9 ? second_9
          : before1_9 ? first_9 : search_9_reg[slot];
      assign search_9_count[slot] = before3_9 ? 2'd3 : before2_9 ? 2'd2 : before1_9 ? 2'd1 : 2'd0;
      assign search_10_count[slot] = before3_10 ? 2'd3 : before2_10 ? 2'd2 : before1_10 ? 2'd1 : 2'd0;
    end
  endgenerate

  // Stage 9: interpolation products
  reg signed [33:0] interp_9_reg[0:2];
  reg [15:0] low_9_reg[0:2];
  reg signed [25:0] aperture_9_reg;
  reg possible_9_reg;

  always @(posedge clk) begin
    for (anchor = 0; anchor < 3; anchor = anchor + 1) begin
      interp_9_reg[anchor] <= ({{18{1'b0}}, high_8_reg[anchor]} - {{18{1'b0}}, low_8_reg[anchor]})
          * {{18{1'b0}}, fraction_8_reg[anchor]};
      low_9_reg[anchor] <= low_8_reg[anchor];
    end
    aperture_9_reg <= aperture_8_reg;
    possible_9_reg <= possible_8_reg;
    for (side = 0; side < 2; side = side + 1) begin
      search_9_reg[side] <= search_8_pick[side];
      search_step_9_reg[side] <= search_step_8_reg[side];
      search_triple_9_reg[side] <= search_triple_8_reg[side];
      falling_9_reg[side] <= falling_8_reg[side];
      limit_9_reg[side] <= search_8_count[side];
      beyond_9_reg[side] <= search_8_beyond[side];
    end
  end

  // Stage 10: anchor weights
  reg [15:0] weight_10_reg[0:2];
  reg signed [25:0] aperture_10_reg;
  reg possible_10_reg;

  wire [15:0] weight[0:2];

  generate
    for (slot = 0; slot < 3; slot = slot + 1) begin : g_weight
      wire signed [33:0] rounded = (interp_9_reg[slot] + 34'sd32768) >>> 16;
      assign weight[slot] = low_9_reg[slot] + rounded[15:0];
    end
  endgenerate

  always @(posedge clk) begin
    for (anchor = 0; anchor < 3; anchor = anchor + 1) begin
      weight_10_reg[anchor] <= weight[anchor];
    end
    aperture_10_reg <= aperture_9_reg;
    possible_10_reg <= possible_9_reg;
    for (side = 0; side < 2; side = side + 1) begin
      search_10_reg[side] <= search_9_pick[side];
      search_step_10_reg[side] <= search_step_9_reg[side];
      search_triple_10_reg[side] <= search_triple_9_reg[side];
      falling_10_reg[side] <= falling_9_reg[side];
      limit_10_reg[side] <= {limit_9_reg[side], search_9_count[side]};
      beyond_10_reg[side] <= beyond_9_reg[side];
    end
  end

  // Stage 11: stepper state and activity bit
  reg [15:0] weight0_11_reg;
  reg signed [16:0] step0_11_reg, step1_11_reg;
  reg signed [25:0] aperture_11_reg;
  reg active_11_reg;

  always @(posedge clk) begin
    weight0_11_reg <= weight_10_reg[0];
    step0_11_reg <= $signed({1'b0, weight_10_reg[1]}) - $signed({1'b0, weight_10_reg[0]});
    step1_11_reg <= $signed({1'b0, weight_10_reg[2]}) - $signed({1'b0, weight_10_reg[1]});
    aperture_11_reg <= aperture_10_reg;
    active_11_reg <= possible_10_reg && ((weight_10_reg[0] | weight_10_reg[1] | weight_10_reg[2]) != 16'd0);
    for (side = 0; side < 2; side = side + 1) begin
      limit_11_reg[side] <= beyond_10_reg[side] ? 7'd64 : {1'b0, limit_10_reg[side], search_10_count[side]};
      falling_11_reg[side] <= falling_10_reg[side];
    end
  end

  assign out_valid = valid_reg[STAGES-1];
  assign out_index = index_reg[STAGES];
  assign out_weight0 = weight0_11_reg;
  assign out_step0 = step0_11_reg;
  assign out_step1 = step1_11_reg;
  assign out_accept_limit1 = limit_11_reg[0];
  assign out_accept_limit2 = limit_11_reg[1];
  assign out_accept_falling1 = falling_11_reg[0];
  assign out_accept_falling2 = falling_11_reg[1];
  assign out_aperture = aperture_11_reg;
  assign out_active = active_11_reg;

endmodule
