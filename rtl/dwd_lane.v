// One beam lane: tap select, 16-phase polyphase FIR and apodization multiply.
// The lane picks taps o to o+7 of its channel window and the coefficient row of
// its phase, sums the eight products in carry-save form and scales the rounded
// FIR output by the weight. A lane with a zero or overflowing pair holds its
// pipeline registers and forces its product to zero.

`include "dwd_defs.vh"

module dwd_lane (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 in_valid,
    input  wire [        `DWD_WINDOW_SAMPLES*`DWD_SAMPLE_W-1:0] in_window,
    input  wire [                      `DWD_WINDOW_SAMPLES-1:0] in_late,
    input  wire [                                          4:0] in_offset,
    input  wire                                                 in_over,
    input  wire [                                          3:0] in_phase,
    input  wire [                            `DWD_WEIGHT_W-1:0] in_weight,
    input  wire                                                 in_zero,
    input  wire [`DWD_FIR_PHASES*`DWD_FIR_TAPS*`DWD_COEF_W-1:0] coef_rows,
    output wire                                                 range_hit,
    output wire [                           `DWD_PRODUCT_W-1:0] out_product
);

  localparam integer TAPS = `DWD_FIR_TAPS;
  localparam integer SAMPLE_W = `DWD_SAMPLE_W;
  localparam integer COEF_W = `DWD_COEF_W;
  localparam integer TAP_PRODUCT_W = SAMPLE_W + COEF_W;
  localparam integer FIR_SUM_W = TAP_PRODUCT_W + 3;
  localparam integer FIR_W = `DWD_FIR_OUT_W;
  localparam integer WEIGHT_W = `DWD_WEIGHT_W;
  localparam integer SCALED_W = FIR_W + WEIGHT_W;
  localparam integer PRODUCT_W = `DWD_PRODUCT_W;
  localparam integer FIR_SHIFT = 13;
  localparam integer ROUNDED_W = FIR_SUM_W - FIR_SHIFT;
  localparam [4:0] MAX_OFFSET = `DWD_MAX_TAP_OFFSET;

  // Live bit per stage, a gated lane carries zero
  reg                           live_select_reg;
  reg                           live_multiply_reg;
  reg                           live_tree_reg;
  reg                           live_fir_reg;
  reg                           live_scale_reg;
  reg                           live_product_reg;
  reg                           range_reg;

  reg  [     TAPS*SAMPLE_W-1:0] tap_reg;
  reg  [       TAPS*COEF_W-1:0] coef_reg;
  reg  [          WEIGHT_W-1:0] weight_select_reg;
  reg  [TAPS*TAP_PRODUCT_W-1:0] tap_product_reg;
  reg  [          WEIGHT_W-1:0] weight_multiply_reg;
  reg  [         FIR_SUM_W-1:0] tree_sum_reg;
  reg  [         FIR_SUM_W-1:0] tree_carry_reg;
  reg  [          WEIGHT_W-1:0] weight_tree_reg;
  reg  [             FIR_W-1:0] fir_reg;
  reg  [          WEIGHT_W-1:0] weight_fir_reg;
  reg  [         SCALED_W-1:15] scaled_reg;
  reg  [         PRODUCT_W-1:0] product_reg;

  wire                          contributing;
  wire [                   4:0] tap_base;
  wire [     TAPS*SAMPLE_W-1:0] tap_select;
  wire [       TAPS*COEF_W-1:0] coef_select;
  wire [              TAPS-1:0] tap_late;
  wire [                   4:0] tap_index           [0:TAPS-1];
  wire [         FIR_SUM_W-1:0] wide_product        [0:TAPS-1];
  wire [         FIR_SUM_W-1:0] low_sum;
  wire [         FIR_SUM_W-1:0] low_carry;
  wire [         FIR_SUM_W-1:0] high_sum;
  wire [         FIR_SUM_W-1:0] high_carry;
  wire [         FIR_SUM_W-1:0] tree_sum;
  wire [         FIR_SUM_W-1:0] tree_carry;
  // The low bits fall away in the rounding shift
  // verilator lint_off UNUSEDSIGNAL
  wire [         FIR_SUM_W-1:0] fir_total;
  // verilator lint_on UNUSEDSIGNAL
  wire [         ROUNDED_W-1:0] fir_rounded;
  wire                          fir_high;
  wire                          fir_low;
  wire [             FIR_W-1:0] fir_saturated;
  // The bits below the rounding bit are not needed
  // verilator lint_off UNUSEDSIGNAL
  wire [          SCALED_W-1:0] scaled;
  // verilator lint_on UNUSEDSIGNAL
  wire [         PRODUCT_W-1:0] scaled_rounded;

  assign contributing = in_valid && !in_zero && !in_over && (in_weight != {WEIGHT_W{1'b0}});

  // An offset above 24 only comes with in_over, which gates the lane. We clamp
  // it so that every tap index stays inside the window.
  assign tap_base = (in_offset > MAX_OFFSET) ? MAX_OFFSET : in_offset;

  // Tap and coefficient select
  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      assign tap_index[tap] = tap_base + tap[4:0];
      assign tap_select[SAMPLE_W*tap+:SAMPLE_W] = in_window[SAMPLE_W*tap_index[tap]+:SAMPLE_W];
      assign coef_select[COEF_W*tap+:COEF_W] = coef_rows[COEF_W*(TAPS*in_phase+tap)+:COEF_W];
      assign tap_late[tap] = in_late[tap_index[tap]];
      assign wide_product[tap] = {
        {(FIR_SUM_W - TAP_PRODUCT_W) {tap_product_reg[TAP_PRODUCT_W*tap+TAP_PRODUCT_W-1]}},
        tap_product_reg[TAP_PRODUCT_W*tap+:TAP_PRODUCT_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (contributing) begin
      tap_reg           <= tap_select;
      coef_reg          <= coef_select;
      weight_select_reg <= in_weight;
    end
  end

  // Tap products
  integer k;
  always @(posedge clk) begin
    if (live_select_reg) begin
      for (k = 0; k < TAPS; k = k + 1) begin
        tap_product_reg[TAP_PRODUCT_W*k+:TAP_PRODUCT_W] <= $signed(tap_reg[SAMPLE_W*k+:SAMPLE_W]) *
            $signed(coef_reg[COEF_W*k+:COEF_W]);
      end
      weight_multiply_reg <= weight_select_reg;
    end
  end

  // Carry-save sum of the eight products
  dwd_compressor_4to2 #(
      .WIDTH(FIR_SUM_W)
  ) u_low (
      .in_a     (wide_product[0]),
      .in_b     (wide_product[1]),
      .in_c     (wide_product[2]),
      .in_d     (wide_product[3]),
      .out_sum  (low_sum),
      .out_carry(low_carry)
  );

  dwd_compressor_4to2 #(
      .WIDTH(FIR_SUM_W)
  ) u_high (
      .in_a     (wide_product[4]),
      .in_b     (wide_product[5]),
      .in_c     (wide_product[6]),
      .in_d     (wide_product[7]),
      .out_sum  (high_sum),
      .out_carry(high_carry)
  );

  dwd_compressor_4to2 #(
      .WIDTH(FIR_SUM_W)
  ) u_top (
      .in_a     (low_sum),
      .in_b     (low_carry),
      .in_c     (high_sum),
      .in_d     (high_carry),
      .out_sum  (tree_sum),
      .out_carry(tree_carry)
  );

  always @(posedge clk) begin
    if (live_multiply_reg) begin
      tree_sum_reg    <= tree_sum;
      tree_carry_reg  <= tree_carry;
      weight_tree_reg <= weight_multiply_reg;
    end
  end

  // Round and saturate the FIR output
  assign fir_total = tree_sum_reg + tree_carry_reg +
      {{(FIR_SUM_W - FIR_SHIFT) {1'b0}}, 1'b1, {(FIR_SHIFT - 1) {1'b0}}};
  assign fir_rounded = fir_total[FIR_SUM_W-1:FIR_SHIFT];
  assign fir_high = !fir_rounded[ROUNDED_W-1] && (fir_rounded[ROUNDED_W-2:FIR_W-1] != 0);
  assign fir_low = fir_rounded[ROUNDED_W-1] && !(&fir_rounded[ROUNDED_W-2:FIR_W-1]);
  assign fir_saturated = fir_high ? {1'b0, {(FIR_W - 1) {1'b1}}} :
      fir_low ? {1'b1, {(FIR_W - 1) {1'b0}}} : fir_rounded[FIR_W-1:0];

  always @(posedge clk) begin
    if (live_tree_reg) begin
      fir_reg        <= fir_saturated;
      weight_fir_reg <= weight_tree_reg;
    end
  end

  // Apodization
  assign scaled = $signed(fir_reg) * $signed({1'b0, weight_fir_reg});

  always @(posedge clk) begin
    if (live_fir_reg) begin
      scaled_reg <= scaled[SCALED_W-1:15];
    end
  end

  assign scaled_rounded = scaled_reg[SCALED_W-1:16] + {{(PRODUCT_W - 1) {1'b0}}, scaled_reg[15]};

  always @(posedge clk) begin
    if (live_scale_reg) begin
      product_reg <= scaled_rounded;
    end
  end

  // Stage valid bits
  always @(posedge clk) begin
    if (!rst_n) begin
      live_select_reg   <= 1'b0;
      live_multiply_reg <= 1'b0;
      live_tree_reg     <= 1'b0;
      live_fir_reg      <= 1'b0;
      live_scale_reg    <= 1'b0;
      live_product_reg  <= 1'b0;
      range_reg         <= 1'b0;
    end else begin
      live_select_reg   <= contributing;
      live_multiply_reg <= live_select_reg;
      live_tree_reg     <= live_multiply_reg;
      live_fir_reg      <= live_tree_reg;
      live_scale_reg    <= live_fir_reg;
      live_product_reg  <= live_scale_reg;
      range_reg         <= contributing && (tap_late != {TAPS{1'b0}});
    end
  end

  assign range_hit   = range_reg;
  assign out_product = live_product_reg ? product_reg : {PRODUCT_W{1'b0}};

endmodule
