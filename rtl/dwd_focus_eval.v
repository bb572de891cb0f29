// One evaluation pipeline of the square-root pool. From a position
// difference in mm, a depth index and two directions it computes the distance
// R, the projection g and the derivatives R1 and R2 exactly as the focusing
// chapter defines them. Multiplies, the square root and both divisions are
// pipelined. Each field of side data rides along only as far as it is used,
// and the deep stretches wait in RAM lines. It also flags a cross term below
// 16 samples, which the anchor placement needs.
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
    input  wire signed [      31:0] in_start_x,
    input  wire signed [      31:0] in_start_z,
    output reg                      out_valid,
    output reg         [       1:0] out_kind,
    output reg         [INFO_W-1:0] out_info,
    output reg         [      33:0] out_root,
    output reg signed  [      51:0] out_proj,
    output reg                      out_cross_near,
    output reg signed  [      25:0] out_slope,
    output reg         [      26:0] out_curve,
    output reg signed  [      26:0] out_tx_slope
);

  localparam integer MULT_LATENCY = 6;
  localparam integer ROOT_W = 34;
  localparam integer SQRT_LATENCY = ROOT_W + 1;
  localparam integer SLOPE_Q_W = 25;
  localparam integer CURVE_Q_W = 27;
  localparam integer DIV_STEPS = 2;
  localparam integer DIV1_LATENCY = 4 + (SLOPE_Q_W + DIV_STEPS - 1) / DIV_STEPS;
  localparam integer DIV2_LATENCY = 4 + (CURVE_Q_W + DIV_STEPS - 1) / DIV_STEPS;

  localparam integer LATENCY = 3 * MULT_LATENCY + SQRT_LATENCY + DIV1_LATENCY + DIV2_LATENCY + 6;

  // Side fields
  localparam integer TAG_W = 2 + INFO_W;
  localparam integer WEIGHT_W = 26;
  localparam integer TX_W = 27;
  localparam integer PROJ_W = 53;
  localparam integer SLOPE_W = 26;
  localparam integer SUM_W = 70;
  localparam integer BLOCK_W = 24;
  localparam integer SUM_PAD_W = (SUM_W + BLOCK_W - 1) / BLOCK_W * BLOCK_W;

  // Deep side data in RAM lines. Reads trail the shared write pointer by the
  // line's delay less one, for the read register.
  localparam integer LINE_ADDR_W = 6;
  localparam integer SHORT_ADDR_W = 5;
  localparam integer SQRT_LAG_VALUE = SQRT_LATENCY - 1;
  localparam integer DIV1_LAG_VALUE = DIV1_LATENCY - 1;
  localparam integer DIV2_LAG_VALUE = DIV2_LATENCY - 1;
  localparam [LINE_ADDR_W-1:0] SQRT_LAG = SQRT_LAG_VALUE[LINE_ADDR_W-1:0];
  localparam [SHORT_ADDR_W-1:0] DIV1_LAG = DIV1_LAG_VALUE[SHORT_ADDR_W-1:0];
  localparam [SHORT_ADDR_W-1:0] DIV2_LAG = DIV2_LAG_VALUE[SHORT_ADDR_W-1:0];

  // Valid through the whole pipeline
  reg [LATENCY-2:0] valid_chain_reg;

  always @(posedge clk) begin
    valid_chain_reg <= {valid_chain_reg[LATENCY-3:0], in_valid};
  end

  // The pointer moves while an evaluation is in flight, so every line keeps
  // its delay for it. With nothing in flight it returns to 0, which after
  // reset gives it a known value without a reset of its own.
  reg [LINE_ADDR_W-1:0] line_addr_reg;

  always @(posedge clk) begin
    if (in_valid || |valid_chain_reg) begin
      line_addr_reg <= line_addr_reg + 1'b1;
    end else begin
      line_addr_reg <= {LINE_ADDR_W{1'b0}};
    end
  end

  // Sum of two terms modulo 2^SUM_W in carry-select blocks. Each block is added
  // for both carries in and the carry from below picks one, so no carry runs
  // through more than one block. Synthesis trades spare time for area, and a
  // single adder across the whole width came out just short of the clock.
  function [SUM_W-1:0] add2;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    reg [SUM_PAD_W-1:0] x_pad;
    reg [SUM_PAD_W-1:0] y_pad;
    reg [SUM_PAD_W-1:0] total;
    reg [BLOCK_W:0] sum_zero;
    reg [BLOCK_W+1:0] sum_one;
    reg carry;
    integer k;
    integer block;
    begin
      for (k = 0; k < SUM_PAD_W; k = k + 1) begin
        x_pad[k] = (k < SUM_W) ? x[k] : 1'b0;
        y_pad[k] = (k < SUM_W) ? y[k] : 1'b0;
      end
      total = {SUM_PAD_W{1'b0}};
      carry = 1'b0;
      for (block = 0; block < SUM_PAD_W / BLOCK_W; block = block + 1) begin
        sum_zero = {1'b0, x_pad[block*BLOCK_W+:BLOCK_W]} + {1'b0, y_pad[block*BLOCK_W+:BLOCK_W]};
        sum_one  = {1'b0, x_pad[block*BLOCK_W+:BLOCK_W], 1'b1} + {1'b0, y_pad[block*BLOCK_W+:BLOCK_W], 1'b1};
        if (carry) begin
          total[block*BLOCK_W+:BLOCK_W] = sum_one[BLOCK_W:1];
          carry = sum_one[BLOCK_W+1];
        end else begin
          total[block*BLOCK_W+:BLOCK_W] = sum_zero[BLOCK_W-1:0];
          carry = sum_zero[BLOCK_W];
        end
      end
      add2 = total[SUM_W-1:0];
    end
  endfunction

  // Sum of three terms and a carry modulo 2^SUM_W, one carry-save row and
  // then add2. The carry takes the free low bit of the carry row.
  function [SUM_W-1:0] add3c;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    input [SUM_W-1:0] z;
    input carry;
    begin
      add3c = add2(
          x ^ y ^ z,
          {
            (x[SUM_W-2:0] & y[SUM_W-2:0]) | (x[SUM_W-2:0] & z[SUM_W-2:0]) |
                              (y[SUM_W-2:0] & z[SUM_W-2:0]),
            carry
          }
      );
    end
  endfunction

  function [SUM_W-1:0] add3;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    input [SUM_W-1:0] z;
    begin
      add3 = add3c(x, y, z, 1'b0);
    end
  endfunction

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
  wire [63:0] start_a;

  dwd_focus_mult #(
      .A_W(21),
      .B_W(27)
  ) u_mult_dx (
      .clk    (clk),
      .a      (in_dx),
      .b      ({1'b0, scale}),
      .product(dx_scaled)
  );

  dwd_focus_mult #(
      .A_W(21),
      .B_W(27)
  ) u_mult_dz (
      .clk    (clk),
      .a      (in_dz),
      .b      ({1'b0, scale}),
      .product(dz_scaled)
  );

  dwd_focus_mult #(
      .A_W(18),
      .B_W(16)
  ) u_mult_mx (
      .clk    (clk),
      .a      ({1'b0, in_m}),
      .b      (in_ds),
      .product(m_ds)
  );

  dwd_focus_mult #(
      .A_W(18),
      .B_W(16)
  ) u_mult_mz (
      .clk    (clk),
      .a      ({1'b0, in_m}),
      .b      (in_dc),
      .product(m_dc)
  );

  dwd_focus_mult #(
      .A_W(16),
      .B_W(16),
      .SQUARE(1)
  ) u_mult_ww (
      .clk    (clk),
      .a      (in_ds),
      .b      (in_ds),
      .product(ds_ds)
  );

  dwd_focus_mult #(
      .A_W(16),
      .B_W(16),
      .SQUARE(1)
  ) u_mult_zz (
      .clk    (clk),
      .a      (in_dc),
      .b      (in_dc),
      .product(dc_dc)
  );

  dwd_focus_mult #(
      .A_W(16),
      .B_W(16)
  ) u_mult_tx (
      .clk    (clk),
      .a      (in_ds),
      .b      (in_ks),
      .product(ds_ks)
  );

  dwd_focus_mult #(
      .A_W(16),
      .B_W(16)
  ) u_mult_tz (
      .clk    (clk),
      .a      (in_dc),
      .b      (in_kc),
      .product(dc_kc)
  );

  dwd_focus_delay #(
      .WIDTH(TAG_W + 32),
      .DEPTH(MULT_LATENCY)
  ) u_side_a (
      .clk     (clk),
      .in_data ({in_kind, in_info, in_ks, in_kc}),
      .out_data(side_a)
  );

  // Start offsets in samples, zero except for transmit model 3
  dwd_focus_delay #(
      .WIDTH(64),
      .DEPTH(MULT_LATENCY)
  ) u_start_a (
      .clk     (clk),
      .in_data ({in_start_x, in_start_z}),
      .out_data(start_a)
  );

  // Point relative to the element in sample units. The rounding of the
  // scaled position enters as the carry, (x + 2^15) >> 16 = (x >> 16) + x[15].
  wire [SUM_W-1:0] vx_sum = add3c(
      {
        {(SUM_W - 32) {dx_scaled[47]}}, dx_scaled[47:16]
      },
      {
        {(SUM_W - 34) {m_ds[33]}}, m_ds
      },
      {
        {(SUM_W - 32) {start_a[63]}}, start_a[63:32]
      },
      dx_scaled[15]
  );
  wire [SUM_W-1:0] vz_sum = add3c(
      {
        {(SUM_W - 32) {dz_scaled[47]}}, dz_scaled[47:16]
      },
      {
        {(SUM_W - 34) {m_dc[33]}}, m_dc
      },
      {
        {(SUM_W - 32) {start_a[31]}}, start_a[31:0]
      },
      dz_scaled[15]
  );
  wire [SUM_W-1:0] weight_sum = add3(
      {{(SUM_W - 32) {1'b0}}, ds_ds}, {{(SUM_W - 32) {1'b0}}, dc_dc}, {SUM_W{1'b0}}
  );
  wire [SUM_W-1:0] tx_dot = add3(
      {{(SUM_W - 32) {ds_ks[31]}}, ds_ks}, {{(SUM_W - 32) {dc_kc[31]}}, dc_kc}, {SUM_W{1'b0}}
  );

  reg signed [34:0] vx_reg;
  reg signed [34:0] vz_reg;
  reg [WEIGHT_W-1:0] weight_b_reg;
  reg [TX_W-1:0] tx_slope_reg;
  reg [TAG_W+31:0] side_b_reg;

  always @(posedge clk) begin
    vx_reg       <= vx_sum[34:0];
    vz_reg       <= vz_sum[34:0];
    weight_b_reg <= weight_sum[31:6];
    tx_slope_reg <= tx_dot[32:6];
    side_b_reg   <= side_a;
  end

  // Squares and projection
  wire signed [69:0] vx_square;
  wire signed [69:0] vz_square;
  wire signed [50:0] vx_proj;
  wire signed [50:0] vz_proj;
  wire [TAG_W+WEIGHT_W+TX_W-1:0] side_c;

  dwd_focus_mult #(
      .A_W(35),
      .B_W(35),
      .SQUARE(1)
  ) u_mult_vxx (
      .clk    (clk),
      .a      (vx_reg),
      .b      (vx_reg),
      .product(vx_square)
  );

  dwd_focus_mult #(
      .A_W(35),
      .B_W(35),
      .SQUARE(1)
  ) u_mult_vzz (
      .clk    (clk),
      .a      (vz_reg),
      .b      (vz_reg),
      .product(vz_square)
  );

  dwd_focus_mult #(
      .A_W(35),
      .B_W(16)
  ) u_mult_vxk (
      .clk    (clk),
      .a      (vx_reg),
      .b      (side_b_reg[31:16]),
      .product(vx_proj)
  );

  dwd_focus_mult #(
      .A_W(35),
      .B_W(16)
  ) u_mult_vzk (
      .clk    (clk),
      .a      (vz_reg),
      .b      (side_b_reg[15:0]),
      .product(vz_proj)
  );

  // Cross term for the anchor placement, with the beam direction as k
  wire signed [50:0] vx_cross;
  wire signed [50:0] vz_cross;

  dwd_focus_mult #(
      .A_W(35),
      .B_W(16)
  ) u_mult_vxc (
      .clk    (clk),
      .a      (vx_reg),
      .b      (side_b_reg[15:0]),
      .product(vx_cross)
  );

  dwd_focus_mult #(
      .A_W(35),
      .B_W(16)
  ) u_mult_vzc (
      .clk    (clk),
      .a      (vz_reg),
      .b      (side_b_reg[31:16]),
      .product(vz_cross)
  );

  dwd_focus_delay #(
      .WIDTH(TAG_W + WEIGHT_W + TX_W),
      .DEPTH(MULT_LATENCY)
  ) u_side_c (
      .clk     (clk),
      .in_data ({side_b_reg[TAG_W+31:32], weight_b_reg, tx_slope_reg}),
      .out_data(side_c)
  );

  wire [SUM_W-1:0] radicand_sum = add3(
      {2'b00, vx_square[67:0]}, {2'b00, vz_square[67:0]}, {SUM_W{1'b0}}
  );
  wire [SUM_W-1:0] proj_sum = add3(
      {
        {(SUM_W - 51) {vx_proj[50]}}, vx_proj
      },
      {
        {(SUM_W - 51) {vz_proj[50]}}, vz_proj
      },
      {SUM_W{1'b0}}
  );

  wire [SUM_W-1:0] cross_sum = add3(
      {
        {(SUM_W - 51) {vx_cross[50]}}, vx_cross
      },
      {
        {(SUM_W - 51) {~vz_cross[50]}}, ~vz_cross
      },
      {
        {(SUM_W - 1) {1'b0}}, 1'b1
      }
  );

  reg [67:0] radicand_c_reg;
  reg [TAG_W+WEIGHT_W+TX_W+PROJ_W-2:0] side_c_reg;
  reg signed [51:0] cross_reg;

  always @(posedge clk) begin
    radicand_c_reg <= radicand_sum[67:0];
    side_c_reg     <= {side_c, proj_sum[PROJ_W-2:0]};
    cross_reg      <= cross_sum[51:0];
  end

  // |X| < 2^35, with the flag riding above the projection. The extra stage
  // keeps the compare off the adder.
  wire cross_near = (cross_reg[51:35] == 17'd0) ||
      ((cross_reg[51:35] == {17{1'b1}}) && (cross_reg[34:0] != 35'd0));

  reg [67:0] radicand_reg;
  reg [TAG_W+WEIGHT_W+TX_W+PROJ_W-1:0] side_d_reg;

  always @(posedge clk) begin
    radicand_reg <= radicand_c_reg;
    side_d_reg <= {
      side_c_reg[TAG_W+WEIGHT_W+TX_W+PROJ_W-2:PROJ_W-1], cross_near, side_c_reg[PROJ_W-2:0]
    };
  end

  // Square root. Side from the top: kind, info, weight, transmit slope,
  // projection.
  localparam integer SIDE_E_W = TAG_W + WEIGHT_W + TX_W + PROJ_W;

  wire [  ROOT_W-1:0] root;
  wire [SIDE_E_W-1:0] side_e;

  dwd_sqrt_unit #(
      .IN_W(2 * ROOT_W)
  ) u_sqrt (
      .clk     (clk),
      .radicand(radicand_reg),
      .root    (root)
  );

  dwd_ram_1r1w #(
      .WIDTH (SIDE_E_W),
      .DEPTH (1 << LINE_ADDR_W),
      .ADDR_W(LINE_ADDR_W)
  ) u_side_e (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(line_addr_reg - SQRT_LAG),
      .rd_data(side_e),
      .wr_en  (1'b1),
      .wr_addr(line_addr_reg),
      .wr_data(side_d_reg)
  );

  // First derivative, g / R
  wire [PROJ_W-2:0] proj_e = side_e[PROJ_W-2:0];
  wire [SUM_W-1:0] proj_negated = add3(
      {{(SUM_W - PROJ_W + 1) {1'b0}}, ~proj_e}, {{(SUM_W - 1) {1'b0}}, 1'b1}, {SUM_W{1'b0}}
  );
  wire [PROJ_W-2:0] proj_magnitude = proj_e[PROJ_W-2] ? proj_negated[PROJ_W-2:0] : proj_e;
  wire [SLOPE_Q_W-1:0] slope_magnitude;
  wire [SIDE_E_W+ROOT_W-1:0] side_f;

  dwd_focus_divider #(
      .N_W  (PROJ_W + 8),
      .D_W  (ROOT_W),
      .Q_W  (SLOPE_Q_W),
      .STEPS(DIV_STEPS)
  ) u_div_slope (
      .clk      (clk),
      .numerator({proj_magnitude, 9'd0}),
      .divisor  (root),
      .quotient (slope_magnitude)
  );

  dwd_ram_1r1w #(
      .WIDTH (SIDE_E_W + ROOT_W),
      .DEPTH (1 << SHORT_ADDR_W),
      .ADDR_W(SHORT_ADDR_W)
  ) u_side_f (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(line_addr_reg[SHORT_ADDR_W-1:0] - DIV1_LAG),
      .rd_data(side_f),
      .wr_en  (1'b1),
      .wr_addr(line_addr_reg[SHORT_ADDR_W-1:0]),
      .wr_data({side_e, root})
  );

  wire [SUM_W-1:0] slope_negated = add3(
      {{(SUM_W - SLOPE_Q_W) {1'b1}}, ~slope_magnitude}, {{(SUM_W - 1) {1'b0}}, 1'b1}, {SUM_W{1'b0}}
  );

  reg signed [SLOPE_W-1:0] slope_reg;
  reg [SIDE_E_W+ROOT_W-1:0] side_g_reg;

  always @(posedge clk) begin
    slope_reg  <= side_f[ROOT_W+PROJ_W-2] ? slope_negated[SLOPE_W-1:0] : {1'b0, slope_magnitude};
    side_g_reg <= side_f;
  end

  // Second derivative, (|d|^2 - R1^2) / R
  localparam integer SIDE_H_W = SIDE_E_W + ROOT_W + SLOPE_W;

  wire signed [51:0] slope_square;
  wire [SIDE_H_W-1:0] side_h;

  dwd_focus_mult #(
      .A_W(26),
      .B_W(26),
      .SQUARE(1)
  ) u_mult_r1 (
      .clk    (clk),
      .a      (slope_reg),
      .b      (slope_reg),
      .product(slope_square)
  );

  dwd_focus_delay #(
      .WIDTH(SIDE_H_W),
      .DEPTH(MULT_LATENCY)
  ) u_side_h (
      .clk     (clk),
      .in_data ({side_g_reg, slope_reg}),
      .out_data(side_h)
  );

  // Side from here on: kind, info, transmit slope, projection, root, slope.
  // The weight is used up.
  localparam integer SIDE_J_W = TAG_W + TX_W + PROJ_W + ROOT_W + SLOPE_W;

  wire [WEIGHT_W-1:0] weight_h = side_h[SIDE_H_W-TAG_W-1:SIDE_H_W-TAG_W-WEIGHT_W];
  wire [SUM_W-1:0] curve_numerator = add3(
      {
        {(SUM_W - WEIGHT_W) {1'b0}}, weight_h
      },
      {
        {(SUM_W - 28) {1'b1}}, ~slope_square[51:24]
      },
      {
        {(SUM_W - 1) {1'b0}}, 1'b1
      }
  );

  reg [25:0] curve_numerator_reg;
  reg [SIDE_J_W-1:0] side_j_reg;

  always @(posedge clk) begin
    curve_numerator_reg <= curve_numerator[SUM_W-1] ? 26'd0 : curve_numerator[25:0];
    side_j_reg          <= {side_h[SIDE_H_W-1:SIDE_H_W-TAG_W], side_h[SIDE_J_W-TAG_W-1:0]};
  end

  wire [CURVE_Q_W-1:0] curve;
  wire [ SIDE_J_W-1:0] side_k;

  dwd_focus_divider #(
      .N_W  (42),
      .D_W  (ROOT_W),
      .Q_W  (CURVE_Q_W),
      .STEPS(DIV_STEPS)
  ) u_div_curve (
      .clk      (clk),
      .numerator({curve_numerator_reg, 16'd0}),
      .divisor  (side_j_reg[ROOT_W+SLOPE_W-1:SLOPE_W]),
      .quotient (curve)
  );

  dwd_ram_1r1w #(
      .WIDTH (SIDE_J_W),
      .DEPTH (1 << SHORT_ADDR_W),
      .ADDR_W(SHORT_ADDR_W)
  ) u_side_k (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(line_addr_reg[SHORT_ADDR_W-1:0] - DIV2_LAG),
      .rd_data(side_k),
      .wr_en  (1'b1),
      .wr_addr(line_addr_reg[SHORT_ADDR_W-1:0]),
      .wr_data(side_j_reg)
  );

  always @(posedge clk) begin
    out_valid <= valid_chain_reg[LATENCY-2];
    {out_kind, out_info, out_tx_slope, out_cross_near, out_proj, out_root, out_slope} <= side_k;
    out_curve <= curve;
  end

endmodule
