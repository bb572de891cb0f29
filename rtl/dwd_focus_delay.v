// Shift-register delay line for pipeline side data
module dwd_focus_delay #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  reg [WIDTH-1:0] stage_reg[0:DEPTH-1];

  integer k;

  always @(posedge clk) begin
    stage_reg[0] <= in_data;
    for (k = 1; k < DEPTH; k = k + 1) begin
      stage_reg[k] <= stage_reg[k-1];
    end
  end

  assign out_data = stage_reg[DEPTH-1];

endmodule
