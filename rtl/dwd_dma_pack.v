// Word assembly of the output DMA for one beam unit. RF samples are gathered
// four to a 16-byte word and IQ samples two to a word, with one IQ holding
// register per pass. A word that ends its line early goes out with its strobe
// cut short. A sample is taken only while the output queue has room.

`include "dwd_defs.vh"

module dwd_dma_pack #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // samples of one IQ demodulator
    input  wire                          s_ot_valid,
    output wire                          s_ot_ready,
    input  wire [                   1:0] s_ot_tag,
    input  wire [`DWD_BEAM_W(UNITS)-1:0] s_ot_beam,
    input  wire [                  13:0] s_ot_sample,
    input  wire                          s_ot_line_last,
    input  wire [                  63:0] s_ot_data,

    // IQ mode per event
    input wire [3:0] event_iq,

    // words with their line, offset and strobes
    output wire                                        m_word_valid,
    input  wire                                        m_word_ready,
    output wire [2+`DWD_BEAM_W(UNITS)+13+128+16+1-1:0] m_word_info
);

  `include "dwd_build.vh"

  localparam integer WORD_INFO_W = 2 + BEAM_W + 13 + 128 + 16 + 1;
  localparam integer OUT_FIFO_DEPTH = 2;

  wire [  1:0] pass = s_ot_beam[BEAM_W-1:UNIT_W];
  wire         iq = event_iq[s_ot_tag];
  wire         accept = s_ot_valid && s_ot_ready;

  reg  [ 95:0] rf_hold_reg;
  reg  [ 63:0] iq_hold_reg                       [0:3];

  reg          word_complete;
  reg  [127:0] word_data;
  reg  [ 15:0] word_strb;
  reg  [ 12:0] word_offset;

  always @(*) begin
    word_complete = 1'b0;
    word_data     = 128'd0;
    word_strb     = 16'd0;
    word_offset   = 13'd0;
    if (iq) begin
      word_offset = s_ot_sample[13:1];
      if (s_ot_sample[0]) begin
        word_complete = 1'b1;
        word_data     = {s_ot_data, iq_hold_reg[pass]};
        word_strb     = 16'hffff;
      end else begin
        word_complete = s_ot_line_last;
        word_data     = {64'd0, s_ot_data};
        word_strb     = 16'h00ff;
      end
    end else begin
      word_offset   = {1'b0, s_ot_sample[13:2]};
      word_complete = (s_ot_sample[1:0] == 2'd3) || s_ot_line_last;
      case (s_ot_sample[1:0])
        2'd0: begin
          word_data = {96'd0, s_ot_data[31:0]};
          word_strb = 16'h000f;
        end
        2'd1: begin
          word_data = {64'd0, s_ot_data[31:0], rf_hold_reg[31:0]};
          word_strb = 16'h00ff;
        end
        2'd2: begin
          word_data = {32'd0, s_ot_data[31:0], rf_hold_reg[63:0]};
          word_strb = 16'h0fff;
        end
        default: begin
          word_data = {s_ot_data[31:0], rf_hold_reg};
          word_strb = 16'hffff;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept && !iq && (s_ot_sample[1:0] != 2'd3)) begin
      rf_hold_reg[32*s_ot_sample[1:0]+:32] <= s_ot_data[31:0];
    end
    if (accept && iq && !s_ot_sample[0]) begin
      iq_hold_reg[pass] <= s_ot_data;
    end
  end

  dwd_fifo #(
      .WIDTH  (WORD_INFO_W),
      .DEPTH  (OUT_FIFO_DEPTH),
      .LEVEL_W(2)
  ) u_word_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept && word_complete),
      .s_ready(s_ot_ready),
      .s_data ({s_ot_line_last, word_strb, word_data, word_offset, s_ot_beam, s_ot_tag}),
      .m_valid(m_word_valid),
      .m_ready(m_word_ready),
      .m_data (m_word_info),
      .level  ()
  );

endmodule
