// Bit length of an unsigned value, 0 for 0

module dwd_apod_bit_length #(
    parameter integer WIDTH = 33
) (
    input  wire [WIDTH-1:0] value,
    output reg  [      5:0] length
);

  integer position;

  always @* begin
    length = 6'd0;
    for (position = 0; position < WIDTH; position = position + 1) begin
      if (value[position]) begin
        length = position[5:0] + 6'd1;
      end
    end
  end

endmodule
