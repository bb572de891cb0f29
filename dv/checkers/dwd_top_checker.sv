// Contracts between units that no single unit checker sees, bound into dwd_top
`include "dwd_defs.vh"

module dwd_top_checker #(
    parameter integer UNITS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_apb_psel,
    input logic               s_apb_penable,
    input logic               s_apb_pready,
    input logic               tbl_valid,
    input logic               tbl_ready_ingest,
    input logic               tbl_ready_focus,
    input logic               tbl_ready_apod,
    input logic               tbl_ready_coef,
    input logic               tbl_ready_iq,
    input logic               evt_accept,
    input logic [        1:0] evt_tag,
    input logic               drop_valid,
    input logic [        1:0] drop_tag,
    input logic               lines_done,
    input logic [        1:0] lines_done_tag,
    input logic [  UNITS-1:0] ot_valid,
    input logic [2*UNITS-1:0] ot_tag,

    // Event table, the sequencer's live entries and the field copies
    input logic [4*768-1:0] header_table,
    input logic [      3:0] seq_live,
    input logic [      3:0] bank_by_tag,
    input logic [      3:0] iq_by_tag,
    input logic [     11:0] decimation_by_tag,
    input logic [ 4*14-1:0] count_by_tag,
    input logic [ 4*32-1:0] nco_by_tag,
    input logic [ 4*16-1:0] gain_by_tag,
    input logic [      1:0] apod_hdr_tag,
    input logic [    767:0] apod_hdr,
    input logic             dma_hdr_read,
    input logic [      1:0] dma_hdr_tag,
    input logic [    767:0] dma_hdr,
    input logic             ln_valid,
    input logic [      1:0] ln_tag,

    // Line lookup of the DMA's stage A
    input logic                          dma_line_lookup,
    input logic [                   1:0] dma_line_tag,
    input logic [`DWD_BEAM_W(UNITS)-1:0] dma_line_beam,
    input logic                          line_accumulate
);

  localparam integer APB_CYCLES_MAX = 32;

  logic [4:0] table_answers;
  assign table_answers = {
    tbl_ready_ingest, tbl_ready_focus, tbl_ready_apod, tbl_ready_coef, tbl_ready_iq
  };

  // Table bus owners
  one_table_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(table_answers))
  else $error("top: several table owners answered at once, %b", table_answers);

  table_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) |table_answers |-> tbl_valid)
  else $error("top: table owner answered with no access pending");

  // APB completion bound at the port
  apb_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |-> ##[1:APB_CYCLES_MAX] s_apb_pready)
  else $error("top: APB access not complete within %0d cycles", APB_CYCLES_MAX);

  // Engine events, from the hand-off to the generators until the DMA reports
  // every line written. A drop lets beats already offered linger for a cycle,
  // so the output check skips a tag for two cycles after its drop.
  logic [3:0] engine_open;
  logic [3:0] drop_now;
  logic [3:0] drop_last;
  logic [3:0] drop_before;
  logic [3:0] drop_recent;

  always_comb begin
    drop_now = 4'd0;
    if (drop_valid) drop_now[drop_tag] = 1'b1;
  end

  assign drop_recent = drop_now | drop_last | drop_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_open <= 4'd0;
      drop_last   <= 4'd0;
      drop_before <= 4'd0;
    end else begin
      for (int tag = 0; tag < 4; tag++) begin
        if (evt_accept && evt_tag == tag[1:0]) engine_open[tag] <= 1'b1;
        else if (lines_done && lines_done_tag == tag[1:0]) engine_open[tag] <= 1'b0;
      end
      drop_last   <= drop_now;
      drop_before <= drop_last;
    end
  end

  accept_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) evt_accept |-> !engine_open[evt_tag])
  else $error("top: event of tag %0d handed to the engine while still open", evt_tag);

  lines_done_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n) lines_done |-> engine_open[lines_done_tag])
  else $error("top: lines done for tag %0d, which the engine never took", lines_done_tag);

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    output_of_open_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        ot_valid[u] && !drop_recent[ot_tag[2*u+:2]]
        |-> engine_open[ot_tag[2*u+:2]])
    else
      $error("top: unit %0d offers output of tag %0d after its lines were done", u, ot_tag[2*u+:2]);
  end

  // Event fields. An entry is written only while its tag is not live at the
  // sequencer, and every unit names a tag only while the engine holds it, so
  // the registered copies equal the table whenever a unit reads them.
  localparam integer HDR_W = 768;

  // Bits of a header that the apodization generator and the DMA read
  function automatic logic [HDR_W-1:0] apod_fields(input logic [HDR_W-1:0] header);
    logic [HDR_W-1:0] mask;
    mask = '0;
    mask[32*`DWD_HDR_CONTROL+:15] = 15'h47ff;
    mask[32*`DWD_HDR_OUTPUT+:32] = 32'hffff_3fff;
    mask[32*`DWD_HDR_SCALE+:`DWD_SCALE_W] = '1;
    mask[32*`DWD_HDR_APERTURE+:32] = '1;
    mask[32*`DWD_HDR_APERTURE_MIN+:`DWD_POS_W] = '1;
    mask[32*`DWD_HDR_TX_DIRECTION+:32] = '1;
    mask[32*`DWD_HDR_TX_ORIGIN_X+:`DWD_POS_W] = '1;
    mask[32*`DWD_HDR_TX_ORIGIN_Z+:`DWD_POS_W] = '1;
    mask[32*`DWD_HDR_FOCUS+:`DWD_POS_W] = '1;
    mask[32*`DWD_HDR_TX_APERTURE+:22] = '1;
    mask[32*`DWD_HDR_FOCAL_WIDTH+:`DWD_POS_W] = '1;
    mask[32*`DWD_HDR_LINE_SPACING+:`DWD_POS_W] = '1;
    mask[32*`DWD_HDR_SPACING_GROWTH+:`DWD_POS_W] = '1;
    apod_fields = header & mask;
    // The generator sees the transmit model only as 3 or not 3
    apod_fields[32*`DWD_HDR_CONTROL+11+:2] = {2{header[32*`DWD_HDR_CONTROL+11+:2] == 2'd3}};
  endfunction

  function automatic logic [HDR_W-1:0] dma_fields(input logic [HDR_W-1:0] header);
    logic [HDR_W-1:0] mask;
    mask = '0;
    mask[32*`DWD_HDR_CONTROL+:32] = 32'hff07_203f;
    mask[32*`DWD_HDR_OUTPUT+:14] = '1;
    return header & mask;
  endfunction

  logic [HDR_W-1:0] entry[4];
  logic [3:0] engine_live;
  logic [3:0] seq_live_last;
  logic [HDR_W-1:0] entry_last[4];
  logic [HDR_W-1:0] apod_expected;
  logic [HDR_W-1:0] dma_expected;

  always_ff @(posedge clk) begin
    seq_live_last <= seq_live;
    entry_last    <= entry;
  end

  always_comb begin
    for (int tag = 0; tag < 4; tag++) entry[tag] = header_table[tag*HDR_W+:HDR_W];
    apod_expected = apod_fields(entry[apod_hdr_tag]);
    dma_expected  = dma_fields(entry[dma_hdr_tag]);
  end

  // The engine names a tag from its hand-off until its last line is written
  always_comb begin
    engine_live = engine_open;
    if (evt_accept) engine_live[evt_tag] = 1'b1;
  end

  for (genvar tag = 0; tag < 4; tag++) begin : g_event
    logic [31:0] control;
    logic [31:0] gain;
    assign control = entry[tag][32*`DWD_HDR_CONTROL+:32];
    assign gain    = entry[tag][32*`DWD_HDR_GAIN+:32];

    engine_within_sequencer :
    assert property (@(posedge clk) disable iff (!rst_n) engine_live[tag] |-> seq_live[tag])
    else $error("top: tag %0d held by the engine while its entry is not live", tag);

    entry_stable_while_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_live[tag] && seq_live_last[tag] |-> entry[tag] == entry_last[tag])
    else $error("top: event table entry %0d changed while live", tag);

    fields_equal_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_live[tag] |->
        bank_by_tag[tag] == control[`DWD_CTL_BANK] &&
        iq_by_tag[tag] == control[`DWD_CTL_IQ] &&
        decimation_by_tag[3*tag+:3] == control[`DWD_CTL_DECIMATION] &&
        count_by_tag[14*tag+:14] == entry[tag][32*`DWD_HDR_OUTPUT+:14] &&
        nco_by_tag[32*tag+:32] == entry[tag][32*`DWD_HDR_NCO+:32] &&
        gain_by_tag[16*tag+:16] ==
            (control[`DWD_CTL_IQ] ? gain[`DWD_GAIN_IQ] : gain[`DWD_GAIN_RF]))
    else $error("top: field copies of tag %0d differ from the live entry", tag);
  end

  beat_of_engine_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ln_valid && !drop_recent[ln_tag] |-> engine_live[ln_tag])
  else $error("top: window beat of tag %0d, which the engine does not hold", ln_tag);

  apod_header_of_engine_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_live[apod_hdr_tag] |-> apod_hdr == apod_expected)
  else $error("top: apodization header of tag %0d differs from the entry", apod_hdr_tag);

  dma_header_at_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_hdr_read |-> seq_live[dma_hdr_tag] && dma_hdr == dma_expected)
  else $error("top: DMA header of tag %0d differs from the live entry", dma_hdr_tag);

  // Without CONTROL bit 19 every line of a live event follows the index. The
  // DMA uses the looked-up bit only while its stage A holds a word. Otherwise
  // the port names an old tag and beam, whose bit may belong to an event that
  // never read its beam entries (INVALID or MISSED) and is still random.
  logic [31:0] line_control;

  assign line_control = entry[dma_line_tag][32*`DWD_HDR_CONTROL+:32];

  line_accumulate_by_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_line_lookup && seq_live[dma_line_tag] && !line_control[`DWD_CTL_PER_BEAM] &&
      (6'(dma_line_beam) < line_control[`DWD_CTL_BEAMS]) |->
      line_accumulate == (line_control[`DWD_CTL_COMPOUND] != 8'd0))
  else
    $error(
        "top: line of tag %0d beam %0d accumulates against the compounding index",
        dma_line_tag,
        dma_line_beam
    );

endmodule

bind dwd_top dwd_top_checker #(
    .UNITS(UNITS)
) u_top_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pready     (s_apb_pready),
    .tbl_valid        (tbl_valid),
    .tbl_ready_ingest (tbl_ready_ingest),
    .tbl_ready_focus  (tbl_ready_focus),
    .tbl_ready_apod   (tbl_ready_apod),
    .tbl_ready_coef   (tbl_ready_coef),
    .tbl_ready_iq     (tbl_ready_iq),
    .evt_accept       (evt_accept),
    .evt_tag          (evt_tag),
    .drop_valid       (drop_valid),
    .drop_tag         (drop_tag),
    .lines_done       (lines_done),
    .lines_done_tag   (lines_done_tag),
    .ot_valid         (ot_valid),
    .ot_tag           (ot_tag),
    .header_table     (header_table),
    .seq_live         (u_seq.live_mask),
    .bank_by_tag      (bank_by_tag),
    .iq_by_tag        (iq_by_tag),
    .decimation_by_tag(decimation_by_tag),
    .count_by_tag     (count_by_tag),
    .nco_by_tag       (nco_by_tag),
    .gain_by_tag      (gain_by_tag),
    .apod_hdr_tag     (apod_hdr_tag),
    .apod_hdr         (apod_hdr),
    .dma_hdr_read     (u_dma.u_events.accept_pending_reg),
    .dma_hdr_tag      (dma_hdr_tag),
    .dma_hdr          (dma_hdr),
    .ln_valid         (ln_valid),
    .ln_tag           (ln_context[1:0]),
    .dma_line_lookup  (u_dma.a_valid_reg),
    .dma_line_tag     (dma_line_tag),
    .dma_line_beam    (dma_line_beam),
    .line_accumulate  (dma_line_accumulate)
);

