// One step of a span's forward differences, and the delay of the output it
// starts from rounded half up to 1/16 (22 bits, before the clamp)
module dwd_span_step #(
    parameter integer D0_W = 54,
    parameter integer DN_W = 44
) (
    input  wire [D0_W+5*DN_W-1:0] diffs,
    output wire [D0_W+5*DN_W-1:0] stepped,
    output wire [           21:0] whole
);

  localparam integer DIFF_W = D0_W + 5 * DN_W;

  wire [D0_W-1:0] d0 = diffs[DIFF_W-1-:D0_W];
  wire [DN_W-1:0] d1 = diffs[5*DN_W-1-:DN_W];
  wire [DN_W-1:0] d2 = diffs[4*DN_W-1-:DN_W];
  wire [DN_W-1:0] d3 = diffs[3*DN_W-1-:DN_W];
  wire [DN_W-1:0] d4 = diffs[2*DN_W-1-:DN_W];
  wire [DN_W-1:0] d5 = diffs[DN_W-1:0];
  wire [D0_W-1:0] s0;
  wire [DN_W-1:0] s1;
  wire [DN_W-1:0] s2;
  wire [DN_W-1:0] s3;
  wire [DN_W-1:0] s4;
  wire [D0_W-1:0] biased;

  // Split adders, because the steppers' recurrence leaves them one cycle
  dwd_add_select #(
      .W(D0_W)
  ) u_add0 (
      .a  (d0),
      .b  ({{(D0_W - DN_W) {d1[DN_W-1]}}, d1}),
      .sum(s0)
  );

  dwd_add_select #(
      .W(DN_W)
  ) u_add1 (
      .a  (d1),
      .b  (d2),
      .sum(s1)
  );

  dwd_add_select #(
      .W(DN_W)
  ) u_add2 (
      .a  (d2),
      .b  (d3),
      .sum(s2)
  );

  dwd_add_select #(
      .W(DN_W)
  ) u_add3 (
      .a  (d3),
      .b  (d4),
      .sum(s3)
  );

  dwd_add_select #(
      .W(DN_W)
  ) u_add4 (
      .a  (d4),
      .b  (d5),
      .sum(s4)
  );

  dwd_add_select #(
      .W(D0_W)
  ) u_bias (
      .a  (d0),
      .b  ({{(D0_W - 32) {1'b0}}, 32'h8000_0000}),
      .sum(biased)
  );

  assign stepped = {s0, s1, s2, s3, s4, d5};
  assign whole   = biased[D0_W-1:32];

endmodule
