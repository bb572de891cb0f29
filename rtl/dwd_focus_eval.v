// One evaluation pipeline of the square-root pool. From a position
// difference in mm, a depth index and two directions it computes the distance
// R, the projection g and the derivatives R1 and R2 exactly as the focusing
// chapter defines them. Multiplies, the square root and both divisions are
// pipelined, and the side data rides along in delay lines.
module dwd_focus_eval #(
    parameter integer INFO_W = 8
) (
    input  wire                     clk,
    input  wire        [      25:0] scale,
    input  wire                     in_valid,
    input  wire        [       1:0] in_kind,
    input  wire        [INFO_W-1:0] in_info,
    input  wire signed [      20:0] in_dx,
    input  wire signed [      20:0] in_dz,
    input  wire        [      16:0] in_m,
    input  wire signed [      15:0] in_ds,
    input  wire signed [      15:0] in_dc,
    input  wire signed [      15:0] in_ks,
    input  wire signed [      15:0] in_kc,
    output reg                      out_valid,
    output reg         [       1:0] out_kind,
    output reg         [INFO_W-1:0] out_info,
    output reg         [      33:0] out_root,
    output reg signed  [      51:0] out_proj,
    output reg signed  [      25:0] out_slope,
    output reg         [      26:0] out_curve,
    output reg signed  [      26:0] out_tx_slope
);

  localparam integer MULT_LATENCY = 6;
  localparam integer ROOT_W = 34;
  localparam integer SQRT_LATENCY = ROOT_W + 1;
  localparam integer SLOPE_Q_W = 25;
  localparam integer CURVE_Q_W = 27;
  localparam integer DIV1_LATENCY = SLOPE_Q_W + 2;
  localparam integer DIV2_LATENCY = CURVE_Q_W + 2;
  localparam integer TAG_W = 1 + 2 + INFO_W;

  // Scale products and direction products
  wire signed [47:0] dx_scaled;
  wire signed [47:0] dz_scaled;
  wire signed [33:0] m_ds;
  wire signed [33:0] m_dc;
  wire signed [31:0] ds_ds;
  wire signed [31:0] dc_dc;
  wire signed [31:0] ds_ks;
  wire signed [31:0] dc_kc;
  wire [TAG_W+31:0] side_a;

  dwd_focus_mult #(
      .A_W(21),
      .B_W(27)
  ) u_mult_dx (
      .clk(clk),
      .a(in_dx),
      .b({1'b0, scale}),
      .product(dx_scaled)
  );
  dwd_focus_mult #(
      .A_W(21),
      .B_W(27)
  ) u_mult_dz (
      .clk(clk),
      .a(in_dz),
      .b({1'b0, scale}),
      .product(dz_scaled)
  );
  dwd_focus_mult #(
      .A_W(18),
      .B_W(16)
  ) u_mult_mx (
      .clk(clk),
      .a({1'b0, in_m}),
      .b(in_ds),
      .product(m_ds)
  );
  dwd_focus_mult #(
      .A_W(18),
      .B_W(16)
  ) u_mult_mz (
      .clk(clk),
      .a({1'b0, in_m}),
      .b(in_dc),
      .product(m_dc)
  );
  dwd_focus_mult #(
      .A_W(16),
      .B_W(16)
  ) u_mult_ww (
      .clk(clk),
      .a(in_ds),
      .b(in_ds),
      .product(ds_ds)
  );
  dwd_focus_mult #(
      .A_W(16),
      .B_W(16)
  ) u_mult_zz (
      .clk(clk),
      .a(in_dc),
      .b(in_dc),
      .product(dc_dc)
  );
  dwd_focus_mult #(
      .A_W(16),
      .B_W(16)
  ) u_mult_tx (
      .clk(clk),
      .a(in_ds),
      .b(in_ks),
      .product(ds_ks)
  );
  dwd_focus_mult #(
      .A_W(16),
      .B_W(16)
  ) u_mult_tz (
      .clk(clk),
      .a(in_dc),
      .b(in_kc),
      .product(dc_kc)
  );

  dwd_focus_delay #(
      .WIDTH(TAG_W + 32),
      .DEPTH(MULT_LATENCY)
  ) u_side_a (
      .clk     (clk),
      .in_data ({in_valid, in_kind, in_info, in_ks, in_kc}),
      .out_data(side_a)
  );

  // Sample units, then the point relative to the element
  reg signed  [      31:0] sx_reg;
  reg signed  [      31:0] sz_reg;
  reg signed  [      33:0] m_ds_reg;
  reg signed  [      33:0] m_dc_reg;
  reg         [      31:0] weight_a_reg;
  reg signed  [      32:0] tx_dot_reg;
  reg         [TAG_W+31:0] side_b_reg;

  reg signed  [      34:0] vx_reg;
  reg signed  [      34:0] vz_reg;
  reg         [      31:0] weight_b_reg;
  reg signed  [      26:0] tx_slope_reg;
  reg         [TAG_W+31:0] side_c_reg;

  wire signed [      47:0] dx_rounded = dx_scaled + 48'sd32768;
  wire signed [      47:0] dz_rounded = dz_scaled + 48'sd32768;

  always @(posedge clk) begin
    sx_reg       <= dx_rounded[47:16];
    sz_reg       <= dz_rounded[47:16];
    m_ds_reg     <= m_ds;
    m_dc_reg     <= m_dc;
    weight_a_reg <= ds_ds + dc_dc;
    tx_dot_reg   <= {ds_ks[31], ds_ks} + {dc_kc[31], dc_kc};
    side_b_reg   <= side_a;
  end

  always @(posedge clk) begin
    vx_reg       <= {{3{sx_reg[31]}}, sx_reg} + {m_ds_reg[33], m_ds_reg};
    vz_reg       <= {{3{sz_reg[31]}}, sz_reg} + {m_dc_reg[33], m_dc_reg};
    weight_b_reg <= weight_a_reg;
    tx_slope_reg <= tx_dot_reg[32:6];
    side_c_reg   <= side_b_reg;
  end

  // Squares and projection
  wire signed [69:0] vx_square;
  wire signed [69:0] vz_square;
  wire signed [50:0] vx_proj;
  wire signed [50:0] vz_proj;
  wire [TAG_W+58:0] side_d;

  dwd_focus_mult #(
      .A_W(35),
      .B_W(35)
  ) u_mult_vxx (
      .clk(clk),
      .a(vx_reg),
      .b(vx_reg),
      .product(vx_square)
  );
  dwd_focus_mult #(
      .A_W(35),
      .B_W(35)
  ) u_mult_vzz (
      .clk(clk),
      .a(vz_reg),
      .b(vz_reg),
      .product(vz_square)
  );
  dwd_focus_mult #(
      .A_W(35),
      .B_W(16)
  ) u_mult_vxk (
      .clk(clk),
      .a(vx_reg),
      .b(side_c_reg[31:16]),
      .product(vx_proj)
  );
  dwd_focus_mult #(
      .A_W(35),
      .B_W(16)
  ) u_mult_vzk (
      .clk(clk),
      .a(vz_reg),
      .b(side_c_reg[15:0]),
      .product(vz_proj)
  );

  dwd_focus_delay #(
      .WIDTH(TAG_W + 59),
      .DEPTH(MULT_LATENCY)
  ) u_side_d (
      .clk     (clk),
      .in_data ({side_c_reg[TAG_W+31:32], weight_b_reg, tx_slope_reg}),
      .out_data(side_d)
  );

  reg        [      67:0] radicand_reg;
  reg signed [      51:0] proj_reg;
  reg        [TAG_W+58:0] side_e_reg;

  always @(posedge clk) begin
    radicand_reg <= vx_square[67:0] + vz_square[67:0];
    proj_reg     <= {vx_proj[50], vx_proj} + {vz_proj[50], vz_proj};
    side_e_reg   <= side_d;
  end

  // Square root
  wire [ ROOT_W-1:0] root;
  wire [TAG_W+110:0] side_f;

  dwd_sqrt_unit #(
      .IN_W(2 * ROOT_W)
  ) u_sqrt (
      .clk     (clk),
      .radicand(radicand_reg),
      .root    (root)
  );

  dwd_focus_delay #(
      .WIDTH(TAG_W + 111),
      .DEPTH(SQRT_LATENCY)
  ) u_side_f (
      .clk     (clk),
      .in_data ({side_e_reg, proj_reg}),
      .out_data(side_f)
  );

  // First derivative, g / R
  wire signed [51:0] proj_f = side_f[51:0];
  wire [51:0] proj_magnitude = proj_f[51] ? (~proj_f + 1'b1) : proj_f;
  wire [SLOPE_Q_W-1:0] slope_magnitude;
  wire [TAG_W+144:0] side_g;

  dwd_focus_divider #(
      .N_W(61),
      .D_W(ROOT_W),
      .Q_W(SLOPE_Q_W)
  ) u_div_slope (
      .clk      (clk),
      .numerator({proj_magnitude, 9'd0}),
      .divisor  (root),
      .quotient (slope_magnitude)
  );

  dwd_focus_delay #(
      .WIDTH(TAG_W + 145),
      .DEPTH(DIV1_LATENCY)
  ) u_side_g (
      .clk     (clk),
      .in_data ({side_f, root}),
      .out_data(side_g)
  );

  reg signed [25:0] slope_reg;
  reg [TAG_W+144:0] side_h_reg;

  always @(posedge clk) begin
    slope_reg  <= side_g[85] ? -$signed({1'b0, slope_magnitude}) : $signed({1'b0, slope_magnitude});
    side_h_reg <= side_g;
  end

  // Second derivative, (|d|^2 - R1^2) / R
  wire signed [51:0] slope_square;
  wire [TAG_W+170:0] side_i;

  dwd_focus_mult #(
      .A_W(26),
      .B_W(26)
  ) u_mult_r1 (
      .clk(clk),
      .a(slope_reg),
      .b(slope_reg),
      .product(slope_square)
  );

  dwd_focus_delay #(
      .WIDTH(TAG_W + 171),
      .DEPTH(MULT_LATENCY)
  ) u_side_i (
      .clk     (clk),
      .in_data ({side_h_reg, slope_reg}),
      .out_data(side_i)
  );

  wire [31:0] weight_i = side_i[170:139];
  wire signed [28:0] curve_numerator = $signed(
      {3'b000, weight_i[31:6]}
  ) - $signed(
      {1'b0, slope_square[51:24]}
  );

  reg [25:0] curve_numerator_reg;
  reg [TAG_W+170:0] side_j_reg;

  always @(posedge clk) begin
    curve_numerator_reg <= curve_numerator[28] ? 26'd0 : curve_numerator[25:0];
    side_j_reg          <= side_i;
  end

  wire [CURVE_Q_W-1:0] curve;
  wire [  TAG_W+170:0] side_k;

  dwd_focus_divider #(
      .N_W(42),
      .D_W(ROOT_W),
      .Q_W(CURVE_Q_W)
  ) u_div_curve (
      .clk      (clk),
      .numerator({curve_numerator_reg, 16'd0}),
      .divisor  (side_j_reg[59:26]),
      .quotient (curve)
  );

  dwd_focus_delay #(
      .WIDTH(TAG_W + 171),
      .DEPTH(DIV2_LATENCY)
  ) u_side_k (
      .clk     (clk),
      .in_data (side_j_reg),
      .out_data(side_k)
  );

  // Side vector layout, from the top: valid, kind, info, weight (32),
  // transmit slope (27), projection (52), root (34), slope (26)
  always @(posedge clk) begin
    out_valid    <= side_k[TAG_W+170];
    out_kind     <= side_k[TAG_W+169:TAG_W+168];
    out_info     <= side_k[INFO_W+170:171];
    out_tx_slope <= side_k[138:112];
    out_proj     <= side_k[111:60];
    out_root     <= side_k[59:26];
    out_slope    <= side_k[25:0];
    out_curve    <= curve;
  end

endmodule
