// Forward-difference initialisation of one quintic span from the anchor data
// at both ends. Arithmetic wraps at 60 bits, which keeps every bit the
// stepper registers hold.
module dwd_focus_convert #(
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

  // Every later value is a sum of shifted terms. We reduce each sum to
  // carry-save form in one stage and split its final add in two: the lower
  // LOW_W bits and their carry are registered, and the upper half is added in
  // the next stage. No stage then holds a carry chain of the full width.
  localparam integer TERMS = 11;
  localparam integer NODES = 3 * TERMS - 4;
  localparam integer LOW_W = 30;
  localparam integer HIGH_W = W - LOW_W;

  // Carry-save form {carry, sum} of up to TERMS terms, with unused terms at
  // zero. Full adders take the oldest three nodes and append their sum and
  // carry, which makes a tree of five adder levels.
  function [2*W-1:0] carry_save;
    input [TERMS*W-1:0] terms;
    reg [NODES*W-1:0] node;
    reg [W-1:0] x;
    reg [W-1:0] y;
    reg [W-1:0] z;
    integer t;
    begin
      node = {NODES * W{1'b0}};
      node[TERMS*W-1:0] = terms;
      for (t = 0; t < TERMS - 2; t = t + 1) begin
        x = node[3*t*W+:W];
        y = node[(3*t+1)*W+:W];
        z = node[(3*t+2)*W+:W];
        node[(TERMS+2*t)*W+:W] = x ^ y ^ z;
        node[(TERMS+2*t+1)*W+:W] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      carry_save = node[(NODES-2)*W+:2*W];
    end
  endfunction

  // Lower half of a carry-save sum with its carry out, below the upper
  // halves of its two words
  localparam integer SPLIT_W = 2 * HIGH_W + LOW_W + 1;

  function [SPLIT_W-1:0] split_sum;
    input [2*W-1:0] saved;
    reg [LOW_W:0] lower;
    begin
      lower = {1'b0, saved[LOW_W-1:0]} + {1'b0, saved[W+LOW_W-1:W]};
      split_sum = {saved[2*W-1:W+LOW_W], saved[W-1:LOW_W], lower};
    end
  endfunction

  // Upper half added with the lower half's carry
  function [W-1:0] finish_sum;
    input [SPLIT_W-1:0] split;
    reg [HIGH_W-1:0] upper;
    begin
      upper = split[SPLIT_W-1:LOW_W+1+HIGH_W] + split[LOW_W+HIGH_W:LOW_W+1] +
          {{(HIGH_W - 1) {1'b0}}, split[LOW_W]};
      finish_sum = {upper, split[LOW_W-1:0]};
    end
  endfunction

  // a3 = 10 e0 - 4 e1 + e2, a4 = -15 e0 + 7 e1 - 2 e2, a5 = 6 e0 - 3 e1 + e2,
  // where e0 = b0 - a0 - a1 - a2, e1 = b1 - a1 - 2 a2 and e2 = b2 - a2, so
  //   a3 = 10 b0 - 10 a0 - 6 a1 - 3 a2 - 4 b1 + b2
  //   a4 = -15 b0 + 15 a0 + 8 a1 + 3 a2 + 7 b1 - 2 b2
  //   a5 = 6 b0 - 6 a0 - 3 a1 - a2 - 3 b1 + b2
  // A term -x enters as ~x, and the last term adds back the ones.
  wire [TERMS*W-1:0] a3_terms = {
    b0_reg << 3,
    b0_reg << 1,
    ~(a0_reg << 3),
    ~(a0_reg << 1),
    ~(a1_reg << 3),
    a1_reg << 1,
    ~(a2_reg << 2),
    a2_reg,
    ~(b1_reg << 2),
    b2_reg,
    60'd5
  };
  wire [TERMS*W-1:0] a4_terms = {
    ~(b0_reg << 4),
    b0_reg,
    a0_reg << 4,
    ~a0_reg,
    a1_reg << 3,
    a2_reg << 1,
    a2_reg,
    b1_reg << 3,
    ~b1_reg,
    ~(b2_reg << 1),
    60'd4
  };
  wire [TERMS*W-1:0] a5_terms = {
    b0_reg << 2,
    b0_reg << 1,
    ~(a0_reg << 3),
    a0_reg << 1,
    ~(a1_reg << 2),
    a1_reg,
    ~a2_reg,
    ~(b1_reg << 2),
    b1_reg,
    b2_reg,
    60'd4
  };

  // Carry-save sums
  reg [2*W-1:0] a3_saved_reg;
  reg [2*W-1:0] a4_saved_reg;
  reg [2*W-1:0] a5_saved_reg;
  reg [W-1:0] a1_k1_reg;
  reg [W-1:0] a2_k1_reg;

  always @(posedge clk) begin
    a3_saved_reg <= carry_save(a3_terms);
    a4_saved_reg <= carry_save(a4_terms);
    a5_saved_reg <= carry_save(a5_terms);
    a1_k1_reg    <= a1_reg;
    a2_k1_reg    <= a2_reg;
  end

  // Lower halves and their carries
  reg [SPLIT_W-1:0] a3_split_reg;
  reg [SPLIT_W-1:0] a4_split_reg;
  reg [SPLIT_W-1:0] a5_split_reg;
  reg [W-1:0] a1_k2_reg;
  reg [W-1:0] a2_k2_reg;

  always @(posedge clk) begin
    a3_split_reg <= split_sum(a3_saved_reg);
    a4_split_reg <= split_sum(a4_saved_reg);
    a5_split_reg <= split_sum(a5_saved_reg);
    a1_k2_reg    <= a1_k1_reg;
    a2_k2_reg    <= a2_k1_reg;
  end

  // Upper halves
  reg [W-1:0] a3_reg;
  reg [W-1:0] a4_reg;
  reg [W-1:0] a5_reg;
  reg [W-1:0] a1_k3_reg;
  reg [W-1:0] a2_k3_reg;

  always @(posedge clk) begin
    a3_reg    <= finish_sum(a3_split_reg);
    a4_reg    <= finish_sum(a4_split_reg);
    a5_reg    <= finish_sum(a5_split_reg);
    a1_k3_reg <= a1_k2_reg;
    a2_k3_reg <= a2_k2_reg;
  end

  // Spare stage, kept so that the latency stays at nine cycles
  reg [W-1:0] a1_k4_reg;
  reg [W-1:0] a2_k4_reg;
  reg [W-1:0] a3_k1_reg;
  reg [W-1:0] a4_k1_reg;
  reg [W-1:0] a5_k1_reg;

  always @(posedge clk) begin
    a1_k4_reg <= a1_k3_reg;
    a2_k4_reg <= a2_k3_reg;
    a3_k1_reg <= a3_reg;
    a4_k1_reg <= a4_reg;
    a5_k1_reg <= a5_reg;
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
    c3_reg <= a3_k1_reg << (5'd25 - 3 * h);
    c4_reg <= a4_k1_reg << (5'd25 - 4 * h);
    c5_reg <= a5_k1_reg << (5'd25 - 5 * h);
  end

  // Forward differences from the Stirling numbers:
  //   x1 = c1 + c2 + c3 + c4 + c5
  //   x2 = 2 c2 + 6 c3 + 14 c4 + 30 c5
  //   x3 = 6 c3 + 36 c4 + 150 c5
  //   x4 = 24 c4 + 240 c5
  //   x5 = 120 c5
  wire [TERMS*W-1:0] x1_terms = {{6 * W{1'b0}}, c1_reg, c2_reg, c3_reg, c4_reg, c5_reg};
  wire [TERMS*W-1:0] x2_terms = {
    {3 * W{1'b0}},
    c2_reg << 1,
    c3_reg << 2,
    c3_reg << 1,
    c4_reg << 4,
    ~(c4_reg << 1),
    c5_reg << 5,
    ~(c5_reg << 1),
    60'd2
  };
  wire [TERMS*W-1:0] x3_terms = {
    c3_reg << 2,
    c3_reg << 1,
    c4_reg << 5,
    c4_reg << 2,
    c5_reg << 7,
    c5_reg << 4,
    c5_reg << 2,
    c5_reg << 1,
    {3 * W{1'b0}}
  };
  wire [TERMS*W-1:0] x4_terms = {
    {6 * W{1'b0}}, c4_reg << 4, c4_reg << 3, c5_reg << 8, ~(c5_reg << 4), 60'd1
  };
  wire [TERMS*W-1:0] x5_terms = {{8 * W{1'b0}}, c5_reg << 7, ~(c5_reg << 3), 60'd1};

  reg [2*W-1:0] x1_saved_reg;
  reg [2*W-1:0] x2_saved_reg;
  reg [2*W-1:0] x3_saved_reg;
  reg [2*W-1:0] x4_saved_reg;
  reg [2*W-1:0] x5_saved_reg;

  always @(posedge clk) begin
    x1_saved_reg <= carry_save(x1_terms);
    x2_saved_reg <= carry_save(x2_terms);
    x3_saved_reg <= carry_save(x3_terms);
    x4_saved_reg <= carry_save(x4_terms);
    x5_saved_reg <= carry_save(x5_terms);
  end

  // Lower halves and their carries
  reg [SPLIT_W-1:0] x1_split_reg;
  reg [SPLIT_W-1:0] x2_split_reg;
  reg [SPLIT_W-1:0] x3_split_reg;
  reg [SPLIT_W-1:0] x4_split_reg;
  reg [SPLIT_W-1:0] x5_split_reg;

  always @(posedge clk) begin
    x1_split_reg <= split_sum(x1_saved_reg);
    x2_split_reg <= split_sum(x2_saved_reg);
    x3_split_reg <= split_sum(x3_saved_reg);
    x4_split_reg <= split_sum(x4_saved_reg);
    x5_split_reg <= split_sum(x5_saved_reg);
  end

  // Upper halves
  reg [W-1:0] x1_reg;
  reg [W-1:0] x2_reg;
  reg [W-1:0] x3_reg;
  reg [W-1:0] x4_reg;
  reg [W-1:0] x5_reg;

  always @(posedge clk) begin
    x1_reg <= finish_sum(x1_split_reg);
    x2_reg <= finish_sum(x2_split_reg);
    x3_reg <= finish_sum(x3_split_reg);
    x4_reg <= finish_sum(x4_split_reg);
    x5_reg <= finish_sum(x5_split_reg);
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
