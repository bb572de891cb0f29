// Two's complement saturation to OUT_W bits
module dwd_iq_saturate #(
    parameter integer IN_W  = 42,
    parameter integer OUT_W = 24
) (
    input  wire [ IN_W-1:0] in_value,
    output wire [OUT_W-1:0] out_value
);

  wire high;
  wire low;

  assign high = !in_value[IN_W-1] && (in_value[IN_W-2:OUT_W-1] != {(IN_W - OUT_W) {1'b0}});
  assign low = in_value[IN_W-1] && (in_value[IN_W-2:OUT_W-1] != {(IN_W - OUT_W) {1'b1}});
  assign out_value = high ? {1'b0, {(OUT_W - 1) {1'b1}}} :
      low ? {1'b1, {(OUT_W - 1) {1'b0}}} : in_value[OUT_W-1:0];

endmodule
