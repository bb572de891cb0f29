// Pipelined division min(floor(N / D), 2^Q_W - 1), 0 when D is 0. The
// divisor is normalized first, then a radix-2 SRT recurrence with digits
// -1, 0 and +1 keeps the partial remainder in carry-save form, so a step is a
// 4-bit estimate and one row of full adders. STEPS steps share each pipeline
// stage, and the sign of the final remainder picks the quotient or one less.
module dwd_focus_divider #(
    parameter integer N_W   = 61,
    parameter integer D_W   = 34,
    parameter integer Q_W   = 25,
    parameter integer STEPS = 2
) (
    input  wire           clk,
    input  wire [N_W-1:0] numerator,
    input  wire [D_W-1:0] divisor,
    output wire [Q_W-1:0] quotient
);

  localparam integer HIGH_W = N_W - Q_W;
  localparam integer CMP_W = (HIGH_W > D_W) ? HIGH_W : D_W;
  localparam integer SHIFT_W = $clog2(D_W);
  localparam integer WIDE_W = Q_W + D_W;
  localparam integer TOP_INDEX = D_W - 1;
  localparam [SHIFT_W-1:0] TOP_BIT = TOP_INDEX[SHIFT_W-1:0];
  localparam integer RES_W = D_W + 3;
  localparam integer STAGES = (Q_W + STEPS - 1) / STEPS;

  // Input and normalization
  reg     [    N_W-1:0] numerator_reg;
  reg     [    D_W-1:0] divisor_reg;
  reg     [ WIDE_W-1:0] numerator_norm_reg;
  reg     [    D_W-1:0] divisor_norm_in_reg;
  reg     [SHIFT_W-1:0] shift_reg;
  reg                   saturate_norm_reg;
  reg                   zero_norm_reg;

  wire    [  CMP_W-1:0] high_wide = {{(CMP_W - HIGH_W) {1'b0}}, numerator_reg[N_W-1:Q_W]};
  wire    [  CMP_W-1:0] divisor_wide = {{(CMP_W - D_W) {1'b0}}, divisor_reg};

  reg     [SHIFT_W-1:0] leading_zeros;
  integer               b;

  // Numerator bits that can reach the quotient. Higher bits only matter
  // when the quotient saturates, which the unshifted compare decides.
  function [WIDE_W-1:0] fit;
    input [N_W-1:0] value;
    integer k;
    begin
      for (k = 0; k < WIDE_W; k = k + 1) begin
        fit[k] = (k < N_W) ? value[k] : 1'b0;
      end
    end
  endfunction

  always @* begin
    leading_zeros = {SHIFT_W{1'b0}};
    for (b = 0; b < D_W; b = b + 1) begin
      if (divisor_reg[b]) begin
        leading_zeros = TOP_BIT - b[SHIFT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    numerator_reg       <= numerator;
    divisor_reg         <= divisor;
    numerator_norm_reg  <= fit(numerator_reg);
    divisor_norm_in_reg <= divisor_reg;
    shift_reg           <= leading_zeros;
    saturate_norm_reg   <= (high_wide >= divisor_wide);
    zero_norm_reg       <= (divisor_reg == {D_W{1'b0}});
  end

  // Recurrence registers, index 0 holds the normalized operands
  reg  [ RES_W-1:0] sum_reg                                          [0:STAGES];
  reg  [ RES_W-1:0] carry_reg                                        [0:STAGES];
  reg  [   Q_W-1:0] low_reg                                          [0:STAGES];
  reg  [   D_W-1:0] divisor_norm_reg                                 [0:STAGES];
  reg  [   Q_W-1:0] digits_reg                                       [0:STAGES];
  reg  [   Q_W-1:0] digits_less_reg                                  [0:STAGES];
  reg  [  STAGES:0] saturate_reg;
  reg  [  STAGES:0] zero_reg;

  wire [WIDE_W-1:0] numerator_long = numerator_norm_reg << shift_reg;

  always @(posedge clk) begin
    sum_reg[0]          <= {3'b000, numerator_long[Q_W+D_W-1:Q_W]};
    carry_reg[0]        <= {RES_W{1'b0}};
    low_reg[0]          <= numerator_long[Q_W-1:0];
    divisor_norm_reg[0] <= divisor_norm_in_reg << shift_reg;
    digits_reg[0]       <= {Q_W{1'b0}};
    digits_less_reg[0]  <= {Q_W{1'b1}};
    saturate_reg[0]     <= saturate_norm_reg;
    zero_reg[0]         <= zero_norm_reg;
  end

  // Steps. The estimate adds the top four bits of both words, in units of
  // half the normalized divisor's top bit: from 0 up the digit is +1, at -1
  // it is 0, below it is -1.
  reg     [RES_W-1:0] sum_next         [0:STAGES-1];
  reg     [RES_W-1:0] carry_next       [0:STAGES-1];
  reg     [  Q_W-1:0] low_next         [0:STAGES-1];
  reg     [  Q_W-1:0] digits_next      [0:STAGES-1];
  reg     [  Q_W-1:0] digits_less_next [0:STAGES-1];

  reg     [RES_W-1:0] sum_step;
  reg     [RES_W-1:0] carry_step;
  reg     [RES_W-1:0] sum_shifted;
  reg     [RES_W-1:0] carry_shifted;
  reg     [RES_W-1:0] addend;
  reg     [  Q_W-1:0] low_step;
  reg     [  Q_W-1:0] digits_step;
  reg     [  Q_W-1:0] digits_less_step;
  reg     [      3:0] estimate;
  reg                 plus;
  reg                 minus;
  integer             s;
  integer             t;

  always @* begin
    for (s = 0; s < STAGES; s = s + 1) begin
      sum_step         = sum_reg[s];
      carry_step       = carry_reg[s];
      low_step         = low_reg[s];
      digits_step      = digits_reg[s];
      digits_less_step = digits_less_reg[s];
      for (t = 0; t < STEPS; t = t + 1) begin
        if (s * STEPS + t < Q_W) begin
          sum_shifted = {sum_step[RES_W-2:0], low_step[Q_W-1]};
          carry_shifted = {carry_step[RES_W-2:0], 1'b0};
          low_step = {low_step[Q_W-2:0], 1'b0};
          estimate = sum_shifted[RES_W-1:RES_W-4] + carry_shifted[RES_W-1:RES_W-4];
          plus = !estimate[3];
          minus = estimate[3] && (estimate != 4'b1111);
          addend        = plus ? ~{3'b000, divisor_norm_reg[s]} :
              minus ? {3'b000, divisor_norm_reg[s]} : {RES_W{1'b0}};
          sum_step = sum_shifted ^ carry_shifted ^ addend;
          carry_step = {
            (sum_shifted[RES_W-2:0] & carry_shifted[RES_W-2:0]) |
                (sum_shifted[RES_W-2:0] & addend[RES_W-2:0]) |
                (carry_shifted[RES_W-2:0] & addend[RES_W-2:0]),
            plus
          };

          // Quotient and quotient less one, converted on the fly
          if (plus) begin
            digits_less_step = {digits_step[Q_W-2:0], 1'b0};
            digits_step      = {digits_step[Q_W-2:0], 1'b1};
          end else if (minus) begin
            digits_step      = {digits_less_step[Q_W-2:0], 1'b1};
            digits_less_step = {digits_less_step[Q_W-2:0], 1'b0};
          end else begin
            digits_step      = {digits_step[Q_W-2:0], 1'b0};
            digits_less_step = {digits_less_step[Q_W-2:0], 1'b1};
          end
        end
      end
      sum_next[s]         = sum_step;
      carry_next[s]       = carry_step;
      low_next[s]         = low_step;
      digits_next[s]      = digits_step;
      digits_less_next[s] = digits_less_step;
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < STAGES; s = s + 1) begin
      sum_reg[s+1]          <= sum_next[s];
      carry_reg[s+1]        <= carry_next[s];
      low_reg[s+1]          <= low_next[s];
      divisor_norm_reg[s+1] <= divisor_norm_reg[s];
      digits_reg[s+1]       <= digits_next[s];
      digits_less_reg[s+1]  <= digits_less_next[s];
      saturate_reg[s+1]     <= saturate_reg[s];
      zero_reg[s+1]         <= zero_reg[s];
    end
  end

  // Final remainder sign, then saturation
  wire [RES_W-1:0] remainder = sum_reg[STAGES] + carry_reg[STAGES];
  reg  [  Q_W-1:0] quotient_reg;

  always @(posedge clk) begin
    if (zero_reg[STAGES]) begin
      quotient_reg <= {Q_W{1'b0}};
    end else if (saturate_reg[STAGES]) begin
      quotient_reg <= {Q_W{1'b1}};
    end else if (remainder[RES_W-1]) begin
      quotient_reg <= digits_less_reg[STAGES];
    end else begin
      quotient_reg <= digits_reg[STAGES];
    end
  end

  assign quotient = quotient_reg;

endmodule
