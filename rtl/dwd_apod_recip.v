// Reciprocal floor((2^35 - 1) / divisor) of a normalized 18-bit divisor by
// restoring division, two quotient bits per stage, with a payload alongside.

module dwd_apod_recip #(
    parameter integer PAYLOAD_W = 8
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_valid,
    input  wire [         17:0] in_divisor,
    input  wire [PAYLOAD_W-1:0] in_payload,
    output wire                 out_valid,
    output wire [         17:0] out_quotient,
    output wire [PAYLOAD_W-1:0] out_payload
);

  localparam integer STAGES = 9;

  reg [          STAGES-1:0] valid_reg;
  reg [       STAGES*18-1:0] divisor_reg;
  reg [       STAGES*18-1:0] remainder_reg;
  reg [       STAGES*18-1:0] quotient_reg;
  reg [STAGES*PAYLOAD_W-1:0] payload_reg;

  // Two restoring steps per stage. The dividend has all ones below bit 35, so
  // a one is shifted into the remainder at every step.
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire [17:0] remainder_in = (stage == 0) ? 18'h1FFFF : remainder_reg[(stage-1)*18+:18];
      wire [17:0] divisor_in = (stage == 0) ? in_divisor : divisor_reg[(stage-1)*18+:18];
      wire [17:0] quotient_in = (stage == 0) ? 18'd0 : quotient_reg[(stage-1)*18+:18];
      wire [PAYLOAD_W-1:0] payload_in = (stage == 0) ? in_payload : payload_reg[(stage-1)*PAYLOAD_W+:PAYLOAD_W];
      wire [18:0] first_trial = {remainder_in, 1'b1};
      wire first_bit = first_trial >= {1'b0, divisor_in};
      wire [18:0] first_rest = first_bit ? (first_trial - {1'b0, divisor_in}) : first_trial;
      wire [18:0] second_trial = {first_rest[17:0], 1'b1};
      wire second_bit = second_trial >= {1'b0, divisor_in};
      wire [18:0] second_rest = second_bit ? (second_trial - {1'b0, divisor_in}) : second_trial;

      always @(posedge clk) begin
        remainder_reg[stage*18+:18] <= second_rest[17:0];
        divisor_reg[stage*18+:18] <= divisor_in;
        quotient_reg[stage*18+:18] <= {quotient_in[15:0], first_bit, second_bit};
        payload_reg[stage*PAYLOAD_W+:PAYLOAD_W] <= payload_in;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_reg[STAGES-1];
  assign out_quotient = quotient_reg[(STAGES-1)*18+:18];
  assign out_payload = payload_reg[(STAGES-1)*PAYLOAD_W+:PAYLOAD_W];

endmodule
