// Dwight-DAS receive beamformer. The top checks the build parameters and
// wires the units: the sequencer and register file, the sample path (ingest,
// channel memory), the delay and weight generators, the window bank, UNITS beam
// units each followed by an IQ demodulator, and the DMA behind the AXI master.

`include "dwd_defs.vh"

module dwd_top #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // sample stream
    input wire [           16*LANES-1:0] s_axis_tdata,
    input wire [`DWD_GROUP_W(LANES)-1:0] s_axis_tuser,
    input wire                           s_axis_tvalid,

    input wire tx_fire,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`DWD_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`DWD_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [`DWD_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // AXI4 master
    output wire [  `DWD_AXI_ID_W-1:0] m_axi_awid,
    output wire [`DWD_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`DWD_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [               15:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `DWD_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [  `DWD_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DWD_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `DWD_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`DWD_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    output wire irq
);

  `include "dwd_build.vh"

  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer EVENTS = `DWD_EVENTS;
  localparam integer FLAGS_W = `DWD_ST_FLAGS_W;
  localparam integer HDR_W = `DWD_HDR_W;
  localparam integer CONTEXT_W = 34;
  localparam integer DELAYS_W = `DWD_DELAY_W * PAIRS;
  localparam integer WEIGHTS_W = `DWD_WEIGHT_W * PAIRS;
  localparam integer WINDOW_W = LANES * `DWD_WINDOW_SAMPLES * `DWD_SAMPLE_W;
  localparam integer LATE_W = LANES * `DWD_WINDOW_SAMPLES;
  localparam integer COEF_ROWS_W = `DWD_FIR_PHASES * `DWD_FIR_TAPS * `DWD_COEF_W;
  localparam integer IQ_COEF_W = 2 * `DWD_IQ_TAPS * `DWD_COEF_W;
  localparam integer SAMPLE_INDEX_W = `DWD_OUTPUT_INDEX_W;
  localparam integer COUNTS_W = SAMPLE_INDEX_W * EVENTS;

  // Build check
  generate
    if (!((LANES == 16 && UNITS == 8) || (LANES == 8 && UNITS == 4))) begin : g_illegal
      dwd_illegal_build_parameters u_illegal ();
    end
  endgenerate

  // Register file and sequencer
  wire                            ctrl_enable;
  wire                            ctrl_abort;
  wire                            ring_clear;
  wire [     `DWD_AXI_ADDR_W-1:0] ring_base;
  wire [                    12:0] ring_size;
  wire [                    11:0] ring_tail;
  wire [                    11:0] ring_head;
  wire                            ring_running;
  wire                            ring_halted;
  wire [                     2:0] events_live;
  wire                            capturing;
  wire [                    15:0] fire_debt;
  wire [                     1:0] bank_busy;
  wire [                     4:0] irq_set;

  wire                            events_done_inc;
  wire                            missed_fire_inc;
  wire                            ignored_fire_inc;
  wire                            overrun_inc;
  wire [                    19:0] spread_add;
  wire                            range_inc;
  wire                            framing_inc;
  wire                            bus_error_read;
  wire                            bus_error_write;
  wire                            invalid_inc;

  // Table bus
  wire                            tbl_valid;
  wire [                     2:0] tbl_table;
  wire                            tbl_bank;
  wire [   `DWD_TABLE_ADDR_W-1:0] tbl_addr;
  wire                            tbl_write;
  wire [                    31:0] tbl_wdata;
  wire                            tbl_ready_ingest;
  wire [                    31:0] tbl_rdata_ingest;
  wire                            tbl_ready_focus;
  wire [                    31:0] tbl_rdata_focus;
  wire                            tbl_ready_apod;
  wire [                    31:0] tbl_rdata_apod;
  wire                            tbl_ready_coef;
  wire [                    31:0] tbl_rdata_coef;
  wire                            tbl_ready_iq;
  wire [                    31:0] tbl_rdata_iq;

  // Capture control and reports
  wire                            cap_valid;
  wire                            cap_start;
  wire                            cap_drop;
  wire [               TAG_W-1:0] cap_tag;
  wire [                    15:0] cap_offset;
  wire [                    15:0] cap_length;
  wire [                     4:0] cap_groups;
  wire                            cap_bank;
  wire                            cap_begin;
  wire                            cap_end;
  wire [               TAG_W-1:0] cap_report_tag;
  wire [                     4:0] cap_report_groups;
  wire [                    15:0] cap_end_samples;
  wire                            cap_end_early;
  wire                            cap_framing;

  // Ingest to channel memory
  wire                            wr_valid;
  wire [             GROUP_W-1:0] wr_group;
  wire [                     8:0] wr_slot;
  wire [               TAG_W-1:0] wr_tag;
  wire [            64*LANES-1:0] wr_data;

  // Refill ports
  wire [               LANES-1:0] rq_valid;
  wire [               LANES-1:0] rq_ready;
  wire [         TAG_W*LANES-1:0] rq_tag;
  wire [       GROUP_W*LANES-1:0] rq_group;
  wire [            16*LANES-1:0] rq_word;
  wire [               LANES-1:0] rs_valid;
  wire [            64*LANES-1:0] rs_data;
  wire [             2*LANES-1:0] rs_status;

  wire [                    15:0] landed_samples;
  wire [               TAG_W-1:0] landed_tag;

  // Events and drops
  wire                            evt_valid;
  wire                            evt_ready_focus;
  wire                            evt_ready_apod;
  wire [               TAG_W-1:0] evt_tag;
  wire                            evt_accept;
  wire                            focus_evt_valid;
  wire                            drop_valid;
  wire [               TAG_W-1:0] drop_tag;

  // Event table reads
  wire [               TAG_W-1:0] focus_hdr_tag;
  wire [               HDR_W-1:0] focus_hdr;
  wire [               TAG_W-1:0] apod_hdr_tag;
  wire [               HDR_W-1:0] apod_hdr;
  // The DMA's header is picked from the hand-off, so its tag is only checked
  // verilator lint_off UNUSEDSIGNAL
  wire [               TAG_W-1:0] dma_hdr_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire [               HDR_W-1:0] dma_hdr;
  wire [             4*HDR_W-1:0] header_table;

  // Event fields per tag
  wire [              EVENTS-1:0] bank_by_tag;
  wire [              EVENTS-1:0] iq_by_tag;
  wire [            3*EVENTS-1:0] decimation_by_tag;
  wire [            COUNTS_W-1:0] count_by_tag;
  wire [           32*EVENTS-1:0] nco_by_tag;
  wire [           16*EVENTS-1:0] gain_by_tag;
  wire [              EVENTS-1:0] virtual_by_tag;

  wire                            focus_beam_rd;
  wire [               TAG_W-1:0] focus_beam_tag;
  wire [              BEAM_W-1:0] focus_beam_index;
  wire [                   159:0] focus_beam_words;
  wire                            apod_beam_rd;
  wire [               TAG_W-1:0] apod_beam_tag;
  wire [              BEAM_W-1:0] apod_beam_index;
  wire [                   159:0] apod_beam_words;
  wire [               TAG_W-1:0] dma_line_tag;
  wire [              BEAM_W-1:0] dma_line_beam;
  wire [     `DWD_AXI_ADDR_W-1:0] dma_line_addr;
  wire                            dma_line_accumulate;

  // Block headers and per-output streams
  wire                            fb_valid;
  wire                            fb_ready;
  wire [           CONTEXT_W-1:0] fb_context;
  wire [            DELAYS_W-1:0] fb_first_delay;
  wire [                    15:0] fb_hold_sample;
  wire                            fc_valid;
  wire                            fc_ready;
  wire [            DELAYS_W-1:0] fc_delay;
  wire                            fc_last;
  wire [                     1:0] fc_tag;
  wire                            ab_valid;
  wire                            ab_ready;
  wire [           CONTEXT_W-1:0] ab_context;
  wire [               PAIRS-1:0] ab_active;
  wire                            ac_valid;
  wire                            ac_ready;
  wire [           WEIGHTS_W-1:0] ac_weight;
  wire [               PAIRS-1:0] ac_zero;
  wire                            ac_last;
  wire [                     1:0] ac_tag;
  wire [ `DWD_WEIGHT_W*UNITS-1:0] ac_tx_weight;

  // Window bank beat
  wire                            ln_valid;
  wire [           CONTEXT_W-1:0] ln_context;
  wire [                     5:0] ln_index;
  wire                            ln_last;
  wire [            WINDOW_W-1:0] ln_window;
  wire [              LATE_W-1:0] ln_late;
  wire [             5*PAIRS-1:0] ln_offset;
  wire [               PAIRS-1:0] ln_over;
  wire [             4*PAIRS-1:0] ln_phase;
  wire [           WEIGHTS_W-1:0] ln_weight;
  wire [               PAIRS-1:0] ln_zero;
  wire [ `DWD_WEIGHT_W*UNITS-1:0] ln_tx_weight;
  wire [               UNITS-1:0] acc_free;

  wire                            flag_valid_window;
  wire [               TAG_W-1:0] flag_tag_window;
  wire [             FLAGS_W-1:0] flag_bits_window;

  wire [         COEF_ROWS_W-1:0] coef_rows;
  wire [           IQ_COEF_W-1:0] iq_coef;

  // Per unit: flags, drain and output streams
  wire [               UNITS-1:0] flag_valid_beam;
  wire [         TAG_W*UNITS-1:0] flag_tag_beam;
  wire [       FLAGS_W*UNITS-1:0] flag_bits_beam;
  wire [            16*UNITS-1:0] spread_count_beam;

  wire [               UNITS-1:0] ot_valid;
  wire [               UNITS-1:0] ot_ready;
  wire [         TAG_W*UNITS-1:0] ot_tag;
  wire [        BEAM_W*UNITS-1:0] ot_beam;
  wire [SAMPLE_INDEX_W*UNITS-1:0] ot_sample;
  wire [               UNITS-1:0] ot_line_last;
  wire [            64*UNITS-1:0] ot_data;

  wire                            flag_valid_dma;
  wire [               TAG_W-1:0] flag_tag_dma;
  wire [             FLAGS_W-1:0] flag_bits_dma;
  wire                            lines_done;
  wire [               TAG_W-1:0] lines_done_tag;
  wire                            lines_done_err;

  // AXI master clients
  wire                            desc_rq_valid;
  wire                            desc_rq_ready;
  wire [     `DWD_AXI_ADDR_W-1:0] desc_rq_addr;
  wire [                     7:0] desc_rq_len;
  wire                            dma_rq_valid;
  wire                            dma_rq_ready;
  wire [     `DWD_AXI_ADDR_W-1:0] dma_rq_addr;
  wire [                     7:0] dma_rq_len;
  wire [                     1:0] rd_valid;
  wire [     `DWD_AXI_DATA_W-1:0] rd_data;
  wire                            rd_last;
  wire                            rd_err;

  wire                            dma_wq_valid;
  wire                            dma_wq_ready;
  wire [     `DWD_AXI_ADDR_W-1:0] dma_wq_addr;
  wire [                     7:0] dma_wq_len;
  wire                            dma_wd_valid;
  wire                            dma_wd_ready;
  wire [     `DWD_AXI_DATA_W-1:0] dma_wd_data;
  wire [                    15:0] dma_wd_strb;
  wire                            dma_wd_last;
  wire                            stat_wq_valid;
  wire                            stat_wq_ready;
  wire [     `DWD_AXI_ADDR_W-1:0] stat_wq_addr;
  wire [                     7:0] stat_wq_len;
  wire                            stat_wd_valid;
  wire                            stat_wd_ready;
  wire [     `DWD_AXI_DATA_W-1:0] stat_wd_data;
  wire [                    15:0] stat_wd_strb;
  wire                            stat_wd_last;
  wire [                     1:0] wb_valid;
  wire                            wb_err;

  // Register file
  dwd_regs #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .ctrl_enable     (ctrl_enable),
      .ctrl_abort      (ctrl_abort),
      .ring_clear      (ring_clear),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_tail       (ring_tail),
      .ring_head       (ring_head),
      .ring_running    (ring_running),
      .ring_halted     (ring_halted),
      .events_live     (events_live),
      .capturing       (capturing),
      .fire_debt       (fire_debt),
      .bank_busy       (bank_busy),
      .irq_set         (irq_set),
      .events_done_inc (events_done_inc),
      .missed_fire_inc (missed_fire_inc),
      .ignored_fire_inc(ignored_fire_inc),
      .overrun_inc     (overrun_inc),
      .spread_add      (spread_add),
      .range_inc       (range_inc),
      .framing_inc     (framing_inc),
      .bus_error_read  (bus_error_read),
      .bus_error_write (bus_error_write),
      .invalid_inc     (invalid_inc),
      .tbl_valid       (tbl_valid),
      .tbl_table       (tbl_table),
      .tbl_bank        (tbl_bank),
      .tbl_addr        (tbl_addr),
      .tbl_write       (tbl_write),
      .tbl_wdata       (tbl_wdata),
      .tbl_ready_ingest(tbl_ready_ingest),
      .tbl_rdata_ingest(tbl_rdata_ingest),
      .tbl_ready_focus (tbl_ready_focus),
      .tbl_rdata_focus (tbl_rdata_focus),
      .tbl_ready_apod  (tbl_ready_apod),
      .tbl_rdata_apod  (tbl_rdata_apod),
      .tbl_ready_coef  (tbl_ready_coef),
      .tbl_rdata_coef  (tbl_rdata_coef),
      .tbl_ready_iq    (tbl_ready_iq),
      .tbl_rdata_iq    (tbl_rdata_iq)
  );

  // Sequencer
  dwd_seq #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_enable        (ctrl_enable),
      .ctrl_abort         (ctrl_abort),
      .ring_clear         (ring_clear),
      .ring_base          (ring_base),
      .ring_size          (ring_size),
      .ring_tail          (ring_tail),
      .ring_head          (ring_head),
      .ring_running       (ring_running),
      .ring_halted        (ring_halted),
      .events_live        (events_live),
      .capturing          (capturing),
      .fire_debt          (fire_debt),
      .bank_busy          (bank_busy),
      .irq_set            (irq_set),
      .events_done_inc    (events_done_inc),
      .missed_fire_inc    (missed_fire_inc),
      .ignored_fire_inc   (ignored_fire_inc),
      .overrun_inc        (overrun_inc),
      .spread_add         (spread_add),
      .range_inc          (range_inc),
      .invalid_inc        (invalid_inc),
      .tx_fire            (tx_fire),
      .cap_valid          (cap_valid),
      .cap_start          (cap_start),
      .cap_drop           (cap_drop),
      .cap_tag            (cap_tag),
      .cap_offset         (cap_offset),
      .cap_length         (cap_length),
      .cap_groups         (cap_groups),
      .cap_bank           (cap_bank),
      .cap_begin          (cap_begin),
      .cap_end            (cap_end),
      .cap_report_tag     (cap_report_tag),
      .cap_end_samples    (cap_end_samples),
      .cap_end_early      (cap_end_early),
      .cap_framing        (cap_framing),
      .evt_valid          (evt_valid),
      .evt_ready_focus    (evt_ready_focus),
      .evt_ready_apod     (evt_ready_apod),
      .evt_tag            (evt_tag),
      .focus_hdr_tag      (focus_hdr_tag),
      .focus_hdr          (focus_hdr),
      .event_headers      (header_table),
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
      .dma_line_accumulate(dma_line_accumulate),
      .flag_valid_window  (flag_valid_window),
      .flag_tag_window    (flag_tag_window),
      .flag_bits_window   (flag_bits_window),
      .flag_valid_beam    (flag_valid_beam),
      .flag_tag_beam      (flag_tag_beam),
      .flag_bits_beam     (flag_bits_beam),
      .spread_count_beam  (spread_count_beam),
      .flag_valid_dma     (flag_valid_dma),
      .flag_tag_dma       (flag_tag_dma),
      .flag_bits_dma      (flag_bits_dma),
      .lines_done         (lines_done),
      .lines_done_tag     (lines_done_tag),
      .lines_done_err     (lines_done_err),
      .drop_valid         (drop_valid),
      .drop_tag           (drop_tag),
      .desc_rq_valid      (desc_rq_valid),
      .desc_rq_ready      (desc_rq_ready),
      .desc_rq_addr       (desc_rq_addr),
      .desc_rq_len        (desc_rq_len),
      .desc_rd_valid      (rd_valid[0]),
      .desc_rd_data       (rd_data),
      .desc_rd_last       (rd_last),
      .desc_rd_err        (rd_err),
      .stat_wq_valid      (stat_wq_valid),
      .stat_wq_ready      (stat_wq_ready),
      .stat_wq_addr       (stat_wq_addr),
      .stat_wq_len        (stat_wq_len),
      .stat_wd_valid      (stat_wd_valid),
      .stat_wd_ready      (stat_wd_ready),
      .stat_wd_data       (stat_wd_data),
      .stat_wd_strb       (stat_wd_strb),
      .stat_wd_last       (stat_wd_last),
      .stat_wb_valid      (wb_valid[1]),
      .stat_wb_err        (wb_err)
  );

  // Event fields. Every reader of the event table but the focus generator
  // takes its fields from these registered copies, so no path runs from the
  // table through a wide multiplexer into a unit. The DMA reads its header
  // only in the cycle after the hand-off, and gets it picked from evt_tag.
  dwd_event_fields u_event_fields (
      .clk              (clk),
      .event_headers    (header_table),
      .bank_by_tag      (bank_by_tag),
      .iq_by_tag        (iq_by_tag),
      .decimation_by_tag(decimation_by_tag),
      .count_by_tag     (count_by_tag),
      .nco_by_tag       (nco_by_tag),
      .gain_by_tag      (gain_by_tag),
      .virtual_by_tag   (virtual_by_tag),
      .apod_tag         (apod_hdr_tag),
      .apod_hdr         (apod_hdr),
      .evt_tag          (evt_tag),
      .dma_hdr          (dma_hdr)
  );

  // Sample path
  dwd_ingest #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tvalid    (s_axis_tvalid),
      .tx_fire          (tx_fire),
      .cap_valid        (cap_valid),
      .cap_start        (cap_start),
      .cap_drop         (cap_drop),
      .cap_tag          (cap_tag),
      .cap_offset       (cap_offset),
      .cap_length       (cap_length),
      .cap_groups       (cap_groups),
      .cap_bank         (cap_bank),
      .tbl_valid        (tbl_valid),
      .tbl_table        (tbl_table),
      .tbl_bank         (tbl_bank),
      .tbl_addr         (tbl_addr),
      .tbl_write        (tbl_write),
      .tbl_wdata        (tbl_wdata),
      .tbl_ready_ingest (tbl_ready_ingest),
      .tbl_rdata_ingest (tbl_rdata_ingest),
      .wr_valid         (wr_valid),
      .wr_group         (wr_group),
      .wr_slot          (wr_slot),
      .wr_tag           (wr_tag),
      .wr_data          (wr_data),
      .cap_begin        (cap_begin),
      .cap_end          (cap_end),
      .cap_report_tag   (cap_report_tag),
      .cap_report_groups(cap_report_groups),
      .cap_end_samples  (cap_end_samples),
      .cap_end_early    (cap_end_early),
      .cap_framing      (cap_framing),
      .framing_beat     (framing_inc)
  );

  dwd_chmem #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_chmem (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_valid         (wr_valid),
      .wr_group         (wr_group),
      .wr_slot          (wr_slot),
      .wr_tag           (wr_tag),
      .wr_data          (wr_data),
      .cap_valid        (cap_valid),
      .cap_start        (cap_start),
      .cap_tag          (cap_tag),
      .cap_begin        (cap_begin),
      .cap_end          (cap_end),
      .cap_report_tag   (cap_report_tag),
      .cap_report_groups(cap_report_groups),
      .cap_end_samples  (cap_end_samples),
      .rq_valid         (rq_valid),
      .rq_ready         (rq_ready),
      .rq_tag           (rq_tag),
      .rq_group         (rq_group),
      .rq_word          (rq_word),
      .rs_valid         (rs_valid),
      .rs_data          (rs_data),
      .rs_status        (rs_status),
      .landed_samples   (landed_samples),
      .landed_tag       (landed_tag),
      .capture_open     ()
  );

  // Delay and weight generators. Both take an event in the same cycle, and
  // the focus generator does not look at the other ready, so its valid is
  // qualified here.
  assign evt_accept      = evt_valid && evt_ready_focus && evt_ready_apod;
  assign focus_evt_valid = evt_valid && evt_ready_apod;

  dwd_focus #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_focus (
      .clk           (clk),
      .rst_n         (rst_n),
      .evt_valid     (focus_evt_valid),
      .evt_ready     (evt_ready_focus),
      .evt_tag       (evt_tag),
      .hdr_tag       (focus_hdr_tag),
      .hdr_words     (focus_hdr),
      .beam_req      (focus_beam_rd),
      .beam_tag      (focus_beam_tag),
      .beam_index    (focus_beam_index),
      .beam_words    (focus_beam_words),
      .tbl_valid     (tbl_valid),
      .tbl_table     (tbl_table),
      .tbl_bank      (tbl_bank),
      .tbl_addr      (tbl_addr),
      .tbl_write     (tbl_write),
      .tbl_wdata     (tbl_wdata),
      .tbl_ready     (tbl_ready_focus),
      .tbl_rdata     (tbl_rdata_focus),
      .fb_valid      (fb_valid),
      .fb_ready      (fb_ready),
      .fb_context    (fb_context),
      .fb_first_delay(fb_first_delay),
      .fb_hold_sample(fb_hold_sample),
      .fc_valid      (fc_valid),
      .fc_ready      (fc_ready),
      .fc_delay      (fc_delay),
      .fc_last       (fc_last),
      .fc_tag        (fc_tag),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag)
  );

  dwd_apod #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_apod (
      .clk            (clk),
      .rst_n          (rst_n),
      .evt_valid      (evt_valid),
      .evt_tag        (evt_tag),
      .evt_ready_focus(evt_ready_focus),
      .evt_ready_apod (evt_ready_apod),
      .hdr_tag        (apod_hdr_tag),
      .hdr_data       (apod_hdr),
      .beam_rd_en     (apod_beam_rd),
      .beam_rd_tag    (apod_beam_tag),
      .beam_rd_beam   (apod_beam_index),
      .beam_rd_data   (apod_beam_words),
      .tbl_valid      (tbl_valid),
      .tbl_table      (tbl_table),
      .tbl_bank       (tbl_bank),
      .tbl_addr       (tbl_addr),
      .tbl_write      (tbl_write),
      .tbl_wdata      (tbl_wdata),
      .tbl_ready_apod (tbl_ready_apod),
      .tbl_rdata_apod (tbl_rdata_apod),
      .drop_valid     (drop_valid),
      .drop_tag       (drop_tag),
      .ab_valid       (ab_valid),
      .ab_ready       (ab_ready),
      .ab_context     (ab_context),
      .ab_active      (ab_active),
      .ac_valid       (ac_valid),
      .ac_ready       (ac_ready),
      .ac_weight      (ac_weight),
      .ac_zero        (ac_zero),
      .ac_last        (ac_last),
      .ac_tag         (ac_tag),
      .ac_tx_weight   (ac_tx_weight)
  );


  // Window bank
  dwd_window_bank #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_window_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .fb_valid         (fb_valid),
      .fb_ready         (fb_ready),
      .fb_context       (fb_context),
      .fb_first_delay   (fb_first_delay),
      .fb_hold_sample   (fb_hold_sample),
      .ab_valid         (ab_valid),
      .ab_ready         (ab_ready),
      .ab_context       (ab_context),
      .ab_active        (ab_active),
      .fc_valid         (fc_valid),
      .fc_ready         (fc_ready),
      .fc_delay         (fc_delay),
      .fc_last          (fc_last),
      .fc_tag           (fc_tag),
      .ac_valid         (ac_valid),
      .ac_ready         (ac_ready),
      .ac_weight        (ac_weight),
      .ac_zero          (ac_zero),
      .ac_last          (ac_last),
      .ac_tag           (ac_tag),
      .ac_tx_weight     (ac_tx_weight),
      .rq_valid         (rq_valid),
      .rq_ready         (rq_ready),
      .rq_tag           (rq_tag),
      .rq_group         (rq_group),
      .rq_word          (rq_word),
      .rs_valid         (rs_valid),
      .rs_data          (rs_data),
      .rs_status        (rs_status),
      .landed_samples   (landed_samples),
      .landed_tag       (landed_tag),
      .cap_valid        (cap_valid),
      .cap_start        (cap_start),
      .cap_tag          (cap_tag),
      .cap_end          (cap_end),
      .cap_report_tag   (cap_report_tag),
      .cap_end_samples  (cap_end_samples),
      .acc_free         (acc_free),
      .ln_valid         (ln_valid),
      .ln_context       (ln_context),
      .ln_index         (ln_index),
      .ln_last          (ln_last),
      .ln_window        (ln_window),
      .ln_late          (ln_late),
      .ln_offset        (ln_offset),
      .ln_over          (ln_over),
      .ln_phase         (ln_phase),
      .ln_weight        (ln_weight),
      .ln_zero          (ln_zero),
      .ln_tx_weight     (ln_tx_weight),
      .drop_valid       (drop_valid),
      .drop_tag         (drop_tag),
      .flag_valid_window(flag_valid_window),
      .flag_tag_window  (flag_tag_window),
      .flag_bits_window (flag_bits_window)
  );

  // Coefficient tables
  dwd_coef_table u_coef_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_valid     (tbl_valid),
      .tbl_table     (tbl_table),
      .tbl_bank      (tbl_bank),
      .tbl_addr      (tbl_addr),
      .tbl_write     (tbl_write),
      .tbl_wdata     (tbl_wdata),
      .tbl_ready_coef(tbl_ready_coef),
      .tbl_rdata_coef(tbl_rdata_coef),
      .ln_tag        (ln_context[TAG_W-1:0]),
      .bank_by_tag   (bank_by_tag),
      .coef_rows     (coef_rows)
  );

  dwd_iq_fir_table u_iq_fir_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_valid   (tbl_valid),
      .tbl_table   (tbl_table),
      .tbl_bank    (tbl_bank),
      .tbl_addr    (tbl_addr),
      .tbl_write   (tbl_write),
      .tbl_wdata   (tbl_wdata),
      .tbl_ready_iq(tbl_ready_iq),
      .tbl_rdata_iq(tbl_rdata_iq),
      .iq_coef     (iq_coef)
  );

  // Beam units and IQ demodulators
  genvar u;
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : g_unit
      wire                      sm_valid;
      wire                      sm_ready;
      wire [         TAG_W-1:0] sm_tag;
      wire [        BEAM_W-1:0] sm_beam;
      wire [SAMPLE_INDEX_W-1:0] sm_sample;
      wire                      sm_line_last;
      wire [    `DWD_SUM_W-1:0] sm_data;

      dwd_beam_unit #(
          .LANES(LANES),
          .UNITS(UNITS),
          .UNIT (u)
      ) u_beam_unit (
          .clk           (clk),
          .rst_n         (rst_n),
          .ln_valid      (ln_valid),
          .ln_context    (ln_context),
          .ln_index      (ln_index),
          .ln_last       (ln_last),
          .ln_window     (ln_window),
          .ln_late       (ln_late),
          .ln_offset     (ln_offset),
          .ln_over       (ln_over),
          .ln_phase      (ln_phase),
          .ln_weight     (ln_weight),
          .ln_zero       (ln_zero),
          .coef_rows     (coef_rows),
          .tx_weight     (ln_tx_weight[`DWD_WEIGHT_W*u+:`DWD_WEIGHT_W]),
          .drop_valid    (drop_valid),
          .drop_tag      (drop_tag),
          .acc_free      (acc_free[u]),
          .count_by_tag  (count_by_tag),
          .virtual_by_tag(virtual_by_tag),
          .m_sm_valid    (sm_valid),
          .m_sm_ready    (sm_ready),
          .m_sm_tag      (sm_tag),
          .m_sm_beam     (sm_beam),
          .m_sm_sample   (sm_sample),
          .m_sm_line_last(sm_line_last),
          .m_sm_data     (sm_data),
          .flag_valid    (flag_valid_beam[u]),
          .flag_tag      (flag_tag_beam[u*TAG_W+:TAG_W]),
          .flag_bits     (flag_bits_beam[u*FLAGS_W+:FLAGS_W]),
          .spread_count  (spread_count_beam[u*16+:16])
      );

      dwd_iq_demod #(
          .LANES(LANES),
          .UNITS(UNITS)
      ) u_iq_demod (
          .clk              (clk),
          .rst_n            (rst_n),
          .s_sm_valid       (sm_valid),
          .s_sm_ready       (sm_ready),
          .s_sm_tag         (sm_tag),
          .s_sm_beam        (sm_beam),
          .s_sm_sample      (sm_sample),
          .s_sm_line_last   (sm_line_last),
          .s_sm_data        (sm_data),
          .iq_by_tag        (iq_by_tag),
          .decimation_by_tag(decimation_by_tag),
          .bank_by_tag      (bank_by_tag),
          .count_by_tag     (count_by_tag),
          .nco_by_tag       (nco_by_tag),
          .gain_by_tag      (gain_by_tag),
          .iq_coef          (iq_coef),
          .drop_valid       (drop_valid),
          .drop_tag         (drop_tag),
          .m_ot_valid       (ot_valid[u]),
          .m_ot_ready       (ot_ready[u]),
          .m_ot_tag         (ot_tag[u*TAG_W+:TAG_W]),
          .m_ot_beam        (ot_beam[u*BEAM_W+:BEAM_W]),
          .m_ot_sample      (ot_sample[u*SAMPLE_INDEX_W+:SAMPLE_INDEX_W]),
          .m_ot_line_last   (ot_line_last[u]),
          .m_ot_data        (ot_data[u*64+:64])
      );
    end
  endgenerate

  // DMA
  dwd_dma #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_ot_valid    (ot_valid),
      .s_ot_ready    (ot_ready),
      .s_ot_tag      (ot_tag),
      .s_ot_beam     (ot_beam),
      .s_ot_sample   (ot_sample),
      .s_ot_line_last(ot_line_last),
      .s_ot_data     (ot_data),
      .evt_accept    (evt_accept),
      .evt_accept_tag(evt_tag),
      .hdr_tag       (dma_hdr_tag),
      .hdr           (dma_hdr),
      .line_tag      (dma_line_tag),
      .line_beam     (dma_line_beam),
      .line_addr     (dma_line_addr),
      .line_accumulate(dma_line_accumulate),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .m_wq_valid    (dma_wq_valid),
      .m_wq_ready    (dma_wq_ready),
      .m_wq_addr     (dma_wq_addr),
      .m_wq_len      (dma_wq_len),
      .m_wd_valid    (dma_wd_valid),
      .m_wd_ready    (dma_wd_ready),
      .m_wd_data     (dma_wd_data),
      .m_wd_strb     (dma_wd_strb),
      .m_wd_last     (dma_wd_last),
      .m_wb_valid    (wb_valid[0]),
      .m_wb_err      (wb_err),
      .m_rq_valid    (dma_rq_valid),
      .m_rq_ready    (dma_rq_ready),
      .m_rq_addr     (dma_rq_addr),
      .m_rq_len      (dma_rq_len),
      .m_rd_valid    (rd_valid[1]),
      .m_rd_data     (rd_data),
      .m_rd_last     (rd_last),
      .m_rd_err      (rd_err),
      .lines_done    (lines_done),
      .lines_done_tag(lines_done_tag),
      .lines_done_err(lines_done_err),
      .flag_valid    (flag_valid_dma),
      .flag_tag      (flag_tag_dma),
      .flag_bits     (flag_bits_dma)
  );

  // AXI master, read clients 0 descriptors and 1 compounding, write clients 0
  // line writes and 1 status writes
  dwd_axi_master u_axi_master (
      .clk            (clk),
      .rst_n          (rst_n),
      .rq_valid       ({dma_rq_valid, desc_rq_valid}),
      .rq_ready       ({dma_rq_ready, desc_rq_ready}),
      .rq_addr        ({dma_rq_addr, desc_rq_addr}),
      .rq_len         ({dma_rq_len, desc_rq_len}),
      .rd_valid       (rd_valid),
      .rd_data        (rd_data),
      .rd_last        (rd_last),
      .rd_err         (rd_err),
      .wq_valid       ({stat_wq_valid, dma_wq_valid}),
      .wq_ready       ({stat_wq_ready, dma_wq_ready}),
      .wq_addr        ({stat_wq_addr, dma_wq_addr}),
      .wq_len         ({stat_wq_len, dma_wq_len}),
      .wd_valid       ({stat_wd_valid, dma_wd_valid}),
      .wd_ready       ({stat_wd_ready, dma_wd_ready}),
      .wd_data        ({stat_wd_data, dma_wd_data}),
      .wd_strb        ({stat_wd_strb, dma_wd_strb}),
      .wd_last        ({stat_wd_last, dma_wd_last}),
      .wb_valid       (wb_valid),
      .wb_err         (wb_err),
      .bus_error_read (bus_error_read),
      .bus_error_write(bus_error_write),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

endmodule
