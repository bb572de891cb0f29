// Pipelined restoring division min(floor(N / D), 2^Q_W - 1), 0 when D is 0.
// One quotient bit per stage after a saturation check, latency Q_W + 2.
module dwd_focus_divider #(
    parameter integer N_W = 61,
    parameter integer D_W = 34,
    parameter integer Q_W = 25
) (
    input  wire           clk,
    input  wire [N_W-1:0] numerator,
    input  wire [D_W-1:0] divisor,
    output wire [Q_W-1:0] quotient
);

  localparam integer HIGH_W = N_W - Q_W;
  localparam integer CMP_W = (HIGH_W > D_W) ? HIGH_W : D_W;

  reg     [  N_W-1:0] numerator_reg;
  reg     [  D_W-1:0] divisor_in_reg;
  reg     [  D_W-1:0] divisor_reg                                                       [  0:Q_W];
  reg     [  Q_W-1:0] low_reg                                                           [  0:Q_W];
  reg     [  D_W-1:0] remainder_reg                                                     [  0:Q_W];
  reg     [  Q_W-1:0] quotient_reg                                                      [  0:Q_W];
  reg     [    Q_W:0] saturate_reg;
  reg     [    Q_W:0] zero_reg;

  reg     [    D_W:0] shifted                                                           [0:Q_W-1];
  reg     [    D_W:0] difference                                                        [0:Q_W-1];
  reg     [  Q_W-1:0] taken;

  wire    [CMP_W-1:0] high_wide = {{(CMP_W - HIGH_W) {1'b0}}, numerator_reg[N_W-1:Q_W]};
  wire    [CMP_W-1:0] divisor_wide = {{(CMP_W - D_W) {1'b0}}, divisor_in_reg};

  integer             k;

  always @* begin
    for (k = 0; k < Q_W; k = k + 1) begin
      shifted[k] = {remainder_reg[k], low_reg[k][Q_W-1-k]};
      difference[k] = shifted[k] - {1'b0, divisor_reg[k]};
      taken[k] = !difference[k][D_W];
    end
  end

  // Saturation check, then the quotient bits from the top
  always @(posedge clk) begin
    numerator_reg    <= numerator;
    divisor_in_reg   <= divisor;
    divisor_reg[0]   <= divisor_in_reg;
    low_reg[0]       <= numerator_reg[Q_W-1:0];
    remainder_reg[0] <= high_wide[D_W-1:0];
    quotient_reg[0]  <= {Q_W{1'b0}};
    saturate_reg[0]  <= (high_wide >= divisor_wide);
    zero_reg[0]      <= (divisor_in_reg == {D_W{1'b0}});
    for (k = 0; k < Q_W; k = k + 1) begin
      divisor_reg[k+1]   <= divisor_reg[k];
      low_reg[k+1]       <= low_reg[k];
      remainder_reg[k+1] <= taken[k] ? difference[k][D_W-1:0] : shifted[k][D_W-1:0];
      quotient_reg[k+1]  <= {quotient_reg[k][Q_W-2:0], taken[k]};
      saturate_reg[k+1]  <= saturate_reg[k];
      zero_reg[k+1]      <= zero_reg[k];
    end
  end

  assign quotient = zero_reg[Q_W] ? {Q_W{1'b0}} :
      saturate_reg[Q_W] ? {Q_W{1'b1}} : quotient_reg[Q_W];

endmodule
