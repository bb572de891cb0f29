// One beam unit: L lanes on the pairs j*UNITS + UNIT, the lane sum and the tile
// accumulator. A control pipeline runs beside the lanes with the block context
// of every beat, so a drop can remove the beats of its tag at any stage and
// hand back the buffer claims they held. The transmit weight of each output
// follows its beat to the accumulator and is applied as the tile drains.

`include "dwd_defs.vh"

module dwd_beam_unit #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8,
    parameter integer UNIT  = 0
) (
    input wire clk,
    input wire rst_n,

    // Window bank beat
    input wire                                                 ln_valid,
    // The group and last_block fields are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input wire [                                         33:0] ln_context,
    // verilator lint_on UNUSEDSIGNAL
    input wire [                                          5:0] ln_index,
    input wire                                                 ln_last,
    input wire [  LANES*`DWD_WINDOW_SAMPLES*`DWD_SAMPLE_W-1:0] ln_window,
    input wire [                LANES*`DWD_WINDOW_SAMPLES-1:0] ln_late,
    // Only the pairs of this unit are used
    // verilator lint_off UNUSEDSIGNAL
    input wire [                            5*LANES*UNITS-1:0] ln_offset,
    input wire [                              LANES*UNITS-1:0] ln_over,
    input wire [                            4*LANES*UNITS-1:0] ln_phase,
    input wire [                `DWD_WEIGHT_W*LANES*UNITS-1:0] ln_weight,
    input wire [                              LANES*UNITS-1:0] ln_zero,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`DWD_FIR_PHASES*`DWD_FIR_TAPS*`DWD_COEF_W-1:0] coef_rows,
    input wire [                            `DWD_WEIGHT_W-1:0] tx_weight,

    input wire                  drop_valid,
    input wire [`DWD_TAG_W-1:0] drop_tag,

    output wire acc_free,

    // Last output index of each event
    input wire [`DWD_OUTPUT_INDEX_W*`DWD_EVENTS-1:0] count_by_tag,
    input wire [                    `DWD_EVENTS-1:0] virtual_by_tag,

    // Drain to the IQ demodulator
    output wire                           m_sm_valid,
    input  wire                           m_sm_ready,
    output wire [         `DWD_TAG_W-1:0] m_sm_tag,
    output wire [ `DWD_BEAM_W(UNITS)-1:0] m_sm_beam,
    output wire [`DWD_OUTPUT_INDEX_W-1:0] m_sm_sample,
    output wire                           m_sm_line_last,
    output wire [         `DWD_SUM_W-1:0] m_sm_data,

    // Event flags and spread overflow count
    output wire                       flag_valid,
    output wire [     `DWD_TAG_W-1:0] flag_tag,
    output wire [`DWD_ST_FLAGS_W-1:0] flag_bits,
    output wire [               15:0] spread_count
);

  `include "dwd_build.vh"

  // Block context fields
  localparam integer CTX_TAG = 0;
  localparam integer CTX_TILE = 2;
  localparam integer CTX_PASS = 10;
  localparam integer CTX_COUNT = 16;
  localparam integer CTX_FIRST_GROUP = 23;
  localparam integer CTX_LAST_GROUP = 24;
  localparam integer CTX_BEAM_MASK = 26;

  // Beats reach the accumulator after six lane stages and two sum stages
  localparam integer STAGES = 8;
  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer TILE_W = `DWD_TILE_INDEX_W;
  localparam integer WINDOW_W = `DWD_WINDOW_SAMPLES * `DWD_SAMPLE_W;
  localparam integer PRODUCT_W = `DWD_PRODUCT_W;
  localparam integer WEIGHT_W = `DWD_WEIGHT_W;
  localparam integer SAMPLE_W = `DWD_OUTPUT_INDEX_W;
  localparam integer SUM_W = `DWD_SUM_W;

  // Control word of one stage
  localparam integer C_VALID = 0;
  localparam integer C_CLAIM = 1;
  localparam integer C_TAG = 2;
  localparam integer C_TILE = C_TAG + TAG_W;
  localparam integer C_PASS = C_TILE + TILE_W;
  localparam integer C_COUNT = C_PASS + 2;
  localparam integer C_FIRST_GROUP = C_COUNT + 7;
  localparam integer C_LAST_GROUP = C_FIRST_GROUP + 1;
  localparam integer C_INDEX = C_LAST_GROUP + 1;
  localparam integer C_LAST = C_INDEX + 6;
  localparam integer CONTROL_W = C_LAST + 1;

  reg  [      CONTROL_W-1:0] control_reg    [1:STAGES];
  reg  [       WEIGHT_W-1:0] tx_weight_reg  [1:STAGES];
  reg  [           LANE_W:0] over_count_reg;

  wire [          TAG_W-1:0] ln_tag;
  wire                       unit_valid;
  wire                       claim;
  wire [      CONTROL_W-1:0] control_in;
  wire [          LANES-1:0] unit_over;
  wire [          LANES-1:0] range_hit;
  wire [LANES*PRODUCT_W-1:0] products;
  wire [     `DWD_SUM_W-1:0] group_sum;
  wire [           STAGES:1] stage_killed;
  wire [           STAGES:1] claim_killed;
  reg  [                3:0] claim_cancel;
  reg  [           LANE_W:0] over_count;
  wire [      CONTROL_W-1:0] last_control;
  wire                       range_any;
  wire [          TAG_W-1:0] drain_tag;
  reg  [          `DWD_HDR_W-1:0] drain_hdr;

  // Drain from the accumulator to the weight stages
  wire                       acc_valid;
  wire                       acc_ready;
  wire [          TAG_W-1:0] acc_tag;
  wire [         BEAM_W-1:0] acc_beam;
  wire [       SAMPLE_W-1:0] acc_sample;
  wire                       acc_line_last;
  wire [          SUM_W-1:0] acc_data;
  wire [       WEIGHT_W-1:0] acc_tx_weight;

  assign ln_tag = ln_context[CTX_TAG+:TAG_W];
  assign unit_valid = ln_valid && ln_context[CTX_BEAM_MASK+UNIT] &&
      !(drop_valid && (drop_tag == ln_tag));
  assign claim = unit_valid && ln_context[CTX_FIRST_GROUP] && (ln_index == 6'd0);

  assign control_in = {
    ln_last,
    ln_index,
    ln_context[CTX_LAST_GROUP],
    ln_context[CTX_FIRST_GROUP],
    ln_context[CTX_COUNT+:7],
    ln_context[CTX_PASS+:2],
    ln_context[CTX_TILE+:TILE_W],
    ln_tag,
    claim,
    unit_valid
  };

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign unit_over[lane] = ln_over[lane*UNITS+UNIT] && !ln_zero[lane*UNITS+UNIT];

      dwd_lane u_lane (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid   (unit_valid),
          .in_window  (ln_window[WINDOW_W*lane+:WINDOW_W]),
          .in_late    (ln_late[`DWD_WINDOW_SAMPLES*lane+:`DWD_WINDOW_SAMPLES]),
          .in_offset  (ln_offset[5*(lane*UNITS+UNIT)+:5]),
          .in_over    (ln_over[lane*UNITS+UNIT]),
          .in_phase   (ln_phase[4*(lane*UNITS+UNIT)+:4]),
          .in_weight  (ln_weight[WEIGHT_W*(lane*UNITS+UNIT)+:WEIGHT_W]),
          .in_zero    (ln_zero[lane*UNITS+UNIT]),
          .coef_rows  (coef_rows),
          .range_hit  (range_hit[lane]),
          .out_product(products[PRODUCT_W*lane+:PRODUCT_W])
      );
    end
  endgenerate

  dwd_lane_sum #(
      .LANES(LANES)
  ) u_lane_sum (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (control_reg[6][C_VALID]),
      .in_products(products),
      .out_sum    (group_sum)
  );

  // Control pipeline, cleared for a dropped tag
  genvar stage;
  generate
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
      assign stage_killed[stage] = drop_valid && (control_reg[stage][C_TAG+:TAG_W] == drop_tag);
      assign claim_killed[stage] = stage_killed[stage] && control_reg[stage][C_VALID] &&
          control_reg[stage][C_CLAIM];

      if (stage == 1) begin : g_first
        always @(posedge clk) begin
          if (!rst_n) begin
            control_reg[stage] <= {CONTROL_W{1'b0}};
          end else begin
            control_reg[stage] <= control_in;
          end
        end
      end else begin : g_next
        always @(posedge clk) begin
          if (!rst_n) begin
            control_reg[stage] <= {CONTROL_W{1'b0}};
          end else begin
            control_reg[stage] <= control_reg[stage-1];
            if (stage_killed[stage-1]) begin
              control_reg[stage][C_VALID] <= 1'b0;
            end
          end
        end
      end
    end
  endgenerate

  // Transmit weight beside the control word. It is data only and needs no
  // clear on a drop.
  always @(posedge clk) begin : weight_pipeline
    integer stage_index;

    tx_weight_reg[1] <= tx_weight;
    for (stage_index = 2; stage_index <= STAGES; stage_index = stage_index + 1) begin
      tx_weight_reg[stage_index] <= tx_weight_reg[stage_index-1];
    end
  end

  integer index;
  always @(*) begin
    claim_cancel = 4'd0;
    for (index = 1; index <= STAGES; index = index + 1) begin
      claim_cancel = claim_cancel + {3'd0, claim_killed[index]};
    end
    over_count = {(LANE_W + 1) {1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      over_count = over_count + {{LANE_W{1'b0}}, unit_over[index]};
    end
  end

  // Flags of the stage-1 beat
  always @(posedge clk) begin
    if (!rst_n) begin
      over_count_reg <= {(LANE_W + 1) {1'b0}};
    end else begin
      over_count_reg <= unit_valid ? over_count : {(LANE_W + 1) {1'b0}};
    end
  end

  assign range_any = (range_hit != {LANES{1'b0}});
  assign flag_valid = control_reg[1][C_VALID] && (range_any || (over_count_reg != 0));
  assign flag_tag = control_reg[1][C_TAG+:TAG_W];
  assign flag_bits  = ({{(`DWD_ST_FLAGS_W - 1) {1'b0}}, range_any} << `DWD_ST_RANGE) |
      ({{(`DWD_ST_FLAGS_W - 1) {1'b0}}, over_count_reg != 0} << `DWD_ST_SPREAD);
  assign spread_count = {{(15 - LANE_W) {1'b0}}, over_count_reg};

  // Accumulator. Its drain reads only the output count of its event.
  assign last_control = control_reg[STAGES];

  always @(*) begin
    drain_hdr = {`DWD_HDR_W{1'b0}};
    drain_hdr[32*`DWD_HDR_OUTPUT+:`DWD_OUTPUT_INDEX_W] =
        count_by_tag[`DWD_OUTPUT_INDEX_W*drain_tag+:`DWD_OUTPUT_INDEX_W];
  end

  dwd_tile_acc #(
      .UNITS(UNITS),
      .UNIT (UNIT)
  ) u_tile_acc (
      .clk           (clk),
      .rst_n         (rst_n),
      .claim         (claim),
      .claim_cancel  (claim_cancel),
      .acc_free      (acc_free),
      .in_valid      (last_control[C_VALID]),
      .in_tag        (last_control[C_TAG+:TAG_W]),
      .in_tile       (last_control[C_TILE+:TILE_W]),
      .in_pass       (last_control[C_PASS+:2]),
      .in_count      (last_control[C_COUNT+:7]),
      .in_first_group(last_control[C_FIRST_GROUP]),
      .in_last_group (last_control[C_LAST_GROUP]),
      .in_index      (last_control[C_INDEX+:6]),
      .in_last       (last_control[C_LAST]),
      .in_data       (group_sum),
      .in_tx_weight  (tx_weight_reg[STAGES]),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .hdr_tag       (drain_tag),
      .hdr           (drain_hdr),
      .m_sm_valid    (acc_valid),
      .m_sm_ready    (acc_ready),
      .m_sm_tag      (acc_tag),
      .m_sm_beam     (acc_beam),
      .m_sm_sample   (acc_sample),
      .m_sm_line_last(acc_line_last),
      .m_sm_data     (acc_data),
      .m_sm_tx_weight(acc_tx_weight)
  );

  // Transmit weight at the drain
  dwd_drain_weight #(
      .UNITS(UNITS)
  ) u_drain_weight (
      .clk           (clk),
      .rst_n         (rst_n),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .s_sm_valid    (acc_valid),
      .s_sm_ready    (acc_ready),
      .s_sm_tag      (acc_tag),
      .s_sm_beam     (acc_beam),
      .s_sm_sample   (acc_sample),
      .s_sm_line_last(acc_line_last),
      .s_sm_data     (acc_data),
      .s_sm_tx_weight(acc_tx_weight),
      .s_sm_virtual  (virtual_by_tag[acc_tag]),
      .m_sm_valid    (m_sm_valid),
      .m_sm_ready    (m_sm_ready),
      .m_sm_tag      (m_sm_tag),
      .m_sm_beam     (m_sm_beam),
      .m_sm_sample   (m_sm_sample),
      .m_sm_line_last(m_sm_line_last),
      .m_sm_data     (m_sm_data)
  );

endmodule
