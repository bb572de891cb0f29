// Collects the per-event reports of the units into per-tag updates for the
// sequencer. Spread counts of all beam units are summed per tag over two
// pipeline stages, and every other report is delayed to stay aligned with them,
// so a lines_done never overtakes a flag that was sent before it.

`include "dwd_defs.vh"

module dwd_seq_flags #(
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // unit reports
    input wire                             flag_valid_window,
    input wire [           `DWD_TAG_W-1:0] flag_tag_window,
    input wire [      `DWD_ST_FLAGS_W-1:0] flag_bits_window,
    input wire [                UNITS-1:0] flag_valid_beam,
    input wire [     `DWD_TAG_W*UNITS-1:0] flag_tag_beam,
    input wire [`DWD_ST_FLAGS_W*UNITS-1:0] flag_bits_beam,
    input wire [             16*UNITS-1:0] spread_count_beam,
    input wire                             flag_valid_dma,
    input wire [           `DWD_TAG_W-1:0] flag_tag_dma,
    input wire [      `DWD_ST_FLAGS_W-1:0] flag_bits_dma,
    input wire                             cap_begin,
    input wire                             cap_end,
    input wire [           `DWD_TAG_W-1:0] cap_report_tag,
    input wire [                     15:0] cap_end_samples,
    input wire                             cap_end_early,
    input wire                             cap_framing,
    input wire                             lines_done,
    input wire [           `DWD_TAG_W-1:0] lines_done_tag,
    input wire                             lines_done_err,

    // aligned per-tag updates
    output reg [`DWD_ST_FLAGS_W*`DWD_EVENTS-1:0] tag_flags,
    output reg [             20*`DWD_EVENTS-1:0] tag_spread,
    output reg                                   out_cap_begin,
    output reg                                   out_cap_end,
    output reg [                 `DWD_TAG_W-1:0] out_cap_tag,
    output reg [                           15:0] out_cap_samples,
    output reg                                   out_lines_done,
    output reg [                 `DWD_TAG_W-1:0] out_lines_done_tag
);

  localparam integer FLAGS_W = `DWD_ST_FLAGS_W;
  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer EVENTS = `DWD_EVENTS;
  localparam integer PAIRS_OF_UNITS = UNITS / 2;
  localparam integer SPREAD_W = 20;

  // input register
  reg                     window_valid_reg;
  reg [        TAG_W-1:0] window_tag_reg;
  reg [      FLAGS_W-1:0] window_bits_reg;
  reg [        UNITS-1:0] beam_valid_reg;
  reg [  TAG_W*UNITS-1:0] beam_tag_reg;
  reg [FLAGS_W*UNITS-1:0] beam_bits_reg;
  reg [     16*UNITS-1:0] beam_count_reg;
  reg                     dma_valid_reg;
  reg [        TAG_W-1:0] dma_tag_reg;
  reg [      FLAGS_W-1:0] dma_bits_reg;
  reg                     begin_reg;
  reg                     end_reg;
  reg [        TAG_W-1:0] report_tag_reg;
  reg [             15:0] samples_reg;
  reg                     early_reg;
  reg                     framing_reg;
  reg                     done_reg;
  reg [        TAG_W-1:0] done_tag_reg;
  reg                     done_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_valid_reg <= 1'b0;
      beam_valid_reg <= {UNITS{1'b0}};
      dma_valid_reg <= 1'b0;
      begin_reg <= 1'b0;
      end_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      window_valid_reg <= flag_valid_window;
      beam_valid_reg <= flag_valid_beam;
      dma_valid_reg <= flag_valid_dma;
      begin_reg <= cap_begin;
      end_reg <= cap_end;
      done_reg <= lines_done;
    end
  end

  always @(posedge clk) begin
    window_tag_reg <= flag_tag_window;
    window_bits_reg <= flag_bits_window;
    beam_tag_reg <= flag_tag_beam;
    beam_bits_reg <= flag_bits_beam;
    beam_count_reg <= spread_count_beam;
    dma_tag_reg <= flag_tag_dma;
    dma_bits_reg <= flag_bits_dma;
    report_tag_reg <= cap_report_tag;
    samples_reg <= cap_end_samples;
    early_reg <= cap_end_early;
    framing_reg <= cap_framing;
    done_tag_reg <= lines_done_tag;
    done_err_reg <= lines_done_err;
  end

  // per-tag flags and pair sums
  reg [FLAGS_W*EVENTS-1:0] flags_comb;
  reg [18*PAIRS_OF_UNITS*EVENTS-1:0] pair_comb;
  integer tag;
  integer unit;
  reg [FLAGS_W-1:0] report_bits;

  always @(*) begin
    report_bits = {FLAGS_W{1'b0}};
    report_bits[`DWD_ST_FIRE_EARLY] = early_reg;
    report_bits[`DWD_ST_FRAMING] = framing_reg;
    flags_comb = {FLAGS_W * EVENTS{1'b0}};
    pair_comb = {18 * PAIRS_OF_UNITS * EVENTS{1'b0}};
    for (tag = 0; tag < EVENTS; tag = tag + 1) begin
      if (window_valid_reg && (window_tag_reg == tag[TAG_W-1:0])) begin
        flags_comb[tag*FLAGS_W+:FLAGS_W] = flags_comb[tag*FLAGS_W+:FLAGS_W] | window_bits_reg;
      end
      if (dma_valid_reg && (dma_tag_reg == tag[TAG_W-1:0])) begin
        flags_comb[tag*FLAGS_W+:FLAGS_W] = flags_comb[tag*FLAGS_W+:FLAGS_W] | dma_bits_reg;
      end
      if (end_reg && (report_tag_reg == tag[TAG_W-1:0])) begin
        flags_comb[tag*FLAGS_W+:FLAGS_W] = flags_comb[tag*FLAGS_W+:FLAGS_W] | report_bits;
      end
      if (done_reg && done_err_reg && (done_tag_reg == tag[TAG_W-1:0])) begin
        flags_comb[tag*FLAGS_W+`DWD_ST_BUS_ERROR] = 1'b1;
      end
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        if (beam_valid_reg[unit] && (beam_tag_reg[unit*TAG_W+:TAG_W] == tag[TAG_W-1:0])) begin
          flags_comb[tag*FLAGS_W+:FLAGS_W] = flags_comb[tag*FLAGS_W+:FLAGS_W] |
              beam_bits_reg[unit*FLAGS_W+:FLAGS_W];
          pair_comb[(tag*PAIRS_OF_UNITS+unit/2)*18+:18] =
              pair_comb[(tag*PAIRS_OF_UNITS+unit/2)*18+:18] +
              {2'b00, beam_count_reg[unit*16+:16]};
        end
      end
    end
  end

  // stage 2
  reg [FLAGS_W*EVENTS-1:0] flags_reg;
  reg [18*PAIRS_OF_UNITS*EVENTS-1:0] pair_reg;
  reg begin_stage_reg;
  reg end_stage_reg;
  reg [TAG_W-1:0] tag_stage_reg;
  reg [15:0] samples_stage_reg;
  reg done_stage_reg;
  reg [TAG_W-1:0] done_tag_stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flags_reg <= {FLAGS_W * EVENTS{1'b0}};
      pair_reg <= {18 * PAIRS_OF_UNITS * EVENTS{1'b0}};
      begin_stage_reg <= 1'b0;
      end_stage_reg <= 1'b0;
      done_stage_reg <= 1'b0;
    end else begin
      flags_reg <= flags_comb;
      pair_reg <= pair_comb;
      begin_stage_reg <= begin_reg;
      end_stage_reg <= end_reg;
      done_stage_reg <= done_reg;
    end
  end

  always @(posedge clk) begin
    tag_stage_reg <= report_tag_reg;
    samples_stage_reg <= samples_reg;
    done_tag_stage_reg <= done_tag_reg;
  end

  // final sums
  reg [SPREAD_W*EVENTS-1:0] spread_comb;
  integer pair;

  always @(*) begin
    spread_comb = {SPREAD_W * EVENTS{1'b0}};
    for (tag = 0; tag < EVENTS; tag = tag + 1) begin
      for (pair = 0; pair < PAIRS_OF_UNITS; pair = pair + 1) begin
        spread_comb[tag*SPREAD_W+:SPREAD_W] = spread_comb[tag*SPREAD_W+:SPREAD_W] +
            {2'b00, pair_reg[(tag*PAIRS_OF_UNITS+pair)*18+:18]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_flags <= {FLAGS_W * EVENTS{1'b0}};
      tag_spread <= {SPREAD_W * EVENTS{1'b0}};
      out_cap_begin <= 1'b0;
      out_cap_end <= 1'b0;
      out_cap_tag <= {TAG_W{1'b0}};
      out_cap_samples <= 16'd0;
      out_lines_done <= 1'b0;
      out_lines_done_tag <= {TAG_W{1'b0}};
    end else begin
      tag_flags <= flags_reg;
      tag_spread <= spread_comb;
      out_cap_begin <= begin_stage_reg;
      out_cap_end <= end_stage_reg;
      out_cap_tag <= tag_stage_reg;
      out_cap_samples <= samples_stage_reg;
      out_lines_done <= done_stage_reg;
      out_lines_done_tag <= done_tag_stage_reg;
    end
  end

endmodule
