// Transmit weight of the beam outputs on their way from the tile accumulator
// to the IQ demodulator. Events with transmit model 3 leave as
// (s * weight + 2^15) >>> 16, and all others pass with their sum unchanged
// through the same two stages, so the order and rate of the stream stay as
// they were. A skid register at the input keeps the accumulator's ready off
// the IQ demodulator's.

`include "dwd_defs.vh"

module dwd_drain_weight #(
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                  drop_valid,
    input wire [`DWD_TAG_W-1:0] drop_tag,

    // From the tile accumulator
    input  wire                           s_sm_valid,
    output wire                           s_sm_ready,
    input  wire [         `DWD_TAG_W-1:0] s_sm_tag,
    input  wire [ `DWD_BEAM_W(UNITS)-1:0] s_sm_beam,
    input  wire [`DWD_OUTPUT_INDEX_W-1:0] s_sm_sample,
    input  wire                           s_sm_line_last,
    input  wire [         `DWD_SUM_W-1:0] s_sm_data,
    input  wire [      `DWD_WEIGHT_W-1:0] s_sm_tx_weight,
    input  wire                           s_sm_virtual,

    // To the IQ demodulator
    output wire                           m_sm_valid,
    input  wire                           m_sm_ready,
    output wire [         `DWD_TAG_W-1:0] m_sm_tag,
    output wire [ `DWD_BEAM_W(UNITS)-1:0] m_sm_beam,
    output wire [`DWD_OUTPUT_INDEX_W-1:0] m_sm_sample,
    output wire                           m_sm_line_last,
    output wire [         `DWD_SUM_W-1:0] m_sm_data
);

  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);
  localparam integer SAMPLE_W = `DWD_OUTPUT_INDEX_W;
  localparam integer SUM_W = `DWD_SUM_W;
  localparam integer WEIGHT_W = `DWD_WEIGHT_W;

  // Input entry fields
  localparam integer E_WEIGHT = 0;
  localparam integer E_SUM = E_WEIGHT + WEIGHT_W;
  localparam integer E_VIRTUAL = E_SUM + SUM_W;
  localparam integer E_LINE_LAST = E_VIRTUAL + 1;
  localparam integer E_SAMPLE = E_LINE_LAST + 1;
  localparam integer E_BEAM = E_SAMPLE + SAMPLE_W;
  localparam integer E_TAG = E_BEAM + BEAM_W;
  localparam integer ENTRY_W = E_TAG + TAG_W;

  // The sum is split into a signed upper and an unsigned lower half, so that
  // each partial product is about the size of a 16 x 16 multiply
  localparam integer LOW_W = SUM_W / 2;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer PART_W = HIGH_W + WEIGHT_W;
  localparam integer FULL_W = SUM_W + WEIGHT_W + 1;
  localparam [FULL_W-1:0] ROUND = {{(FULL_W - WEIGHT_W) {1'b0}}, 1'b1, {(WEIGHT_W - 1) {1'b0}}};

  // Skid register
  reg                        skid_valid_reg;
  reg         [ ENTRY_W-1:0] skid_entry_reg;

  // Product stage
  reg                        product_valid_reg;
  reg         [   TAG_W-1:0] product_tag_reg;
  reg         [  BEAM_W-1:0] product_beam_reg;
  reg         [SAMPLE_W-1:0] product_sample_reg;
  reg                        product_line_last_reg;
  reg                        product_virtual_reg;
  reg         [   SUM_W-1:0] product_sum_reg;
  reg         [  PART_W-1:0] product_high_reg;
  reg         [  PART_W-1:0] product_low_reg;

  // Output stage
  reg                        out_valid_reg;
  reg         [   TAG_W-1:0] out_tag_reg;
  reg         [  BEAM_W-1:0] out_beam_reg;
  reg         [SAMPLE_W-1:0] out_sample_reg;
  reg                        out_line_last_reg;
  reg         [   SUM_W-1:0] out_data_reg;

  wire        [ ENTRY_W-1:0] in_entry;
  wire                       in_live;
  wire                       skid_live;
  wire        [ ENTRY_W-1:0] source;
  wire                       source_live;
  wire        [   TAG_W-1:0] source_tag;
  wire        [   SUM_W-1:0] source_sum;
  wire        [WEIGHT_W-1:0] source_weight;
  wire                       product_killed;
  wire                       out_killed;
  wire                       out_take;
  wire                       product_take;
  wire signed [  PART_W-1:0] sum_high;
  wire        [   LOW_W-1:0] sum_low;
  wire signed [  PART_W-1:0] weight;
  wire signed [  PART_W-1:0] high_next;
  wire        [  PART_W-1:0] low_next;
  // The top bit is sign only and the bits below the rounding point fall away
  // verilator lint_off UNUSEDSIGNAL
  wire        [  FULL_W-1:0] full;
  // verilator lint_on UNUSEDSIGNAL
  wire        [   SUM_W-1:0] weighted;

  assign in_entry = {
    s_sm_tag, s_sm_beam, s_sm_sample, s_sm_line_last, s_sm_virtual, s_sm_data, s_sm_tx_weight
  };
  assign in_live = s_sm_valid && !skid_valid_reg && !(drop_valid && (drop_tag == s_sm_tag));
  assign skid_live = skid_valid_reg && !(drop_valid && (drop_tag == skid_entry_reg[E_TAG+:TAG_W]));
  assign product_killed = drop_valid && (drop_tag == product_tag_reg);
  assign out_killed = drop_valid && (drop_tag == out_tag_reg);
  assign out_take = !out_valid_reg || m_sm_ready;
  assign product_take = !product_valid_reg || out_take;

  // A beat waiting in the skid register goes first, and no new beat is taken
  // while it waits
  assign source = skid_valid_reg ? skid_entry_reg : in_entry;
  assign source_live = skid_valid_reg ? skid_live : in_live;
  assign source_tag = source[E_TAG+:TAG_W];
  assign source_sum = source[E_SUM+:SUM_W];
  assign source_weight = source[E_WEIGHT+:WEIGHT_W];

  always @(posedge clk) begin
    if (!skid_valid_reg) begin
      skid_entry_reg <= in_entry;
    end
  end

  // Stage 1: partial products of both halves
  assign sum_high = {{(PART_W - HIGH_W) {source_sum[SUM_W-1]}}, source_sum[SUM_W-1:LOW_W]};
  assign sum_low = source_sum[LOW_W-1:0];
  assign weight = {{(PART_W - WEIGHT_W) {1'b0}}, source_weight};
  assign high_next = sum_high * weight;
  assign low_next = {{(PART_W - LOW_W) {1'b0}}, sum_low} * weight;

  always @(posedge clk) begin
    if (product_take) begin
      product_tag_reg       <= source_tag;
      product_beam_reg      <= source[E_BEAM+:BEAM_W];
      product_sample_reg    <= source[E_SAMPLE+:SAMPLE_W];
      product_line_last_reg <= source[E_LINE_LAST];
      product_virtual_reg   <= source[E_VIRTUAL];
      product_sum_reg       <= source_sum;
      product_high_reg      <= high_next;
      product_low_reg       <= low_next;
    end
  end

  // Stage 2: the halves added with the rounding constant. The result always
  // fits 28 bits because the weight is below one.
  assign full = {{(FULL_W - PART_W - LOW_W) {product_high_reg[PART_W-1]}}, product_high_reg,
                 {LOW_W{1'b0}}} + {{(FULL_W - PART_W) {1'b0}}, product_low_reg} + ROUND;
  assign weighted = full[WEIGHT_W+:SUM_W];

  always @(posedge clk) begin
    if (out_take) begin
      out_tag_reg       <= product_tag_reg;
      out_beam_reg      <= product_beam_reg;
      out_sample_reg    <= product_sample_reg;
      out_line_last_reg <= product_line_last_reg;
      out_data_reg      <= product_virtual_reg ? weighted : product_sum_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_reg    <= 1'b0;
      product_valid_reg <= 1'b0;
      out_valid_reg     <= 1'b0;
    end else begin
      skid_valid_reg <= !product_take && source_live;

      if (product_take) begin
        product_valid_reg <= source_live;
      end else if (product_killed) begin
        product_valid_reg <= 1'b0;
      end

      if (out_take) begin
        out_valid_reg <= product_valid_reg && !product_killed;
      end else if (out_killed) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  assign s_sm_ready     = !skid_valid_reg;
  assign m_sm_valid     = out_valid_reg;
  assign m_sm_tag       = out_tag_reg;
  assign m_sm_beam      = out_beam_reg;
  assign m_sm_sample    = out_sample_reg;
  assign m_sm_line_last = out_line_last_reg;
  assign m_sm_data      = out_data_reg;

endmodule
