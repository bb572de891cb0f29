// Event sequencer. Descriptors are fetched ahead from the ring into a four-entry
// event table, counted fires bind to the oldest fetched event that has not
// fired, and fired events with a capture are offered to the engine in order.
// Per-event flags are collected until the event completes, and the status
// records are written back in ring order before an entry is freed.

`include "dwd_defs.vh"

module dwd_seq #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // register file
    input  wire                       ctrl_enable,
    input  wire                       ctrl_abort,
    input  wire                       ring_clear,
    input  wire [`DWD_AXI_ADDR_W-1:0] ring_base,
    input  wire [               12:0] ring_size,
    input  wire [               11:0] ring_tail,
    output wire [               11:0] ring_head,
    output wire                       ring_running,
    output reg                        ring_halted,
    output wire [                2:0] events_live,
    output reg                        capturing,
    output reg  [               15:0] fire_debt,
    output reg  [                1:0] bank_busy,
    output reg  [                4:0] irq_set,

    // counter increments
    output reg        events_done_inc,
    output reg        missed_fire_inc,
    output reg        ignored_fire_inc,
    output reg        overrun_inc,
    output reg [19:0] spread_add,
    output reg        range_inc,
    output reg        invalid_inc,

    // fire and capture control
    input  wire                  tx_fire,
    output reg                   cap_valid,
    output reg                   cap_start,
    output reg                   cap_drop,
    output reg  [`DWD_TAG_W-1:0] cap_tag,
    output reg  [          15:0] cap_offset,
    output reg  [          15:0] cap_length,
    output reg  [           4:0] cap_groups,
    output reg                   cap_bank,
    input  wire                  cap_begin,
    input  wire                  cap_end,
    input  wire [`DWD_TAG_W-1:0] cap_report_tag,
    input  wire [          15:0] cap_end_samples,
    input  wire                  cap_end_early,
    input  wire                  cap_framing,

    // engine hand-off
    output wire                  evt_valid,
    input  wire                  evt_ready_focus,
    input  wire                  evt_ready_apod,
    output wire [`DWD_TAG_W-1:0] evt_tag,

    // header port of focus, and every header for the other readers
    input  wire [  `DWD_TAG_W-1:0] focus_hdr_tag,
    output wire [  `DWD_HDR_W-1:0] focus_hdr,
    output wire [4*`DWD_HDR_W-1:0] event_headers,

    // beam entry and line address ports
    input  wire                            focus_beam_rd,
    input  wire [          `DWD_TAG_W-1:0] focus_beam_tag,
    input  wire [(UNITS == 8 ? 5 : 4)-1:0] focus_beam_index,
    output wire [                5*32-1:0] focus_beam_words,
    input  wire                            apod_beam_rd,
    input  wire [          `DWD_TAG_W-1:0] apod_beam_tag,
    input  wire [(UNITS == 8 ? 5 : 4)-1:0] apod_beam_index,
    output wire [                5*32-1:0] apod_beam_words,
    input  wire [          `DWD_TAG_W-1:0] dma_line_tag,
    input  wire [(UNITS == 8 ? 5 : 4)-1:0] dma_line_beam,
    output wire [     `DWD_AXI_ADDR_W-1:0] dma_line_addr,
    output wire                            dma_line_accumulate,

    // unit reports
    input  wire                             flag_valid_window,
    input  wire [           `DWD_TAG_W-1:0] flag_tag_window,
    input  wire [      `DWD_ST_FLAGS_W-1:0] flag_bits_window,
    input  wire [                UNITS-1:0] flag_valid_beam,
    input  wire [     `DWD_TAG_W*UNITS-1:0] flag_tag_beam,
    input  wire [`DWD_ST_FLAGS_W*UNITS-1:0] flag_bits_beam,
    input  wire [             16*UNITS-1:0] spread_count_beam,
    input  wire                             flag_valid_dma,
    input  wire [           `DWD_TAG_W-1:0] flag_tag_dma,
    input  wire [      `DWD_ST_FLAGS_W-1:0] flag_bits_dma,
    input  wire                             lines_done,
    input  wire [           `DWD_TAG_W-1:0] lines_done_tag,
    input  wire                             lines_done_err,
    output reg                              drop_valid,
    output reg  [           `DWD_TAG_W-1:0] drop_tag,

    // read client 0 of the AXI master
    output wire                       desc_rq_valid,
    input  wire                       desc_rq_ready,
    output wire [`DWD_AXI_ADDR_W-1:0] desc_rq_addr,
    output wire [                7:0] desc_rq_len,
    input  wire                       desc_rd_valid,
    input  wire [`DWD_AXI_DATA_W-1:0] desc_rd_data,
    input  wire                       desc_rd_last,
    input  wire                       desc_rd_err,

    // write client 1 of the AXI master
    output wire                       stat_wq_valid,
    input  wire                       stat_wq_ready,
    output wire [`DWD_AXI_ADDR_W-1:0] stat_wq_addr,
    output wire [                7:0] stat_wq_len,
    output wire                       stat_wd_valid,
    input  wire                       stat_wd_ready,
    output wire [`DWD_AXI_DATA_W-1:0] stat_wd_data,
    output wire [               15:0] stat_wd_strb,
    output wire                       stat_wd_last,
    input  wire                       stat_wb_valid,
    input  wire                       stat_wb_err
);

  // verilator lint_off UNUSEDPARAM
  `include "dwd_build.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer EVENTS = `DWD_EVENTS;
  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer PTR_W = TAG_W + 1;
  localparam integer FLAGS_W = `DWD_ST_FLAGS_W;
  localparam integer HDR_W = `DWD_HDR_W;
  localparam integer SPREAD_W = 20;
  localparam [PTR_W-1:0] TABLE_FULL = EVENTS[PTR_W-1:0];

  // interrupt status bits
  localparam integer IRQ_EVENT_DONE = 0;
  localparam integer IRQ_EVENT_ERROR = 1;
  localparam integer IRQ_MISSED_FIRE = 2;
  localparam integer IRQ_RING_HALT = 3;
  localparam integer IRQ_RING_EMPTY = 4;

  // Every flag other than DONE raises EVENT_ERROR.
  localparam [FLAGS_W-1:0] ERROR_FLAGS = {{(FLAGS_W - 1) {1'b1}}, 1'b0};

  // ---------------------------------------------------------------------------
  // Event table pointers

  reg [PTR_W-1:0] alloc_ptr_reg;
  reg [PTR_W-1:0] fire_ptr_reg;
  reg [PTR_W-1:0] evt_ptr_reg;
  reg [PTR_W-1:0] done_ptr_reg;

  wire [PTR_W-1:0] live = alloc_ptr_reg - done_ptr_reg;
  wire [TAG_W-1:0] alloc_tag = alloc_ptr_reg[TAG_W-1:0];
  wire [TAG_W-1:0] fire_tag = fire_ptr_reg[TAG_W-1:0];
  wire [TAG_W-1:0] head_tag = done_ptr_reg[TAG_W-1:0];
  wire entry_free = live != TABLE_FULL;

  wire fetch_idle;

  // The entry being fetched counts as live.
  assign events_live = live + {{(PTR_W - 1) {1'b0}}, !fetch_idle};

  reg [EVENTS-1:0] live_mask;
  integer tag;

  always @(*) begin
    for (tag = 0; tag < EVENTS; tag = tag + 1) begin
      live_mask[tag] = ({1'b0, tag[TAG_W-1:0] - head_tag}) < live;
    end
  end

  // per-entry state
  reg [EVENTS-1:0] valid_reg;
  reg [EVENTS-1:0] missed_reg;
  reg [EVENTS-1:0] fired_reg;
  reg [EVENTS-1:0] cap_open_reg;
  reg [EVENTS-1:0] offered_reg;
  reg [EVENTS-1:0] done_reg;
  reg [EVENTS-1:0] aborted_reg;
  reg [EVENTS-1:0] drop_pending_reg;
  reg [EVENTS-1:0] dropped_reg;
  reg [FLAGS_W-1:0] flags_reg[0:EVENTS-1];
  reg [31:0] spread_reg[0:EVENTS-1];
  reg [15:0] samples_reg[0:EVENTS-1];
  reg [31:0] fire_seq_reg[0:EVENTS-1];
  reg [11:0] index_reg[0:EVENTS-1];
  reg [28:0] slot_reg[0:EVENTS-1];

  // ---------------------------------------------------------------------------
  // Descriptor fetch

  wire [4*HDR_W-1:0] hdr_table;
  wire commit;
  wire commit_ok;
  wire commit_aborted;
  wire [11:0] commit_index;
  wire [28:0] commit_slot;
  wire read_error;
  wire fetch_bank_valid;
  wire fetch_bank;
  reg enable_prev_reg;

  // A start needs an empty table, which the register file enforces.
  wire ring_start = ctrl_enable && !enable_prev_reg;
  wire ring_stop = !ctrl_enable && enable_prev_reg && !ctrl_abort;
  wire fetch_enable = ctrl_enable && !ring_halted && !read_error && entry_free;
  wire fetch_cancel = ring_stop;

  // An abort leaves a fetch in flight running, because its event is already
  // live. The entry is committed aborted and the fire pointer passes it.
  wire abort_commit = commit && commit_aborted;

  dwd_seq_fetch #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_enable       (fetch_enable),
      .fetch_cancel       (fetch_cancel),
      .fetch_abort        (ctrl_abort),
      .fetch_load         (ring_start),
      .ring_base          (ring_base),
      .ring_size          (ring_size),
      .ring_tail          (ring_tail),
      .ring_head          (ring_head),
      .alloc_tag          (alloc_tag),
      .fetch_idle         (fetch_idle),
      .commit             (commit),
      .commit_ok          (commit_ok),
      .commit_aborted     (commit_aborted),
      .commit_index       (commit_index),
      .commit_slot        (commit_slot),
      .read_error         (read_error),
      .fetch_bank_valid   (fetch_bank_valid),
      .fetch_bank         (fetch_bank),
      .desc_rq_valid      (desc_rq_valid),
      .desc_rq_ready      (desc_rq_ready),
      .desc_rq_addr       (desc_rq_addr),
      .desc_rq_len        (desc_rq_len),
      .desc_rd_valid      (desc_rd_valid),
      .desc_rd_data       (desc_rd_data),
      .desc_rd_last       (desc_rd_last),
      .desc_rd_err        (desc_rd_err),
      .hdr_table          (hdr_table),
      .focus_beam_rd      (focus_beam_rd),
      .focus_beam_tag     (focus_beam_tag),
      .focus_beam_index   (focus_beam_index),
      .focus_beam_words   (focus_beam_words),
      .apod_beam_rd       (apod_beam_rd),
      .apod_beam_tag      (apod_beam_tag),
      .apod_beam_index    (apod_beam_index),
      .apod_beam_words    (apod_beam_words),
      .dma_line_tag       (dma_line_tag),
      .dma_line_beam      (dma_line_beam),
      .dma_line_addr      (dma_line_addr),
      .dma_line_accumulate(dma_line_accumulate)
  );

  assign focus_hdr     = hdr_table[focus_hdr_tag*HDR_W+:HDR_W];
  assign event_headers = hdr_table;

  // header fields per entry
  reg [  EVENTS-1:0] entry_bank;
  reg [  EVENTS-1:0] entry_irq;
  reg [  EVENTS-1:0] entry_compound;
  reg [2*EVENTS-1:0] entry_set;
  // verilator lint_off UNUSEDSIGNAL
  reg [        31:0] entry_control;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    for (tag = 0; tag < EVENTS; tag = tag + 1) begin
      entry_control = hdr_table[tag*HDR_W+`DWD_HDR_CONTROL*32+:32];
      entry_bank[tag] = entry_control[`DWD_CTL_BANK];
      entry_irq[tag] = entry_control[`DWD_CTL_IRQ];
      entry_compound[tag] = entry_control[`DWD_CTL_COMPOUND] != 8'd0;
      entry_set[2*tag+:2] = entry_control[`DWD_CTL_SET];
    end
  end

  // ---------------------------------------------------------------------------
  // Unit reports

  wire [FLAGS_W*EVENTS-1:0] tag_flags;
  wire [SPREAD_W*EVENTS-1:0] tag_spread;
  wire report_begin;
  wire report_end;
  wire [TAG_W-1:0] report_tag;
  wire [15:0] report_samples;
  wire report_done;
  wire [TAG_W-1:0] report_done_tag;

  dwd_seq_flags #(
      .UNITS(UNITS)
  ) u_flags (
      .clk               (clk),
      .rst_n             (rst_n),
      .flag_valid_window (flag_valid_window),
      .flag_tag_window   (flag_tag_window),
      .flag_bits_window  (flag_bits_window),
      .flag_valid_beam   (flag_valid_beam),
      .flag_tag_beam     (flag_tag_beam),
      .flag_bits_beam    (flag_bits_beam),
      .spread_count_beam (spread_count_beam),
      .flag_valid_dma    (flag_valid_dma),
      .flag_tag_dma      (flag_tag_dma),
      .flag_bits_dma     (flag_bits_dma),
      .cap_begin         (cap_begin),
      .cap_end           (cap_end),
      .cap_report_tag    (cap_report_tag),
      .cap_end_samples   (cap_end_samples),
      .cap_end_early     (cap_end_early),
      .cap_framing       (cap_framing),
      .lines_done        (lines_done),
      .lines_done_tag    (lines_done_tag),
      .lines_done_err    (lines_done_err),
      .tag_flags         (tag_flags),
      .tag_spread        (tag_spread),
      .out_cap_begin     (report_begin),
      .out_cap_end       (report_end),
      .out_cap_tag       (report_tag),
      .out_cap_samples   (report_samples),
      .out_lines_done    (report_done),
      .out_lines_done_tag(report_done_tag)
  );

  // ---------------------------------------------------------------------------
  // Fire binding

  reg [31:0] fire_count_reg;
  reg [31:0] owed_seq_reg;

  wire debt_zero = fire_debt == 16'd0;
  wire unfired = fire_ptr_reg != alloc_ptr_reg;
  wire bind_ready = unfired || (commit && debt_zero);
  wire fire_bind = tx_fire && ctrl_enable && bind_ready;
  wire fire_owe = tx_fire && ctrl_enable && !bind_ready && !ring_halted;
  wire fire_ignore = tx_fire && !fire_bind && !fire_owe;
  wire fire_counted = fire_bind || fire_owe;
  wire bind_commit = fire_bind && !unfired;
  wire pay_debt = commit && !debt_zero;
  wire bound_ok = unfired ? valid_reg[fire_tag] : commit_ok;
  wire [31:0] fire_number = fire_count_reg + 32'd1;

  // verilator lint_off UNUSEDSIGNAL
  wire [HDR_W-1:0] fire_hdr = hdr_table[fire_tag*HDR_W+:HDR_W];
  wire [31:0] fire_control = fire_hdr[`DWD_HDR_CONTROL*32+:32];
  // verilator lint_on UNUSEDSIGNAL
  wire [31:0] fire_capture = fire_hdr[`DWD_HDR_CAPTURE*32+:32];

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_prev_reg <= 1'b0;
      fire_count_reg <= 32'd0;
      owed_seq_reg <= 32'd0;
      fire_debt <= 16'd0;
    end else begin
      enable_prev_reg <= ctrl_enable;
      if (ring_start) begin
        fire_count_reg <= 32'd0;
        fire_debt <= 16'd0;
      end else begin
        if (fire_counted) begin
          fire_count_reg <= fire_number;
        end
        if (fire_owe && !pay_debt && (fire_debt != 16'hFFFF)) begin
          fire_debt <= fire_debt + 16'd1;
        end else if (!fire_owe && pay_debt) begin
          fire_debt <= fire_debt - 16'd1;
        end
        if (pay_debt) begin
          owed_seq_reg <= owed_seq_reg + 32'd1;
        end else if (fire_owe && debt_zero) begin
          owed_seq_reg <= fire_number;
        end
      end
    end
  end

  // Running capture: the last one started, until a cap_* beat or its own end
  // report closes it
  reg run_live_reg;
  reg [TAG_W-1:0] run_tag_reg;

  wire drop_any;
  reg [TAG_W-1:0] drop_pick;

  // A drop of the running capture's event ends that capture with a beat of its
  // own, sent with the drop. A fire in the same cycle takes the bus and ends
  // the capture anyway, so the drop then sends nothing.
  wire drop_end = drop_any && run_live_reg && (drop_pick == run_tag_reg) && !fire_counted;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_live_reg <= 1'b0;
      run_tag_reg  <= {TAG_W{1'b0}};
    end else if (fire_counted) begin
      run_live_reg <= fire_bind && bound_ok;
      run_tag_reg  <= fire_tag;
    end else if (drop_end || (cap_end && (cap_report_tag == run_tag_reg))) begin
      run_live_reg <= 1'b0;
    end
  end

  // capture context, one cycle after the fire
  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid <= 1'b0;
      cap_start <= 1'b0;
      cap_drop <= 1'b0;
      cap_tag <= {TAG_W{1'b0}};
      cap_offset <= 16'd0;
      cap_length <= 16'd0;
      cap_groups <= 5'd0;
      cap_bank <= 1'b0;
    end else begin
      cap_valid <= fire_counted || drop_end;
      cap_start <= fire_bind && bound_ok;
      cap_drop <= drop_end;
      cap_tag <= fire_counted ? fire_tag : drop_pick;
      cap_offset <= fire_capture[`DWD_CAP_OFFSET];
      cap_length <= fire_capture[`DWD_CAP_LENGTH];
      cap_groups <= fire_control[`DWD_CTL_GROUPS];
      cap_bank <= fire_control[`DWD_CTL_BANK];
    end
  end

  // ---------------------------------------------------------------------------
  // Engine hand-off

  // An abort withdraws an offer that was not taken, and the event is then
  // skipped like one without a capture.
  wire [TAG_W-1:0] offer_tag = evt_ptr_reg[TAG_W-1:0];
  wire offer_fired = evt_ptr_reg != fire_ptr_reg;
  wire offer_live = valid_reg[offer_tag] && !aborted_reg[offer_tag];
  wire offer_take = evt_valid && evt_ready_focus && evt_ready_apod;
  wire offer_skip = offer_fired && !offer_live;

  assign evt_valid = offer_fired && offer_live;
  assign evt_tag   = offer_tag;

  // ---------------------------------------------------------------------------
  // Status write

  wire stat_idle;
  wire stat_done;
  wire [FLAGS_W-1:0] stat_flags;
  wire stat_invalid;
  wire [11:0] head_next;

  wire head_live = live != {PTR_W{1'b0}};
  wire head_invalid = !valid_reg[head_tag] && !missed_reg[head_tag];
  wire head_complete = missed_reg[head_tag] ||
      (head_invalid && (fired_reg[head_tag] || aborted_reg[head_tag])) ||
      (valid_reg[head_tag] && (offered_reg[head_tag] ? done_reg[head_tag] : aborted_reg[head_tag]));
  // A status waits until the hand-off pointer has passed its entry, so that
  // pointer never names a freed entry.
  wire head_passed = evt_ptr_reg != done_ptr_reg;
  wire head_ready = head_live && head_passed && head_complete && !cap_open_reg[head_tag] &&
      !drop_pending_reg[head_tag] && stat_idle;

  dwd_seq_status u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .ring_clear     (ring_clear),
      .ring_size      (ring_size),
      .ring_head      (ring_head),
      .head_next      (head_next),
      .head_ready     (head_ready),
      .head_unit_flags(flags_reg[head_tag]),
      .head_invalid   (head_invalid),
      .head_missed    (missed_reg[head_tag]),
      .head_aborted   (aborted_reg[head_tag]),
      .head_compound  (entry_compound[head_tag]),
      .head_set       (entry_set[2*head_tag+:2]),
      .head_slot      (slot_reg[head_tag]),
      .head_index     (index_reg[head_tag]),
      .head_spread    (spread_reg[head_tag]),
      .head_samples   (samples_reg[head_tag]),
      .head_fire_seq  (fire_seq_reg[head_tag]),
      .stat_idle      (stat_idle),
      .stat_done      (stat_done),
      .stat_flags     (stat_flags),
      .stat_invalid   (stat_invalid),
      .stat_wq_valid  (stat_wq_valid),
      .stat_wq_ready  (stat_wq_ready),
      .stat_wq_addr   (stat_wq_addr),
      .stat_wq_len    (stat_wq_len),
      .stat_wd_valid  (stat_wd_valid),
      .stat_wd_ready  (stat_wd_ready),
      .stat_wd_data   (stat_wd_data),
      .stat_wd_strb   (stat_wd_strb),
      .stat_wd_last   (stat_wd_last),
      .stat_wb_valid  (stat_wb_valid)
  );

  // ---------------------------------------------------------------------------
  // Event table

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg <= {PTR_W{1'b0}};
      fire_ptr_reg  <= {PTR_W{1'b0}};
      evt_ptr_reg   <= {PTR_W{1'b0}};
      done_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      // fetched events that have not fired are dropped at a stop
      if (ring_stop) begin
        alloc_ptr_reg <= fire_ptr_reg;
      end else if (commit) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (ctrl_abort || abort_commit) begin
        fire_ptr_reg <= alloc_ptr_reg + {{(PTR_W - 1) {1'b0}}, commit};
      end else if (fire_bind || pay_debt) begin
        fire_ptr_reg <= fire_ptr_reg + 1'b1;
      end
      if (offer_take || offer_skip) begin
        evt_ptr_reg <= evt_ptr_reg + 1'b1;
      end
      if (stat_done) begin
        done_ptr_reg <= done_ptr_reg + 1'b1;
      end
    end
  end

  wire [33:0] spread_sum[0:EVENTS-1];

  genvar entry;
  generate
    for (entry = 0; entry < EVENTS; entry = entry + 1) begin : g_entry
      wire is_alloc = commit && (alloc_tag == entry);
      wire is_fire = fire_bind && unfired && (fire_tag == entry);
      wire is_abort = ctrl_abort && live_mask[entry];
      wire [FLAGS_W-1:0] new_flags = tag_flags[entry*FLAGS_W+:FLAGS_W];
      assign spread_sum[entry] = {2'b00, spread_reg[entry]} +
          {14'd0, tag_spread[entry*SPREAD_W+:SPREAD_W]};

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[entry] <= 1'b0;
          missed_reg[entry] <= 1'b0;
          fired_reg[entry] <= 1'b0;
          cap_open_reg[entry] <= 1'b0;
          offered_reg[entry] <= 1'b0;
          done_reg[entry] <= 1'b0;
          aborted_reg[entry] <= 1'b0;
          drop_pending_reg[entry] <= 1'b0;
          dropped_reg[entry] <= 1'b0;
          flags_reg[entry] <= {FLAGS_W{1'b0}};
          spread_reg[entry] <= 32'd0;
          samples_reg[entry] <= 16'd0;
          fire_seq_reg[entry] <= 32'd0;
          index_reg[entry] <= 12'd0;
          slot_reg[entry] <= 29'd0;
        end else if (is_alloc) begin
          valid_reg[entry] <= commit_ok && !pay_debt;
          missed_reg[entry] <= pay_debt;
          fired_reg[entry] <= pay_debt || bind_commit;
          cap_open_reg[entry] <= bind_commit && commit_ok;
          offered_reg[entry] <= 1'b0;
          done_reg[entry] <= 1'b0;
          aborted_reg[entry] <= commit_aborted;
          drop_pending_reg[entry] <= 1'b0;
          dropped_reg[entry] <= 1'b0;
          flags_reg[entry] <= {FLAGS_W{1'b0}};
          spread_reg[entry] <= 32'd0;
          samples_reg[entry] <= 16'd0;
          fire_seq_reg[entry] <= pay_debt ? owed_seq_reg : (bind_commit ? fire_number : 32'd0);
          index_reg[entry] <= commit_index;
          slot_reg[entry] <= commit_slot;
        end else begin
          if (is_fire) begin
            fired_reg[entry] <= 1'b1;
            fire_seq_reg[entry] <= fire_number;
          end
          if (is_fire && valid_reg[entry]) begin
            cap_open_reg[entry] <= 1'b1;
          end else if (report_end && (report_tag == entry)) begin
            cap_open_reg[entry] <= 1'b0;
          end
          if (report_end && (report_tag == entry)) begin
            samples_reg[entry] <= report_samples;
          end
          if (offer_take && (offer_tag == entry)) begin
            offered_reg[entry] <= 1'b1;
          end
          if (report_done && (report_done_tag == entry)) begin
            done_reg[entry] <= 1'b1;
          end
          if (is_abort) begin
            aborted_reg[entry] <= 1'b1;
          end
          flags_reg[entry]  <= flags_reg[entry] | new_flags;
          spread_reg[entry] <= spread_sum[entry][32] ? 32'hFFFFFFFF : spread_sum[entry][31:0];

          // drops for overruns and aborts, each tag once
          if (drop_valid && (drop_tag == entry)) begin
            drop_pending_reg[entry] <= 1'b0;
            dropped_reg[entry] <= 1'b1;
          end else if (!dropped_reg[entry] && live_mask[entry] &&
                       (is_abort || new_flags[`DWD_ST_OVERRUN])) begin
            drop_pending_reg[entry] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // drop broadcast
  assign drop_any = |(drop_pending_reg & ~dropped_reg) && !drop_valid;

  always @(*) begin
    drop_pick = {TAG_W{1'b0}};
    for (tag = EVENTS - 1; tag >= 0; tag = tag - 1) begin
      if (drop_pending_reg[tag] && !dropped_reg[tag]) begin
        drop_pick = tag[TAG_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
      drop_tag   <= {TAG_W{1'b0}};
    end else begin
      drop_valid <= drop_any;
      drop_tag   <= drop_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring state, interrupts and counters

  assign ring_running = ctrl_enable && !ring_halted;

  // Spread counts of all tags in one cycle come from at most UNITS reports of
  // 16 bits, so 20 bits hold their sum.
  reg [SPREAD_W-1:0] spread_total;

  always @(*) begin
    spread_total = {SPREAD_W{1'b0}};
    for (tag = 0; tag < EVENTS; tag = tag + 1) begin
      spread_total = spread_total + tag_spread[tag*SPREAD_W+:SPREAD_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_halted <= 1'b0;
      capturing <= 1'b0;
      bank_busy <= 2'b00;
      irq_set <= 5'd0;
      events_done_inc <= 1'b0;
      missed_fire_inc <= 1'b0;
      ignored_fire_inc <= 1'b0;
      overrun_inc <= 1'b0;
      spread_add <= 20'd0;
      range_inc <= 1'b0;
      invalid_inc <= 1'b0;
    end else begin
      if (ring_start || ring_stop || ctrl_abort) begin
        ring_halted <= 1'b0;
      end else if (read_error) begin
        ring_halted <= 1'b1;
      end

      if (report_begin) begin
        capturing <= 1'b1;
      end else if (report_end) begin
        capturing <= 1'b0;
      end

      bank_busy <= {
        |(live_mask & entry_bank) || (fetch_bank_valid && fetch_bank),
        |(live_mask & ~entry_bank) || (fetch_bank_valid && !fetch_bank)
      };

      irq_set <= 5'd0;
      irq_set[IRQ_MISSED_FIRE] <= fire_owe;
      irq_set[IRQ_RING_HALT] <= read_error;
      if (stat_done) begin
        irq_set[IRQ_EVENT_DONE]  <= entry_irq[head_tag];
        irq_set[IRQ_EVENT_ERROR] <= |(stat_flags & ERROR_FLAGS) || stat_wb_err;
        irq_set[IRQ_RING_EMPTY]  <= ctrl_enable && (head_next == ring_tail);
      end

      missed_fire_inc <= fire_owe;
      ignored_fire_inc <= fire_ignore;
      events_done_inc <= stat_done;
      overrun_inc <= stat_done && stat_flags[`DWD_ST_OVERRUN];
      range_inc <= stat_done && stat_flags[`DWD_ST_RANGE];
      invalid_inc <= stat_done && stat_invalid;
      spread_add <= spread_total;
    end
  end

endmodule
