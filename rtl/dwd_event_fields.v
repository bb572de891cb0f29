// Per-event header fields for the engine's units. We mirror every field that a
// unit reads from the sequencer's event table into short per-tag vectors, one
// cycle behind the table, and each unit picks its own tag's entry locally. An
// entry is written only while its tag is not live, and its commit comes at least
// two cycles after the last header beat, so the mirror has caught up before any
// unit can name the tag.

`include "dwd_defs.vh"

module dwd_event_fields (
    input wire clk,

    // Every entry of the event table. Only the fields below are mirrored.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`DWD_EVENTS*`DWD_HDR_W-1:0] event_headers,
    // verilator lint_on UNUSEDSIGNAL

    // Fields per tag, entry t at [W*t +: W]
    output wire [                    `DWD_EVENTS-1:0] bank_by_tag,
    output wire [                    `DWD_EVENTS-1:0] iq_by_tag,
    output wire [                  3*`DWD_EVENTS-1:0] decimation_by_tag,
    output wire [`DWD_OUTPUT_INDEX_W*`DWD_EVENTS-1:0] count_by_tag,
    output wire [                 32*`DWD_EVENTS-1:0] nco_by_tag,
    output wire [                 16*`DWD_EVENTS-1:0] gain_by_tag,
    output wire [                    `DWD_EVENTS-1:0] virtual_by_tag,

    // Header of the apodization generator's event, in the cycle it names it
    input  wire [`DWD_TAG_W-1:0] apod_tag,
    output wire [     `DWD_HDR_W-1:0] apod_hdr,

    // Header of the event handed to the engine, one cycle after the hand-off,
    // which is the only cycle in which the DMA reads it
    input  wire [`DWD_TAG_W-1:0] evt_tag,
    output wire [     `DWD_HDR_W-1:0] dma_hdr
);

  localparam integer EVENTS = `DWD_EVENTS;
  localparam integer HDR_W = `DWD_HDR_W;
  localparam integer COUNT_W = `DWD_OUTPUT_INDEX_W;
  localparam integer BEAMS_W = 6;
  localparam integer GROUPS_W = 5;
  localparam integer DECIMATION_W = 3;
  localparam integer COMPOUND_W = 8;
  localparam integer START_W = 16;
  localparam integer SCALE_W = `DWD_SCALE_W;
  localparam integer APERTURE_MIN_W = `DWD_POS_W;
  localparam integer POS_W = `DWD_POS_W;
  localparam integer TX_APERTURE_W = 22;
  localparam integer TRANSMIT_W = 32 + 6 * POS_W + TX_APERTURE_W;

  // Low bits of the fields in their header words
  localparam integer GROUPS_LSB = 6;
  localparam integer DECIMATION_LSB = 16;
  localparam integer COMPOUND_LSB = 24;
  localparam integer START_LSB = 16;

  wire [               EVENTS-1:0] bank_all;
  wire [               EVENTS-1:0] iq_all;
  wire [  DECIMATION_W*EVENTS-1:0] decimation_all;
  wire [       COUNT_W*EVENTS-1:0] count_all;
  wire [            32*EVENTS-1:0] nco_all;
  wire [            16*EVENTS-1:0] gain_all;
  wire [               EVENTS-1:0] virtual_all;
  wire [       BEAMS_W*EVENTS-1:0] beams_all;
  wire [      GROUPS_W*EVENTS-1:0] groups_all;
  wire [    COMPOUND_W*EVENTS-1:0] compound_all;
  wire [       START_W*EVENTS-1:0] start_all;
  wire [       SCALE_W*EVENTS-1:0] scale_all;
  wire [            32*EVENTS-1:0] aperture_all;
  wire [APERTURE_MIN_W*EVENTS-1:0] aperture_min_all;
  wire [    TRANSMIT_W*EVENTS-1:0] transmit_all;

  // Mirror of the table. The table holds data only, so neither is reset.
  genvar tag;
  generate
    for (tag = 0; tag < EVENTS; tag = tag + 1) begin : g_tag
      // Words of the entry, of which the units read a few fields
      // verilator lint_off UNUSEDSIGNAL
      wire [31:0] control = event_headers[tag*HDR_W+32*`DWD_HDR_CONTROL+:32];
      wire [31:0] output_word = event_headers[tag*HDR_W+32*`DWD_HDR_OUTPUT+:32];
      wire [31:0] scale = event_headers[tag*HDR_W+32*`DWD_HDR_SCALE+:32];
      wire [31:0] aperture = event_headers[tag*HDR_W+32*`DWD_HDR_APERTURE+:32];
      wire [31:0] aperture_min = event_headers[tag*HDR_W+32*`DWD_HDR_APERTURE_MIN+:32];
      wire [31:0] nco = event_headers[tag*HDR_W+32*`DWD_HDR_NCO+:32];
      wire [31:0] gain = event_headers[tag*HDR_W+32*`DWD_HDR_GAIN+:32];
      wire [31:0] tx_direction = event_headers[tag*HDR_W+32*`DWD_HDR_TX_DIRECTION+:32];
      wire [31:0] tx_origin_x = event_headers[tag*HDR_W+32*`DWD_HDR_TX_ORIGIN_X+:32];
      wire [31:0] tx_origin_z = event_headers[tag*HDR_W+32*`DWD_HDR_TX_ORIGIN_Z+:32];
      wire [31:0] focus = event_headers[tag*HDR_W+32*`DWD_HDR_FOCUS+:32];
      wire [31:0] tx_aperture = event_headers[tag*HDR_W+32*`DWD_HDR_TX_APERTURE+:32];
      wire [31:0] focal_width = event_headers[tag*HDR_W+32*`DWD_HDR_FOCAL_WIDTH+:32];
      wire [31:0] line_spacing = event_headers[tag*HDR_W+32*`DWD_HDR_LINE_SPACING+:32];
      wire [31:0] spacing_growth = event_headers[tag*HDR_W+32*`DWD_HDR_SPACING_GROWTH+:32];
      // verilator lint_on UNUSEDSIGNAL

      reg bank_reg;
      reg iq_reg;
      reg [DECIMATION_W-1:0] decimation_reg;
      reg [BEAMS_W-1:0] beams_reg;
      reg [GROUPS_W-1:0] groups_reg;
      reg [COMPOUND_W-1:0] compound_reg;
      reg [COUNT_W-1:0] count_reg;
      reg [START_W-1:0] start_reg;
      reg [SCALE_W-1:0] scale_reg;
      reg [31:0] aperture_reg;
      reg [APERTURE_MIN_W-1:0] aperture_min_reg;
      reg [31:0] nco_reg;
      reg [15:0] gain_reg;
      reg virtual_reg;
      reg [TRANSMIT_W-1:0] transmit_reg;

      always @(posedge clk) begin
        bank_reg         <= control[`DWD_CTL_BANK];
        iq_reg           <= control[`DWD_CTL_IQ];
        decimation_reg   <= control[`DWD_CTL_DECIMATION];
        beams_reg        <= control[`DWD_CTL_BEAMS];
        groups_reg       <= control[`DWD_CTL_GROUPS];
        compound_reg     <= control[`DWD_CTL_COMPOUND];
        count_reg        <= output_word[`DWD_OUT_COUNT];
        start_reg        <= output_word[`DWD_OUT_START];
        scale_reg        <= scale[SCALE_W-1:0];
        aperture_reg     <= aperture;
        aperture_min_reg <= aperture_min[APERTURE_MIN_W-1:0];
        nco_reg          <= nco;
        virtual_reg      <= (control[`DWD_CTL_TX_MODEL] == `DWD_TX_VIRTUAL);
        transmit_reg     <= {
          spacing_growth[POS_W-1:0],
          line_spacing[POS_W-1:0],
          focal_width[POS_W-1:0],
          tx_aperture[TX_APERTURE_W-1:0],
          focus[POS_W-1:0],
          tx_origin_z[POS_W-1:0],
          tx_origin_x[POS_W-1:0],
          tx_direction
        };

        // The IQ demodulator only needs the gain of the event's own mode
        gain_reg         <= control[`DWD_CTL_IQ] ? gain[`DWD_GAIN_IQ] : gain[`DWD_GAIN_RF];
      end

      assign bank_all[tag] = bank_reg;
      assign iq_all[tag] = iq_reg;
      assign decimation_all[DECIMATION_W*tag+:DECIMATION_W] = decimation_reg;
      assign beams_all[BEAMS_W*tag+:BEAMS_W] = beams_reg;
      assign groups_all[GROUPS_W*tag+:GROUPS_W] = groups_reg;
      assign compound_all[COMPOUND_W*tag+:COMPOUND_W] = compound_reg;
      assign count_all[COUNT_W*tag+:COUNT_W] = count_reg;
      assign start_all[START_W*tag+:START_W] = start_reg;
      assign scale_all[SCALE_W*tag+:SCALE_W] = scale_reg;
      assign aperture_all[32*tag+:32] = aperture_reg;
      assign aperture_min_all[APERTURE_MIN_W*tag+:APERTURE_MIN_W] = aperture_min_reg;
      assign nco_all[32*tag+:32] = nco_reg;
      assign gain_all[16*tag+:16] = gain_reg;
      assign virtual_all[tag] = virtual_reg;
      assign transmit_all[TRANSMIT_W*tag+:TRANSMIT_W] = transmit_reg;
    end
  endgenerate

  assign bank_by_tag       = bank_all;
  assign iq_by_tag         = iq_all;
  assign decimation_by_tag = decimation_all;
  assign count_by_tag      = count_all;
  assign nco_by_tag        = nco_all;
  assign gain_by_tag       = gain_all;
  assign virtual_by_tag    = virtual_all;

  // Apodization header, with only the fields that the generator reads. The
  // transmit model reads as 3 or 0, because only the transmit weight uses it.
  reg [     HDR_W-1:0] apod_words;
  reg [TRANSMIT_W-1:0] apod_transmit;

  always @(*) begin
    apod_transmit = transmit_all[TRANSMIT_W*apod_tag+:TRANSMIT_W];
    apod_words = {HDR_W{1'b0}};
    apod_words[32*`DWD_HDR_CONTROL+11+:2] = {2{virtual_all[apod_tag]}};
    apod_words[32*`DWD_HDR_TX_DIRECTION+:32] = apod_transmit[0+:32];
    apod_words[32*`DWD_HDR_TX_ORIGIN_X+:POS_W] = apod_transmit[32+:POS_W];
    apod_words[32*`DWD_HDR_TX_ORIGIN_Z+:POS_W] = apod_transmit[32+POS_W+:POS_W];
    apod_words[32*`DWD_HDR_FOCUS+:POS_W] = apod_transmit[32+2*POS_W+:POS_W];
    apod_words[32*`DWD_HDR_TX_APERTURE+:TX_APERTURE_W] = apod_transmit[32+3*POS_W+:TX_APERTURE_W];
    apod_words[32*`DWD_HDR_FOCAL_WIDTH+:POS_W] = apod_transmit[32+3*POS_W+TX_APERTURE_W+:POS_W];
    apod_words[32*`DWD_HDR_LINE_SPACING+:POS_W] = apod_transmit[32+4*POS_W+TX_APERTURE_W+:POS_W];
    apod_words[32*`DWD_HDR_SPACING_GROWTH+:POS_W] = apod_transmit[32+5*POS_W+TX_APERTURE_W+:POS_W];
    apod_words[32*`DWD_HDR_CONTROL+`DWD_CTL_BANK] = bank_all[apod_tag];
    apod_words[32*`DWD_HDR_CONTROL+:BEAMS_W] = beams_all[BEAMS_W*apod_tag+:BEAMS_W];
    apod_words[32*`DWD_HDR_CONTROL+GROUPS_LSB+:GROUPS_W] = groups_all[GROUPS_W*apod_tag+:GROUPS_W];
    apod_words[32*`DWD_HDR_OUTPUT+:COUNT_W] = count_all[COUNT_W*apod_tag+:COUNT_W];
    apod_words[32*`DWD_HDR_OUTPUT+START_LSB+:START_W] = start_all[START_W*apod_tag+:START_W];
    apod_words[32*`DWD_HDR_SCALE+:SCALE_W] = scale_all[SCALE_W*apod_tag+:SCALE_W];
    apod_words[32*`DWD_HDR_APERTURE+:32] = aperture_all[32*apod_tag+:32];
    apod_words[32*`DWD_HDR_APERTURE_MIN+:APERTURE_MIN_W] =
        aperture_min_all[APERTURE_MIN_W*apod_tag+:APERTURE_MIN_W];
  end

  assign apod_hdr = apod_words;

  // DMA fields, picked from the tag on offer one cycle ahead of their use
  reg [     BEAMS_W-1:0] dma_beams_reg;
  reg                    dma_iq_reg;
  reg [DECIMATION_W-1:0] dma_decimation_reg;
  reg [  COMPOUND_W-1:0] dma_compound_reg;
  reg [     COUNT_W-1:0] dma_count_reg;
  reg [       HDR_W-1:0] dma_words;

  always @(posedge clk) begin
    dma_beams_reg      <= beams_all[BEAMS_W*evt_tag+:BEAMS_W];
    dma_iq_reg         <= iq_all[evt_tag];
    dma_decimation_reg <= decimation_all[DECIMATION_W*evt_tag+:DECIMATION_W];
    dma_compound_reg   <= compound_all[COMPOUND_W*evt_tag+:COMPOUND_W];
    dma_count_reg      <= count_all[COUNT_W*evt_tag+:COUNT_W];
  end

  always @(*) begin
    dma_words = {HDR_W{1'b0}};
    dma_words[32*`DWD_HDR_CONTROL+:BEAMS_W] = dma_beams_reg;
    dma_words[32*`DWD_HDR_CONTROL+`DWD_CTL_IQ] = dma_iq_reg;
    dma_words[32*`DWD_HDR_CONTROL+DECIMATION_LSB+:DECIMATION_W] = dma_decimation_reg;
    dma_words[32*`DWD_HDR_CONTROL+COMPOUND_LSB+:COMPOUND_W] = dma_compound_reg;
    dma_words[32*`DWD_HDR_OUTPUT+:COUNT_W] = dma_count_reg;
  end

  assign dma_hdr = dma_words;

endmodule
