// Formal harness: the retimed span converter against the previous one

// A task with PROVE_STAGE set proves the properties of that stage and assumes
// those of the stage before, which the previous task has proved. Without it
// every property is proved at once.
`ifndef PROVE_STAGE
`define PROVE_STAGE 0
`endif

`ifndef PROVE_PART
`define PROVE_PART 0
`endif

`define PROPERTY(stage, label, condition) \
  if ((`PROVE_STAGE == 0) || (`PROVE_STAGE == (stage))) begin \
    label : assert (condition); \
  end else if (`PROVE_STAGE == (stage) + 1) begin \
    assume (condition); \
  end

// The carry-save sums one at a time, selected by PROVE_PART. A part that
// names no sum leaves only the other properties of the stage.
`define SUM_PROPERTY(stage, part, label, condition) \
  if ((`PROVE_STAGE == 0) || ((`PROVE_STAGE == (stage)) && \
      ((`PROVE_PART == 0) || (`PROVE_PART == (part))))) begin \
    label : assert (condition); \
  end else if (`PROVE_STAGE == (stage) + 1) begin \
    assume (condition); \
  end
module convert_formal (
    input logic         clk,
    input logic         in_valid,
    input logic [  3:0] in_info,
    input logic [  2:0] in_shift,
    input logic [103:0] in_start,
    input logic [103:0] in_end
);

  localparam integer W = 60;
  localparam integer LOW_W = 30;
  localparam integer HIGH_W = W - LOW_W;
  localparam integer SPLIT_W = 2 * HIGH_W + LOW_W + 1;
  localparam integer LATENCY = 9;

  logic         retimed_valid;
  logic [  3:0] retimed_info;
  logic [273:0] retimed_diffs;
  logic         previous_valid;
  logic [  3:0] previous_info;
  logic [273:0] previous_diffs;

  dwd_focus_convert #(
      .INFO_W(4)
  ) retimed (
      .clk(clk),
      .in_valid(in_valid),
      .in_info(in_info),
      .in_shift(in_shift),
      .in_start(in_start),
      .in_end(in_end),
      .out_valid(retimed_valid),
      .out_info(retimed_info),
      .out_diffs(retimed_diffs)
  );

  dwd_focus_convert_previous #(
      .INFO_W(4)
  ) previous (
      .clk(clk),
      .in_valid(in_valid),
      .in_info(in_info),
      .in_shift(in_shift),
      .in_start(in_start),
      .in_end(in_end),
      .out_valid(previous_valid),
      .out_info(previous_info),
      .out_diffs(previous_diffs)
  );

  // Cycles since start, held at the latency. A stage is compared once the
  // input has reached it, because neither converter has a reset.
  logic [3:0] steps = 4'd0;

  always_ff @(posedge clk) begin
    if (steps != LATENCY) begin
      steps <= steps + 4'd1;
    end
  end

  // Value of a carry-save pair
  function automatic logic [W-1:0] saved_value(input logic [2*W-1:0] saved);
    saved_value = saved[W-1:0] + saved[2*W-1:W];
  endfunction

  // Value of a split sum: both upper halves at their weight, plus the lower
  // half with its carry
  function automatic logic [W-1:0] split_value(input logic [SPLIT_W-1:0] split);
    logic [HIGH_W-1:0] upper_first;
    logic [HIGH_W-1:0] upper_second;
    logic [   LOW_W:0] lower;
    upper_first = split[SPLIT_W-1:LOW_W+1+HIGH_W];
    upper_second = split[LOW_W+HIGH_W:LOW_W+1];
    lower = split[LOW_W:0];
    split_value = {upper_first, {LOW_W{1'b0}}} + {upper_second, {LOW_W{1'b0}}} +
        {{(HIGH_W - 1) {1'b0}}, lower};
  endfunction

  function automatic logic [W-1:0] times_six(input logic [W-1:0] value);
    times_six = (value << 2) + (value << 1);
  endfunction

  // Coefficients of the previous converter, in the stage where the retimed one
  // has them as carry-save pairs or split sums. The sums are grouped as in the
  // previous converter, which keeps the later stages easy to compare.
  function automatic logic [W-1:0] a3_of(input logic [W-1:0] e0, input logic [W-1:0] e1,
                                         input logic [W-1:0] e2);
    a3_of = ((e0 << 3) + (e0 << 1)) + (e2 - (e1 << 2));
  endfunction

  function automatic logic [W-1:0] a4_of(input logic [W-1:0] e0, input logic [W-1:0] e1,
                                         input logic [W-1:0] e2);
    a4_of = ((e1 << 3) - e1) + (e0 - (e0 << 4) - (e2 << 1));
  endfunction

  function automatic logic [W-1:0] a5_of(input logic [W-1:0] e0, input logic [W-1:0] e1,
                                         input logic [W-1:0] e2);
    a5_of = ((e0 << 2) + (e0 << 1)) + (e2 - (e1 << 1) - e1);
  endfunction

  wire [W-1:0] e0_first = previous.partial0_reg - previous.a2_k1_reg;
  wire [W-1:0] a3_first = a3_of(e0_first, previous.e1_reg, previous.e2_reg);
  wire [W-1:0] a4_first = a4_of(e0_first, previous.e1_reg, previous.e2_reg);
  wire [W-1:0] a5_first = a5_of(e0_first, previous.e1_reg, previous.e2_reg);
  wire [W-1:0] a3_second = a3_of(previous.e0_reg, previous.e1_k2_reg, previous.e2_k2_reg);
  wire [W-1:0] a4_second = a4_of(previous.e0_reg, previous.e1_k2_reg, previous.e2_k2_reg);
  wire [W-1:0] a5_second = a5_of(previous.e0_reg, previous.e1_k2_reg, previous.e2_k2_reg);

  // Differences of the previous converter, one stage ahead of its outputs
  wire [W-1:0] x1_first = previous.u1a_reg + previous.u1b_reg;
  wire [W-1:0] x2_first = (previous.u2a_reg + previous.u2b_reg + previous.u2c_reg) << 1;
  wire [W-1:0] x3_first = times_six(previous.u3a_reg + previous.u3b_reg);
  wire [W-1:0] x4_first = previous.u4_reg + (previous.x5_k6_reg << 1);
  wire [W-1:0] x5_first = previous.x5_k6_reg;

  // Registers that both converters hold alike
  wire anchors_equal = (retimed.a0_reg == previous.a0_reg) && (retimed.a1_reg == previous.a1_reg) &&
      (retimed.a2_reg == previous.a2_reg) && (retimed.b0_reg == previous.b0_reg) &&
      (retimed.b1_reg == previous.b1_reg) && (retimed.b2_reg == previous.b2_reg);
  wire low_first_equal = (retimed.a1_k1_reg == previous.a1_k1_reg) &&
      (retimed.a2_k1_reg == previous.a2_k1_reg);
  wire low_second_equal = (retimed.a1_k2_reg == previous.a1_k2_reg) &&
      (retimed.a2_k2_reg == previous.a2_k2_reg);
  wire low_third_equal = (retimed.a1_k3_reg == previous.a1_k3_reg) &&
      (retimed.a2_k3_reg == previous.a2_k3_reg);
  wire coefficients_equal = (retimed.a1_k4_reg == previous.a1_k4_reg) &&
      (retimed.a2_k4_reg == previous.a2_k4_reg) && (retimed.a3_k1_reg == previous.a3_reg) &&
      (retimed.a4_k1_reg == previous.a4_reg) && (retimed.a5_k1_reg == previous.a5_reg);
  wire scaled_equal = (retimed.c1_reg == previous.c1_reg) && (retimed.c2_reg == previous.c2_reg) &&
      (retimed.c3_reg == previous.c3_reg) && (retimed.c4_reg == previous.c4_reg) &&
      (retimed.c5_reg == previous.c5_reg);

  always_comb begin
    steps_in_range : assert (steps <= LATENCY);

    if (steps >= 1) begin
      `PROPERTY(1, anchors_match, anchors_equal)
    end

    if (steps >= 2) begin
      `SUM_PROPERTY(2, 3, a3_saved, saved_value(retimed.a3_saved_reg) == a3_first)
      `SUM_PROPERTY(2, 4, a4_saved, saved_value(retimed.a4_saved_reg) == a4_first)
      `SUM_PROPERTY(2, 5, a5_saved, saved_value(retimed.a5_saved_reg) == a5_first)
      `PROPERTY(2, low_first_match, low_first_equal)
    end

    if (steps >= 3) begin
      `PROPERTY(3, a3_split, split_value(retimed.a3_split_reg) == a3_second)
      `PROPERTY(3, a4_split, split_value(retimed.a4_split_reg) == a4_second)
      `PROPERTY(3, a5_split, split_value(retimed.a5_split_reg) == a5_second)
      `PROPERTY(3, low_second_match, low_second_equal)
    end

    if (steps >= 4) begin
      `PROPERTY(4, a3_sum, retimed.a3_reg == previous.p3_reg + previous.q3_reg)
      `PROPERTY(4, a4_sum, retimed.a4_reg == previous.p4_reg + previous.q4_reg)
      `PROPERTY(4, a5_sum, retimed.a5_reg == previous.p5_reg + previous.q5_reg)
      `PROPERTY(4, low_third_match, low_third_equal)
    end

    if (steps >= 5) begin
      `PROPERTY(5, coefficients_match, coefficients_equal)
    end

    if (steps >= 6) begin
      `PROPERTY(6, scaled_match, scaled_equal)
    end

    if (steps >= 7) begin
      `SUM_PROPERTY(7, 1, x1_saved, saved_value(retimed.x1_saved_reg) == x1_first)
      `SUM_PROPERTY(7, 2, x2_saved, saved_value(retimed.x2_saved_reg) == x2_first)
      `SUM_PROPERTY(7, 3, x3_saved, saved_value(retimed.x3_saved_reg) == x3_first)
      `SUM_PROPERTY(7, 4, x4_saved, saved_value(retimed.x4_saved_reg) == x4_first)
      `SUM_PROPERTY(7, 5, x5_saved, saved_value(retimed.x5_saved_reg) == x5_first)
    end

    if (steps >= 8) begin
      `PROPERTY(8, x1_split, split_value(retimed.x1_split_reg) == previous.x1_k7_reg)
      `PROPERTY(8, x2_split, split_value(retimed.x2_split_reg) == previous.u2_reg << 1)
      `PROPERTY(8, x3_split, split_value(retimed.x3_split_reg) == times_six(previous.u3_reg))
      `PROPERTY(8, x4_split, split_value(retimed.x4_split_reg) == previous.x4_k7_reg)
      `PROPERTY(8, x5_split, split_value(retimed.x5_split_reg) == previous.x5_k7_reg)
    end

    if (steps >= LATENCY) begin
      `PROPERTY(9, valid_match, retimed_valid == previous_valid)
      `PROPERTY(9, info_match, retimed_info == previous_info)
      `PROPERTY(9, d0_match, retimed_diffs[273:220] == previous_diffs[273:220])
      `PROPERTY(9, x1_match, retimed_diffs[219:176] == previous_diffs[219:176])
      `PROPERTY(9, x2_match, retimed_diffs[175:132] == previous_diffs[175:132])
      `PROPERTY(9, x3_match, retimed_diffs[131:88] == previous_diffs[131:88])
      `PROPERTY(9, x4_match, retimed_diffs[87:44] == previous_diffs[87:44])
      `PROPERTY(9, x5_match, retimed_diffs[43:0] == previous_diffs[43:0])
    end
  end

  // Side data, one register each per stage in both
  for (genvar stage = 0; stage < LATENCY; stage++) begin : side
    wire side_equal = (retimed.valid_reg[stage] == previous.valid_reg[stage]) &&
        (retimed.info_reg[stage] == previous.info_reg[stage]) &&
        (retimed.d0_reg[stage] == previous.d0_reg[stage]);

    always_comb begin
      if (steps > stage) begin
        `PROPERTY(stage + 1, side_match, side_equal)
      end
    end
  end

  for (genvar stage = 0; stage < 5; stage++) begin : shift
    always_comb begin
      if (steps > stage) begin
        `PROPERTY(stage + 1, shift_match, retimed.shift_reg[stage] == previous.shift_reg[stage])
      end
    end
  end

endmodule
