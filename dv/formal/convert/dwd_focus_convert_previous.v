// Converter before retiming, copied from rtl/dwd_focus_convert.v of commit
// 5bb8281 with only the module name changed. It is the proof's reference.
module dwd_focus_convert_previous #(
    parameter integer INFO_W = 4
) (
    input  wire              clk,
    input  wire              in_valid,
    input  wire [INFO_W-1:0] in_info,
    input  wire [       2:0] in_shift,
    input  wire [     103:0] in_start,
    input  wire [     103:0] in_end,
    output wire              out_valid,
    output wire [INFO_W-1:0] out_info,
    output wire [     273:0] out_diffs
);

  localparam integer W = 60;

  function [W-1:0] widen;
    input [47:0] value;
    input integer width;
    integer b;
    begin
      for (b = 0; b < W; b = b + 1) begin
        widen[b] = (b < width) ? value[b] : value[width-1];
      end
    end
  endfunction

  // Anchor fields: value [103:56], slope [55:29], curve [28:0]
  wire [W-1:0] start_value = widen(in_start[103:56], 48);
  wire [W-1:0] start_slope = widen({21'd0, in_start[55:29]}, 27);
  wire [W-1:0] start_curve = widen({19'd0, in_start[28:0]}, 29);
  wire [W-1:0] end_value = widen(in_end[103:56], 48);
  wire [W-1:0] end_slope = widen({21'd0, in_end[55:29]}, 27);
  wire [W-1:0] end_curve = widen({19'd0, in_end[28:0]}, 29);

  reg [8:0] valid_reg;
  reg [INFO_W-1:0] info_reg[0:8];
  reg [2:0] shift_reg[0:4];
  reg [53:0] d0_reg[0:8];

  // Taylor coefficients at 27 fraction bits
  reg [W-1:0] a0_reg;
  reg [W-1:0] a1_reg;
  reg [W-1:0] a2_reg;
  reg [W-1:0] b0_reg;
  reg [W-1:0] b1_reg;
  reg [W-1:0] b2_reg;

  always @(posedge clk) begin
    a0_reg <= start_value;
    a1_reg <= start_slope << (in_shift + 3'd2);
    a2_reg <= start_curve << {in_shift, 1'b0};
    b0_reg <= end_value;
    b1_reg <= end_slope << (in_shift + 3'd2);
    b2_reg <= end_curve << {in_shift, 1'b0};
  end

  // End conditions
  reg [W-1:0] partial0_reg;
  reg [W-1:0] e1_reg;
  reg [W-1:0] e2_reg;
  reg [W-1:0] a1_k1_reg;
  reg [W-1:0] a2_k1_reg;

  always @(posedge clk) begin
    partial0_reg <= b0_reg - a0_reg - a1_reg;
    e1_reg       <= b1_reg - a1_reg - (a2_reg << 1);
    e2_reg       <= b2_reg - a2_reg;
    a1_k1_reg    <= a1_reg;
    a2_k1_reg    <= a2_reg;
  end

  reg [W-1:0] e0_reg;
  reg [W-1:0] e1_k2_reg;
  reg [W-1:0] e2_k2_reg;
  reg [W-1:0] a1_k2_reg;
  reg [W-1:0] a2_k2_reg;

  always @(posedge clk) begin
    e0_reg    <= partial0_reg - a2_k1_reg;
    e1_k2_reg <= e1_reg;
    e2_k2_reg <= e2_reg;
    a1_k2_reg <= a1_k1_reg;
    a2_k2_reg <= a2_k1_reg;
  end

  // a3 = 10 e0 - 4 e1 + e2, a4 = -15 e0 + 7 e1 - 2 e2, a5 = 6 e0 - 3 e1 + e2
  reg [W-1:0] p3_reg;
  reg [W-1:0] q3_reg;
  reg [W-1:0] p4_reg;
  reg [W-1:0] q4_reg;
  reg [W-1:0] p5_reg;
  reg [W-1:0] q5_reg;
  reg [W-1:0] a1_k3_reg;
  reg [W-1:0] a2_k3_reg;

  always @(posedge clk) begin
    p3_reg    <= (e0_reg << 3) + (e0_reg << 1);
    q3_reg    <= e2_k2_reg - (e1_k2_reg << 2);
    p4_reg    <= (e1_k2_reg << 3) - e1_k2_reg;
    q4_reg    <= e0_reg - (e0_reg << 4) - (e2_k2_reg << 1);
    p5_reg    <= (e0_reg << 2) + (e0_reg << 1);
    q5_reg    <= e2_k2_reg - (e1_k2_reg << 1) - e1_k2_reg;
    a1_k3_reg <= a1_k2_reg;
    a2_k3_reg <= a2_k2_reg;
  end

  reg [W-1:0] a1_k4_reg;
  reg [W-1:0] a2_k4_reg;
  reg [W-1:0] a3_reg;
  reg [W-1:0] a4_reg;
  reg [W-1:0] a5_reg;

  always @(posedge clk) begin
    a1_k4_reg <= a1_k3_reg;
    a2_k4_reg <= a2_k3_reg;
    a3_reg    <= p3_reg + q3_reg;
    a4_reg    <= p4_reg + q4_reg;
    a5_reg    <= p5_reg + q5_reg;
  end

  // Scale to 52 fraction bits: c_k = a_k << (25 - k*h)
  wire [  4:0] h = {2'b00, shift_reg[4]};
  reg  [W-1:0] c1_reg;
  reg  [W-1:0] c2_reg;
  reg  [W-1:0] c3_reg;
  reg  [W-1:0] c4_reg;
  reg  [W-1:0] c5_reg;

  always @(posedge clk) begin
    c1_reg <= a1_k4_reg << (5'd25 - h);
    c2_reg <= a2_k4_reg << (5'd25 - 2 * h);
    c3_reg <= a3_reg << (5'd25 - 3 * h);
    c4_reg <= a4_reg << (5'd25 - 4 * h);
    c5_reg <= a5_reg << (5'd25 - 5 * h);
  end

  // Forward differences from the Stirling numbers
  reg [W-1:0] x5_k6_reg;
  reg [W-1:0] u4_reg;
  reg [W-1:0] u3a_reg;
  reg [W-1:0] u3b_reg;
  reg [W-1:0] u2a_reg;
  reg [W-1:0] u2b_reg;
  reg [W-1:0] u2c_reg;
  reg [W-1:0] u1a_reg;
  reg [W-1:0] u1b_reg;

  always @(posedge clk) begin
    x5_k6_reg <= (c5_reg << 7) - (c5_reg << 3);
    u4_reg    <= (c4_reg << 4) + (c4_reg << 3);
    u3a_reg   <= c3_reg + (c4_reg << 2) + (c4_reg << 1);
    u3b_reg   <= (c5_reg << 4) + (c5_reg << 3) + c5_reg;
    u2a_reg   <= c2_reg + (c3_reg << 1) + c3_reg;
    u2b_reg   <= (c4_reg << 3) - c4_reg;
    u2c_reg   <= (c5_reg << 4) - c5_reg;
    u1a_reg   <= c1_reg + c2_reg + c3_reg;
    u1b_reg   <= c4_reg + c5_reg;
  end

  reg [W-1:0] x1_k7_reg;
  reg [W-1:0] x4_k7_reg;
  reg [W-1:0] x5_k7_reg;
  reg [W-1:0] u3_reg;
  reg [W-1:0] u2_reg;

  always @(posedge clk) begin
    x1_k7_reg <= u1a_reg + u1b_reg;
    // 24 c4 + 240 c5, with 240 c5 taken from x5 so that no sum on the c5
    // path has three terms
    x4_k7_reg <= u4_reg + (x5_k6_reg << 1);
    x5_k7_reg <= x5_k6_reg;
    u3_reg    <= u3a_reg + u3b_reg;
    u2_reg    <= u2a_reg + u2b_reg + u2c_reg;
  end

  reg [W-1:0] x1_reg;
  reg [W-1:0] x2_reg;
  reg [W-1:0] x3_reg;
  reg [W-1:0] x4_reg;
  reg [W-1:0] x5_reg;

  always @(posedge clk) begin
    x1_reg <= x1_k7_reg;
    x2_reg <= u2_reg << 1;
    x3_reg <= (u3_reg << 2) + (u3_reg << 1);
    x4_reg <= x4_k7_reg;
    x5_reg <= x5_k7_reg;
  end

  // Side data
  integer k;

  always @(posedge clk) begin
    valid_reg <= {valid_reg[7:0], in_valid};
    info_reg[0] <= in_info;
    d0_reg[0] <= {in_start[100:56], 9'd0};
    shift_reg[0] <= in_shift;
    for (k = 1; k < 9; k = k + 1) begin
      info_reg[k] <= info_reg[k-1];
      d0_reg[k]   <= d0_reg[k-1];
    end
    for (k = 1; k < 5; k = k + 1) begin
      shift_reg[k] <= shift_reg[k-1];
    end
  end

  assign out_valid = valid_reg[8];
  assign out_info = info_reg[8];
  assign out_diffs = {
    d0_reg[8], x1_reg[59:16], x2_reg[59:16], x3_reg[59:16], x4_reg[59:16], x5_reg[59:16]
  };

endmodule
