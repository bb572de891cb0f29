// Control testbench: register file, sequencer and AXI master against a memory
// model, with simple ingest, engine and DMA models around them.
module tb_seq;

  parameter integer LANES = 16;
  parameter integer UNITS = 8;

  localparam integer BEAM_W = (UNITS == 8) ? 5 : 4;
  localparam integer BEAMS_MAX = UNITS * 4;
  localparam integer GROUPS_MAX = (LANES == 16) ? 16 : 8;
  localparam logic [39:0] RING_BASE = 40'h01_2345_6800;
  localparam logic [39:0] LINE_BASE = 40'h02_0000_0000;
  localparam logic [39:0] SCRATCH_BASE = 40'h03_0000_0000;
  localparam integer RING_SIZE = 8;
  localparam integer TIMEOUT = 20000;

  // register offsets
  localparam logic [17:0] ID = 18'h000;
  localparam logic [17:0] BUILD = 18'h004;
  localparam logic [17:0] CTRL = 18'h008;
  localparam logic [17:0] STATUS = 18'h00C;
  localparam logic [17:0] IRQ_STATUS = 18'h010;
  localparam logic [17:0] IRQ_ENABLE = 18'h014;
  localparam logic [17:0] RING_BASE_LO = 18'h018;
  localparam logic [17:0] RING_BASE_HI = 18'h01C;
  localparam logic [17:0] RING_SIZE_REG = 18'h020;
  localparam logic [17:0] RING_HEAD = 18'h024;
  localparam logic [17:0] RING_TAIL = 18'h028;
  localparam logic [17:0] FIRE_DEBT = 18'h02C;
  localparam logic [17:0] EVENTS_DONE = 18'h040;
  localparam logic [17:0] MISSED_FIRES = 18'h044;
  localparam logic [17:0] IGNORED_FIRES = 18'h048;
  localparam logic [17:0] OVERRUNS = 18'h04C;
  localparam logic [17:0] SPREAD_OVERFLOWS = 18'h050;
  localparam logic [17:0] RANGE_EVENTS = 18'h054;
  localparam logic [17:0] FRAMING_ERRORS = 18'h058;
  localparam logic [17:0] BUS_ERRORS = 18'h05C;
  localparam logic [17:0] INVALID_EVENTS = 18'h060;
  localparam logic [17:0] BANK_BUSY = 18'h064;

  // status flags
  localparam logic [10:0] F_DONE = 11'h001;
  localparam logic [10:0] F_INVALID = 11'h002;
  localparam logic [10:0] F_MISSED = 11'h004;
  localparam logic [10:0] F_OVERRUN = 11'h008;
  localparam logic [10:0] F_BUS_ERROR = 11'h010;
  localparam logic [10:0] F_ABORTED = 11'h020;
  localparam logic [10:0] F_FIRE_EARLY = 11'h040;
  localparam logic [10:0] F_RANGE = 11'h080;
  localparam logic [10:0] F_SPREAD = 11'h100;
  localparam logic [10:0] F_BROKEN = 11'h200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DUT signals

  logic                psel = 0;
  logic                penable = 0;
  logic                pwrite = 0;
  logic [        17:0] paddr = 0;
  logic [        31:0] pwdata = 0;
  logic [         3:0] pstrb = 0;
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;

  logic                ctrl_enable;
  logic                ctrl_abort;
  logic                ring_clear;
  logic [        39:0] ring_base;
  logic [        12:0] ring_size;
  logic [        11:0] ring_tail;
  logic [        11:0] ring_head;
  logic                ring_running;
  logic                ring_halted;
  logic [         2:0] events_live;
  logic                capturing;
  logic [        15:0] fire_debt;
  logic [         1:0] bank_busy;
  logic [         4:0] irq_set;
  logic                events_done_inc;
  logic                missed_fire_inc;
  logic                ignored_fire_inc;
  logic                overrun_inc;
  logic [        19:0] spread_add;
  logic                range_inc;
  logic                invalid_inc;
  logic                bus_error_read;
  logic                bus_error_write;
  logic                framing_inc = 0;

  logic                tbl_valid;
  logic [         2:0] tbl_table;
  logic                tbl_bank;
  logic [        10:0] tbl_addr;
  logic                tbl_write;
  logic [        31:0] tbl_wdata;
  logic                tbl_ready_ingest = 0;
  logic                tbl_ready_coef = 0;
  logic                tbl_ready_apod = 0;
  logic [        31:0] tbl_rdata_ingest = 0;
  logic [        31:0] tbl_rdata_coef = 0;
  logic [        31:0] tbl_rdata_apod = 0;

  logic                tx_fire = 0;
  logic                cap_valid;
  logic                cap_start;
  logic                cap_drop;
  logic [         1:0] cap_tag;
  logic [        15:0] cap_offset;
  logic [        15:0] cap_length;
  logic [         4:0] cap_groups;
  logic                cap_bank;
  logic                cap_begin = 0;
  logic                cap_end = 0;
  logic [         1:0] cap_report_tag = 0;
  logic [        15:0] cap_end_samples = 0;
  logic                cap_end_early = 0;
  logic                cap_framing = 0;

  logic                evt_valid;
  logic                evt_ready_focus = 0;
  logic                evt_ready_apod = 0;
  logic [         1:0] evt_tag;

  logic [         1:0] focus_hdr_tag = 0;
  logic [       767:0] focus_hdr;
  logic [         1:0] dma_hdr_tag = 0;
  logic [      3071:0] event_headers;
  wire  [       767:0] dma_hdr = event_headers[dma_hdr_tag*768+:768];
  logic                focus_beam_rd = 0;
  logic [         1:0] focus_beam_tag = 0;
  logic [  BEAM_W-1:0] focus_beam_index = 0;
  logic [       159:0] focus_beam_words;
  logic                apod_beam_rd = 0;
  logic [         1:0] apod_beam_tag = 0;
  logic [  BEAM_W-1:0] apod_beam_index = 0;
  logic [       159:0] apod_beam_words;
  logic [         1:0] dma_line_tag = 0;
  logic [  BEAM_W-1:0] dma_line_beam = 0;
  logic [        39:0] dma_line_addr;
  logic                dma_line_accumulate;

  logic                flag_valid_window = 0;
  logic [         1:0] flag_tag_window = 0;
  logic [        10:0] flag_bits_window = 0;
  logic [   UNITS-1:0] flag_valid_beam = 0;
  logic [ 2*UNITS-1:0] flag_tag_beam = 0;
  logic [11*UNITS-1:0] flag_bits_beam = 0;
  logic [16*UNITS-1:0] spread_count_beam = 0;
  logic                flag_valid_dma = 0;
  logic [         1:0] flag_tag_dma = 0;
  logic [        10:0] flag_bits_dma = 0;
  logic                lines_done = 0;
  logic [         1:0] lines_done_tag = 0;
  logic                lines_done_err = 0;
  logic                drop_valid;
  logic [         1:0] drop_tag;

  // AXI clients
  logic [         1:0] rq_valid;
  logic [         1:0] rq_ready;
  logic [        79:0] rq_addr;
  logic [        15:0] rq_len;
  logic [         1:0] rd_valid;
  logic [       127:0] rd_data;
  logic                rd_last;
  logic                rd_err;
  logic [         1:0] wq_valid;
  logic [         1:0] wq_ready;
  logic [        79:0] wq_addr;
  logic [        15:0] wq_len;
  logic [         1:0] wd_valid;
  logic [         1:0] wd_ready;
  logic [       255:0] wd_data;
  logic [        31:0] wd_strb;
  logic [         1:0] wd_last;
  logic [         1:0] wb_valid;
  logic                wb_err;

  logic                desc_rq_valid;
  logic [        39:0] desc_rq_addr;
  logic [         7:0] desc_rq_len;
  logic                stat_wq_valid;
  logic [        39:0] stat_wq_addr;
  logic [         7:0] stat_wq_len;
  logic                stat_wd_valid;
  logic [       127:0] stat_wd_data;
  logic [        15:0] stat_wd_strb;
  logic                stat_wd_last;

  logic                comp_rq_valid = 0;
  logic [        39:0] comp_rq_addr = 0;
  logic [         7:0] comp_rq_len = 0;
  logic                line_wq_valid = 0;
  logic [        39:0] line_wq_addr = 0;
  logic [         7:0] line_wq_len = 0;
  logic                line_wd_valid = 0;
  logic [       127:0] line_wd_data = 0;
  logic                line_wd_last = 0;

  assign rq_valid = {comp_rq_valid, desc_rq_valid};
  assign rq_addr  = {comp_rq_addr, desc_rq_addr};
  assign rq_len   = {comp_rq_len, desc_rq_len};
  assign wq_valid = {stat_wq_valid, line_wq_valid};
  assign wq_addr  = {stat_wq_addr, line_wq_addr};
  assign wq_len   = {stat_wq_len, line_wq_len};
  assign wd_valid = {stat_wd_valid, line_wd_valid};
  assign wd_data  = {stat_wd_data, line_wd_data};
  assign wd_strb  = {stat_wd_strb, 16'hFFFF};
  assign wd_last  = {stat_wd_last, line_wd_last};

  // AXI port
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready = 0;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready = 0;
  logic [  1:0] bresp = 0;
  logic         bvalid = 0;
  logic         bready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready = 0;
  logic [127:0] rdata = 0;
  logic [  1:0] rresp = 0;
  logic         rlast = 0;
  logic         rvalid = 0;
  logic         rready;

  // ---------------------------------------------------------------------------
  // Units under test

  dwd_regs #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (psel),
      .s_apb_penable   (penable),
      .s_apb_pwrite    (pwrite),
      .s_apb_paddr     (paddr),
      .s_apb_pwdata    (pwdata),
      .s_apb_pstrb     (pstrb),
      .s_apb_pprot     (3'd0),
      .s_apb_prdata    (prdata),
      .s_apb_pready    (pready),
      .s_apb_pslverr   (pslverr),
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
      .tbl_ready_focus (1'b0),
      .tbl_rdata_focus (32'd0),
      .tbl_ready_apod  (tbl_ready_apod),
      .tbl_rdata_apod  (tbl_rdata_apod),
      .tbl_ready_coef  (tbl_ready_coef),
      .tbl_rdata_coef  (tbl_rdata_coef),
      .tbl_ready_iq    (1'b0),
      .tbl_rdata_iq    (32'd0)
  );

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
      .event_headers      (event_headers),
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
      .desc_rq_ready      (rq_ready[0]),
      .desc_rq_addr       (desc_rq_addr),
      .desc_rq_len        (desc_rq_len),
      .desc_rd_valid      (rd_valid[0]),
      .desc_rd_data       (rd_data),
      .desc_rd_last       (rd_last),
      .desc_rd_err        (rd_err),
      .stat_wq_valid      (stat_wq_valid),
      .stat_wq_ready      (wq_ready[1]),
      .stat_wq_addr       (stat_wq_addr),
      .stat_wq_len        (stat_wq_len),
      .stat_wd_valid      (stat_wd_valid),
      .stat_wd_ready      (wd_ready[1]),
      .stat_wd_data       (stat_wd_data),
      .stat_wd_strb       (stat_wd_strb),
      .stat_wd_last       (stat_wd_last),
      .stat_wb_valid      (wb_valid[1]),
      .stat_wb_err        (wb_err)
  );

  dwd_axi_master u_axi (
      .clk            (clk),
      .rst_n          (rst_n),
      .rq_valid       (rq_valid),
      .rq_ready       (rq_ready),
      .rq_addr        (rq_addr),
      .rq_len         (rq_len),
      .rd_valid       (rd_valid),
      .rd_data        (rd_data),
      .rd_last        (rd_last),
      .rd_err         (rd_err),
      .wq_valid       (wq_valid),
      .wq_ready       (wq_ready),
      .wq_addr        (wq_addr),
      .wq_len         (wq_len),
      .wd_valid       (wd_valid),
      .wd_ready       (wd_ready),
      .wd_data        (wd_data),
      .wd_strb        (wd_strb),
      .wd_last        (wd_last),
      .wb_valid       (wb_valid),
      .wb_err         (wb_err),
      .bus_error_read (bus_error_read),
      .bus_error_write(bus_error_write),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (4'd0),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (4'd0),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready)
  );

  // ---------------------------------------------------------------------------
  // Memory model with random handshakes and an error window for reads. A read
  // beat at read_hold_at is held back until the address changes, and
  // read_steady sends a beat every cycle.

  logic [127:0] mem[longint];
  logic [39:0] read_error_base = 40'hFF_FFFF_F800;
  logic [39:0] read_hold_at = 40'hFF_FFFF_FFFF;
  bit read_held = 0;
  bit read_steady = 0;
  logic write_error = 0;

  // AWREADY is random, held low or held high
  localparam integer AW_RANDOM = 0;
  localparam integer AW_STALL = 1;
  localparam integer AW_OPEN = 2;
  int aw_mode = AW_RANDOM;

  function automatic logic [127:0] mem_line(input logic [39:0] addr);
    longint key = longint'(addr >> 4);
    return mem.exists(key) ? mem[key] : 128'd0;
  endfunction

  function automatic void mem_put32(input logic [39:0] addr, input logic [31:0] value);
    longint key = longint'(addr >> 4);
    logic [127:0] line = mem_line(addr);
    line[addr[3:2]*32+:32] = value;
    mem[key] = line;
  endfunction

  function automatic logic [31:0] mem_get32(input logic [39:0] addr);
    logic [127:0] line = mem_line(addr);
    return line[addr[3:2]*32+:32];
  endfunction

  typedef struct {
    logic [39:0] addr;
    int len;
  } burst_t;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  int b_delay_queue[$];
  int read_beat = 0;
  int write_beat = 0;
  int outstanding_reads = 0;
  int outstanding_writes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 0;
      awready <= 0;
      wready  <= 0;
      rvalid  <= 0;
      bvalid  <= 0;
      ar_queue.delete();
      aw_queue.delete();
      b_delay_queue.delete();
      read_beat  = 0;
      write_beat = 0;
    end else begin
      // read address
      if (arvalid && arready) begin
        burst_t b;
        b.addr = araddr;
        b.len  = arlen + 1;
        ar_queue.push_back(b);
        check(arsize == 3'd4 && arburst == 2'b01 && arcache == 4'b0011 && arid == 0,
              "AR attributes");
        check((araddr[11:0] + (arlen + 1) * 16) <= 4096, "AR within 4 KiB");
      end
      arready <= ($urandom % 4) != 0;

      // read data
      if (rvalid && rready) begin
        read_beat = read_beat + 1;
        if (read_beat == ar_queue[0].len) begin
          void'(ar_queue.pop_front());
          read_beat = 0;
        end
      end
      read_held = 0;
      if (ar_queue.size() > 0) begin
        logic [39:0] beat_addr;
        bit send;
        beat_addr = ar_queue[0].addr + 40'(read_beat * 16);
        read_held = (beat_addr == read_hold_at) && !(rvalid && !rready);
        send = (rvalid && !rready) || (!read_held && (read_steady || ($urandom % 3) != 0));
        rvalid <= send;
        if (send) begin
          rdata <= mem_line(beat_addr);
          rlast <= (read_beat == ar_queue[0].len - 1);
          rresp <= ((ar_queue[0].addr & ~40'h7FF) == read_error_base) ? 2'b10 : 2'b00;
        end
      end else begin
        rvalid <= 0;
      end

      // write address and data
      if (awvalid && awready) begin
        burst_t b;
        b.addr = awaddr;
        b.len  = awlen + 1;
        aw_queue.push_back(b);
        check(awsize == 3'd4 && awburst == 2'b01 && awcache == 4'b0011 && awid == 0,
              "AW attributes");
      end
      awready <= (($urandom % 4) != 0 || aw_mode == AW_OPEN) && aw_mode != AW_STALL;
      if (wvalid && wready) begin
        check(aw_queue.size() > 0, "W after its AW");
        if (aw_queue.size() > 0) begin
          logic [ 39:0] beat_addr;
          logic [127:0] line;
          beat_addr = aw_queue[0].addr + 40'(write_beat * 16);
          line = mem_line(beat_addr);
          for (int i = 0; i < 16; i++) if (wstrb[i]) line[i*8+:8] = wdata[i*8+:8];
          mem[longint'(beat_addr>>4)] = line;
          check(wlast == (write_beat == aw_queue[0].len - 1), "WLAST on the last beat");
          write_beat = write_beat + 1;
          if (wlast) begin
            void'(aw_queue.pop_front());
            write_beat = 0;
            b_delay_queue.push_back(2 + $urandom % 6);
          end
        end
      end
      wready <= ($urandom % 4) != 0;

      // write responses
      if (bvalid && bready) bvalid <= 0;
      if (b_delay_queue.size() > 0) begin
        if (b_delay_queue[0] > 0) b_delay_queue[0] = b_delay_queue[0] - 1;
        else if (!bvalid || bready) begin
          void'(b_delay_queue.pop_front());
          bvalid <= 1;
          bresp  <= write_error ? 2'b10 : 2'b00;
        end
      end
    end
  end

  // outstanding bursts seen at the port
  always @(posedge clk) begin
    if (rst_n) begin
      outstanding_reads  = outstanding_reads + (arvalid && arready) - (rvalid && rready && rlast);
      outstanding_writes = outstanding_writes + (awvalid && awready) - (bvalid && bready);
      check(outstanding_reads <= 8 && outstanding_writes <= 8, "outstanding bursts");
    end
  end

  // ---------------------------------------------------------------------------
  // Ingest model: one sample per cycle, ends at the length or at any cap_*
  // beat, like the ingest, which has no drop input

  int cap_active = 0;
  logic [1:0] cap_active_tag;
  int cap_count;
  int cap_length_now;
  int cap_samples[int];
  int cap_starts = 0;
  int cap_ends_only = 0;
  int cap_latest_tag;
  bit cap_begin_pending = 0;
  bit fire_before = 0;
  int drop_ends = 0;
  int abort_count = -1;

  always @(posedge clk) begin
    cap_begin <= 0;
    cap_end <= 0;
    cap_end_early <= 0;
    fire_before <= tx_fire;
    if (rst_n) begin
      // A beat that answers no fire ends the running capture of a dropped event
      if (cap_valid) check(cap_drop == !fire_before, "drop mark on a capture beat");
      if (cap_valid && !fire_before) begin
        drop_ends++;
        check(!cap_start && drop_valid && drop_tag == cap_tag,
              "capture end only with the drop of its tag");
        check(!cap_active || cap_active_tag == cap_tag, "a drop ends only its own capture");
      end
      if (ctrl_abort) abort_count = cap_active ? cap_count : -1;
      if (cap_active && cap_begin_pending) begin
        cap_begin <= 1;
        cap_report_tag <= cap_active_tag;
        cap_begin_pending = 0;
      end else if (cap_active) begin
        cap_count++;
        if (cap_count == cap_length_now || cap_valid) begin
          cap_end <= 1;
          cap_report_tag <= cap_active_tag;
          cap_end_samples <= 16'(cap_count);
          cap_end_early <= cap_valid && !cap_drop && cap_count != cap_length_now;
          cap_samples[cap_active_tag] = cap_count;
          cap_active = 0;
        end
      end
      if (cap_valid) begin
        if (cap_start) begin
          cap_starts++;
          check(
              cap_offset == 5 && cap_groups == 4 && cap_bank == 0 &&
                (cap_length == 20 || cap_length == 200),
              "capture context");
          check(!cap_active, "capture ended before the next starts");
          cap_active = 1;
          cap_active_tag = cap_tag;
          cap_count = 0;
          cap_length_now = cap_length;
          cap_begin_pending = 1;
          cap_latest_tag = cap_tag;
        end else begin
          cap_ends_only++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine and DMA model: takes events, checks the table ports, writes one
  // burst to the line of beam 0 and reports lines_done

  typedef struct {
    int index;
    int beams;
    logic [31:0] control;
    logic [39:0] line0;
    logic [159:0] beam0;
    logic [31:0] accumulate;
  } expect_t;

  expect_t offer_expect[$];
  int line_checks = 0;
  int taken_tags[$];
  int taken_count = 0;
  int drops_seen = 0;
  bit dropped_tag[4];
  bit engine_stall = 0;
  int dma_delay = 30;
  bit line_error;
  bit hog_line = 0;
  bit hog_granted = 0;
  localparam logic [39:0] HOG_ADDR = LINE_BASE + 40'h0F00_0000;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_valid && evt_ready_focus && evt_ready_apod) begin
        taken_tags.push_back(evt_tag);
        taken_count++;
        dropped_tag[evt_tag] = 0;
      end
      evt_ready_focus <= ($urandom % 3) != 0;
      evt_ready_apod  <= ($urandom % 3) != 0;
      if (drop_valid) begin
        drops_seen++;
        dropped_tag[drop_tag] = 1;
      end
    end
  end

  // line client handshakes, driven at the falling edge
  task automatic line_request(input logic [39:0] addr, input logic [7:0] len);
    line_wq_valid = 1;
    line_wq_addr  = addr;
    line_wq_len   = len;
    #1;
    while (!wq_ready[0]) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    line_wq_valid = 0;
  endtask

  task automatic line_beat(input logic [127:0] data, input bit last);
    line_wd_valid = 1;
    line_wd_data  = data;
    line_wd_last  = last;
    #1;
    while (!wd_ready[0]) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  initial begin : dma_model
    forever begin
      int tag;
      expect_t exp;
      wait (taken_tags.size() > 0);
      tag = taken_tags.pop_front();
      check(offer_expect.size() > 0, "event offered that was not expected");
      if (offer_expect.size() > 0) exp = offer_expect.pop_front();
      @(negedge clk);
      dma_hdr_tag = 2'(tag);
      dma_line_tag = 2'(tag);
      dma_line_beam = 0;
      focus_beam_tag = 2'(tag);
      focus_beam_index = 0;
      focus_beam_rd = 1;
      apod_beam_tag = 2'(tag);
      apod_beam_index = 0;
      apod_beam_rd = 1;
      #1;
      check(dma_hdr[31:0] == exp.control, $sformatf("header port of ring index %0d", exp.index));
      check(dma_line_addr == exp.line0, $sformatf("line address of ring index %0d", exp.index));
      @(negedge clk);
      focus_beam_rd = 0;
      apod_beam_rd  = 0;
      check(focus_beam_words == exp.beam0 && apod_beam_words == exp.beam0, $sformatf(
            "beam entry of ring index %0d", exp.index));

      // line address and write or accumulate of every beam, one beam per
      // cycle inside the usual delay
      for (int beam = 0; beam < exp.beams; beam++) begin
        dma_line_beam = BEAM_W'(beam);
        #1;
        line_checks++;
        check(dma_line_addr == line_addr(exp.index, beam), $sformatf(
              "line address of beam %0d of ring index %0d", beam, exp.index));
        check(dma_line_accumulate == exp.accumulate[beam], $sformatf(
              "beam %0d of ring index %0d %s",
              beam,
              exp.index,
              exp.accumulate[beam] ? "accumulates" : "writes"
              ));
        @(negedge clk);
      end
      dma_line_beam = 0;
      repeat (dma_delay - exp.beams) @(negedge clk);
      while (engine_stall && !dropped_tag[tag]) @(negedge clk);
      line_error = 0;
      if (!dropped_tag[tag]) begin
        line_request(exp.line0, 1);
        for (int beat = 0; beat < 2; beat++) begin
          line_beat({4{exp.index[7:0], 8'(beat), 16'hC0DE}}, beat == 1);
        end
        line_wd_valid = 0;
        line_wd_last  = 0;
        while (!wb_valid[0]) @(negedge clk);
        line_error = wb_err;
      end

      // With hog_line, a burst of a later line is granted with AWREADY held
      // low just before lines_done, so the status write waits behind it
      if (hog_line) begin
        aw_mode = AW_STALL;
        line_request(HOG_ADDR, 0);
        hog_granted = 1;
        repeat (4) @(negedge clk);
      end

      @(negedge clk);
      lines_done = 1;
      lines_done_tag = 2'(tag);
      lines_done_err = line_error;
      @(negedge clk);
      lines_done = 0;
      lines_done_err = 0;

      if (hog_line) begin
        line_beat({4{32'h0B0B_0000}}, 1);
        line_wd_valid = 0;
        line_wd_last  = 0;
        while (!wb_valid[0]) @(negedge clk);
        hog_line = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compounding read client: background reads of a scratch region, checked

  int comp_reads = 0;
  bit comp_pause = 0;

  initial begin : comp_client
    logic [39:0] addr;
    int len;
    wait (rst_n);
    forever begin
      repeat ($urandom % 40) @(negedge clk);
      while (comp_pause) @(negedge clk);
      addr = SCRATCH_BASE + 40'(($urandom % 64) * 16);
      len  = 1 + $urandom % 4;
      @(negedge clk);
      comp_rq_valid = 1;
      comp_rq_addr  = addr;
      comp_rq_len   = 8'(len - 1);
      #1;
      while (!rq_ready[1]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      comp_rq_valid = 0;
      for (int beat = 0; beat < len; beat++) begin
        while (!rd_valid[1]) @(negedge clk);
        check(rd_data == mem_line(addr + 40'(beat * 16)), "compounding read data");
        check(rd_last == (beat == len - 1), "compounding read last");
        @(negedge clk);
      end
      comp_reads++;
    end
  end

  // ---------------------------------------------------------------------------
  // Table owners: coefficient table and ingest (trims and saturation counters)

  logic [31:0] coef_store[int];
  logic [31:0] tx_window_store[int];
  logic [2:0] last_table;
  logic last_bank;
  logic [10:0] last_word;
  bit last_write;

  always @(posedge clk) begin
    tbl_ready_coef   <= 0;
    tbl_ready_ingest <= 0;
    tbl_ready_apod   <= 0;
    if (tbl_valid) begin
      last_table = tbl_table;
      last_bank  = tbl_bank;
      last_word  = tbl_addr;
      last_write = tbl_write;
    end
    if (tbl_valid && !tbl_ready_coef && !tbl_ready_ingest && !tbl_ready_apod &&
        ($urandom % 3 == 0)) begin
      if (tbl_table == 3'd6) begin
        tbl_ready_apod <= 1;
        if (tbl_write) tx_window_store[{tbl_bank, tbl_addr}] = tbl_wdata;
        tbl_rdata_apod <= tx_window_store.exists(
            {tbl_bank, tbl_addr}
        ) ? tx_window_store[{tbl_bank, tbl_addr}] : 32'd0;
      end else if (tbl_table == 3'd2) begin
        tbl_ready_coef <= 1;
        if (tbl_write) coef_store[{tbl_bank, tbl_addr}] = tbl_wdata;
        tbl_rdata_coef <= coef_store.exists(
            {tbl_bank, tbl_addr}
        ) ? coef_store[{tbl_bank, tbl_addr}] : 32'd0;
      end else begin
        tbl_ready_ingest <= 1;
        tbl_rdata_ingest <= {13'd0, tbl_table, 5'd0, tbl_addr};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers

  task automatic apb(input bit write, input logic [17:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata_out, output bit err);
    int wait_cycles = 0;
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'd0;
    @(negedge clk);
    penable = 1;
    forever begin
      @(negedge clk);
      if (pready) break;
      wait_cycles++;
      if (wait_cycles > 32) begin
        check(0, "APB access completes within 32 cycles");
        break;
      end
    end
    rdata_out = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic reg_write(input logic [17:0] addr, input logic [31:0] data,
                           input bit expect_err = 0, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    apb(1, addr, data, strb, unused, err);
    check(err == expect_err, $sformatf("write 0x%05h pslverr %0d", addr, err));
  endtask

  task automatic reg_read(input logic [17:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    bit err;
    apb(0, addr, 0, 0, data, err);
    check(err == expect_err, $sformatf("read 0x%05h pslverr %0d", addr, err));
  endtask

  task automatic reg_expect(input logic [17:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = 32'hFFFFFFFF);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (value & mask), $sformatf(
          "register 0x%05h reads 0x%08h, expected 0x%08h", addr, data, value));
  endtask

  task automatic fire();
    @(negedge clk);
    tx_fire = 1;
    @(negedge clk);
    tx_fire = 0;
  endtask

  task automatic wait_head(input int target);
    int cycles = 0;
    while (ring_head != target && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    check(ring_head == target, $sformatf("head reaches %0d", target));
  endtask

  task automatic wait_live(input int target);
    int cycles = 0;
    while (events_live != target && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    check(events_live == target, $sformatf("live events reach %0d", target));
  endtask

  // Live counts a fetch in progress, so give the last fetch time to finish.
  task automatic wait_fetched(input int target);
    wait_live(target);
    repeat (150) @(negedge clk);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Descriptors and expected status records

  logic [31:0] control_of[int];
  logic [127:0] expected_status[int];
  int beams_of[int];
  logic [159:0] beam0_of[int];
  logic [31:0] accumulate_of[int];

  function automatic logic [39:0] slot_addr(input int index);
    return RING_BASE + 40'(index) * 2048;
  endfunction

  function automatic logic [39:0] line_addr(input int index, input int beam);
    return LINE_BASE + 40'(index) * 40'h10000 + 40'(beam) * 40'h1000;
  endfunction

  function automatic logic [159:0] beam_words(input int index, input int beam, input int sin,
                                              input int cos);
    logic [159:0] words;
    words[31:0] = 32'h0001_0000 + index * 16 + beam;
    words[63:32] = 32'h0002_0000 + index * 16 + beam;
    words[95:64] = {16'(cos), 16'(sin)};
    words[127:96] = 32'h0003_0000 + beam;
    words[159:128] = 32'h0000_0100 + beam;
    return words;
  endfunction

  typedef struct {
    int beams;
    int groups;
    int tx_model;
    int bank;
    bit irq_bit;
    int compound;
    int length;
    int cycles;
    int scale;
    int slope;
    int tx_sin;
    int tx_cos;
    int beam_sin;
    int beam_cos;
    bit misalign;
    // one beam with a direction of its own, none when negative
    int odd_beam;
    int odd_sin;
    int odd_cos;
    // transmit model 3 words and beam MODE words, left as junk when clear
    bit rtb_fields;
    int lines;
    int focus;
    int zone;
    bit per_beam;
    int set;
    logic [31:0] modes;
  } desc_t;

  function automatic desc_t good_desc();
    desc_t d;
    d.beams = UNITS + 1;
    d.groups = 4;
    d.tx_model = 1;
    d.bank = 0;
    d.irq_bit = 1;
    d.compound = 0;
    d.length = 20;
    d.cycles = 8;
    d.scale = 'h10000;
    d.slope = 'h4000;
    d.tx_sin = -1000;
    d.tx_cos = 'h7000;
    d.beam_sin = 23170;
    d.beam_cos = 'h7000;
    d.misalign = 0;
    d.odd_beam = -1;
    d.odd_sin = 0;
    d.odd_cos = 0;
    d.rtb_fields = 0;
    d.lines = 0;
    d.focus = 0;
    d.zone = 0;
    d.per_beam = 0;
    d.set = 0;
    d.modes = 0;
    return d;
  endfunction

  // A valid model 3 event: transmit straight down, beams parallel to it,
  // 16 lines, focus at 30 mm and a zone of 7.2 mm
  function automatic desc_t virtual_desc();
    desc_t d = good_desc();
    d.tx_model = 3;
    d.tx_sin = 0;
    d.tx_cos = 32767;
    d.beam_sin = 0;
    d.beam_cos = 32767;
    d.rtb_fields = 1;
    d.lines = 16;
    d.focus = 30 * 4096;
    d.zone = 29491;
    return d;
  endfunction

  function automatic int beam_sin_of(input desc_t d, input int beam);
    return (beam == d.odd_beam) ? d.odd_sin : d.beam_sin;
  endfunction

  function automatic int beam_cos_of(input desc_t d, input int beam);
    return (beam == d.odd_beam) ? d.odd_cos : d.beam_cos;
  endfunction

  // Validation as the interface states it, written apart from the RTL
  function automatic bit descriptor_valid(input desc_t d);
    int passes = (d.beams + UNITS - 1) / UNITS;
    bit ok = d.beams >= 1 && d.beams <= BEAMS_MAX && d.groups >= 1 && d.groups <= GROUPS_MAX &&
        d.tx_model <= 3 && d.length >= 1 && d.cycles >= 8 && d.cycles <= 48 &&
        d.groups * passes <= d.cycles && d.scale != 0 && d.slope != 0 && !d.misalign &&
        d.tx_sin >= -23170 && d.tx_sin <= 23170;
    for (int b = 0; b < d.beams && b < BEAMS_MAX; b++) begin
      ok = ok && beam_sin_of(d, b) >= -23170 && beam_sin_of(d, b) <= 23170;
    end
    if (d.tx_model == 3) begin
      longint us = longint'(d.tx_sin);
      longint uc = longint'(d.tx_cos);
      ok = ok && d.lines >= 1 && d.lines <= 32 && (d.focus % (1 << 20)) != 0 &&
          (d.zone % (1 << 20)) != 0 && us * us + uc * uc <= (longint'(1) << 30);
      for (int b = 0; b < d.beams && b < BEAMS_MAX; b++) begin
        longint ds = longint'(beam_sin_of(d, b));
        longint dc = longint'(beam_cos_of(d, b));
        ok = ok && ds * ds + dc * dc <= (longint'(1) << 30) && ds * us + dc * uc >= 1063283884;
      end
    end
    return ok;
  endfunction

  task automatic put_desc(input int index, input desc_t d);
    logic [39:0] slot = slot_addr(index);
    logic [31:0] control;
    control = 32'(d.beams) | (32'(d.groups) << 6) | (32'(d.tx_model) << 11) |
        (32'(d.bank) << 14) | (32'(d.irq_bit) << 15) | (32'd3 << 16) | (32'(d.per_beam) << 19) |
        (32'(d.set) << 20) | (32'(d.compound) << 24);
    control_of[index] = control;
    beams_of[index] = d.beams;
    beam0_of[index] = beam_words(index, 0, beam_sin_of(d, 0), beam_cos_of(d, 0));
    for (int b = 0; b < 32; b++) begin
      accumulate_of[index][b] = d.per_beam ? d.modes[b] : (d.compound != 0);
    end
    for (int w = 0; w < 512; w++) mem_put32(slot + 40'(w * 4), 32'hDEAD_0000 + w);
    mem_put32(slot + 0, control);
    mem_put32(slot + 4, 32'(d.length) << 16 | 32'd5);
    mem_put32(slot + 8, 32'd511);
    mem_put32(slot + 12, 32'(d.cycles) | (32'd7 << 16));
    mem_put32(slot + 16, 32'(d.scale));
    mem_put32(slot + 20, {16'(d.tx_cos), 16'(d.tx_sin)});
    mem_put32(slot + 44, {16'h0, 16'(d.slope)});
    if (d.rtb_fields) begin
      mem_put32(slot + 60, 32'(d.focus));
      mem_put32(slot + 64, 32'(d.zone));
      mem_put32(slot + 68, (32'(d.lines) << 16) | 32'h2AAB);
      mem_put32(slot + 72, 32'h0000_0800);
      mem_put32(slot + 76, 32'h0000_04CD);
      mem_put32(slot + 80, 32'h0000_1000);
    end
    for (int b = 0; b < BEAMS_MAX; b++) begin
      logic [159:0] words = beam_words(index, b, beam_sin_of(d, b), beam_cos_of(d, b));
      logic [ 39:0] line = line_addr(index, b) + ((d.misalign && b == 1) ? 40'd8 : 40'd0);
      for (int w = 0; w < 5; w++) mem_put32(slot + 40'(128 + 32 * b + 4 * w), words[w*32+:32]);
      mem_put32(slot + 40'(128 + 32 * b + 20), line[31:0]);
      mem_put32(slot + 40'(128 + 32 * b + 24), {24'hABCDEF, line[39:32]});
      if (d.rtb_fields) begin
        mem_put32(slot + 40'(128 + 32 * b + 28), 32'h5A5A_0000 | (32'(b) << 4) | 32'(d.modes[b]));
      end
    end
  endtask

  // A fire that binds to a valid event is expected on the engine side.
  task automatic expect_offer(input int index);
    expect_t e;
    e.index = index;
    e.beams = beams_of[index];
    e.control = control_of[index];
    e.line0 = line_addr(index, 0);
    e.beam0 = beam0_of[index];
    e.accumulate = accumulate_of[index];
    offer_expect.push_back(e);
  endtask

  task automatic expect_status(input int index, input logic [10:0] flags, input int spread,
                               input int samples, input int fire_number);
    expected_status[index] = {
      32'(fire_number), 32'(samples), 32'(spread), 4'd0, 12'(index), 5'd0, flags | F_DONE
    };
  endtask

  task automatic check_status(input int index);
    logic [127:0] got = mem_line(slot_addr(index) + 40'h70);
    check(got == expected_status[index], $sformatf(
          "status of slot %0d: got %032h expected %032h", index, got, expected_status[index]));
  endtask

  task automatic check_unwritten(input int index);
    check(mem_get32(slot_addr(index) + 40'h70) == 32'hDEAD_001C, $sformatf(
          "status of slot %0d not written", index));
  endtask

  // Cycles of each commit and abort, and the slots whose fetch began, for the
  // cases that abort next to a fetch
  longint cycle_now = 0;
  longint abort_cycle = -1;
  longint commit_cycle[int];
  int fetch_slots[$];
  bit header_waiting = 0;

  // Cycles of each abort write's completion, each status write's hand-off to
  // the master, the grant of the held burst and the first AWVALID of each
  // status write, by slot
  longint abort_apb_cycle = -1;
  longint handoff_cycle = -1;
  longint hog_grant_cycle = -1;
  longint first_aw_cycle[int];
  int status_aws[int];
  bit stat_wq_before = 0;
  bit aw_waiting = 0;

  always @(posedge clk) begin
    cycle_now++;
    if (rst_n) begin
      if (psel && penable && pready && pwrite && (paddr == CTRL) && pwdata[1]) begin
        abort_apb_cycle = cycle_now;
      end
      if (stat_wq_valid && !stat_wq_before) handoff_cycle = cycle_now;
      if (line_wq_valid && wq_ready[0] && (line_wq_addr == HOG_ADDR)) hog_grant_cycle = cycle_now;
      stat_wq_before = stat_wq_valid;
      if (awvalid && !aw_waiting && (awaddr[10:0] == 11'h070) && (awaddr >= RING_BASE) &&
          (awaddr < RING_BASE + 40'(RING_SIZE * 2048))) begin
        int slot;
        slot = int'((awaddr - RING_BASE) >> 11);
        first_aw_cycle[slot] = cycle_now;
        status_aws[slot] = status_aws.exists(slot) ? status_aws[slot] + 1 : 1;
      end
      aw_waiting = awvalid && !awready;
      if (ctrl_abort) abort_cycle = cycle_now;
      if (u_seq.u_fetch.commit) commit_cycle[int'(u_seq.u_fetch.commit_index)] = cycle_now;
      if (desc_rq_valid && (desc_rq_addr[10:0] == 11'd0) && !header_waiting) begin
        fetch_slots.push_back(int'((desc_rq_addr - RING_BASE) >> 11));
      end
      header_waiting = desc_rq_valid && (desc_rq_addr[10:0] == 11'd0) && !rq_ready[0];
    end
  end

  task automatic wait_read_held();
    int cycles = 0;
    while (!read_held && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    check(read_held, $sformatf("descriptor read held at %h", read_hold_at));
  endtask

  // event trace with +trace
  always @(posedge clk) begin
    if ($test$plusargs("trace") && rst_n) begin
      if (tx_fire) $display("[%0t] fire", $time);
      if (cap_valid) $display("[%0t] cap_valid start %0d tag %0d", $time, cap_start, cap_tag);
      if (cap_begin) $display("[%0t] cap_begin tag %0d", $time, cap_report_tag);
      if (cap_end)
        $display("[%0t] cap_end tag %0d samples %0d", $time, cap_report_tag, cap_end_samples);
      if (evt_valid && evt_ready_focus && evt_ready_apod)
        $display("[%0t] taken tag %0d", $time, evt_tag);
      if (lines_done) $display("[%0t] lines_done tag %0d", $time, lines_done_tag);
      if (drop_valid) $display("[%0t] drop tag %0d", $time, drop_tag);
      if (stat_wq_valid && wq_ready[1]) $display("[%0t] status write %h", $time, stat_wq_addr);
      if (stat_wd_valid && wd_ready[1]) $display("[%0t] status data %h", $time, stat_wd_data);
      if (desc_rq_valid && rq_ready[0])
        $display("[%0t] descriptor read %h len %0d", $time, desc_rq_addr, desc_rq_len);
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios

  logic [31:0] data;
  int fires = 0;
  int starts_before;
  int ends_before;
  int taken_before;
  int drops_before;
  logic [31:0] events_before;
  int abort_before_commit = 0;
  int abort_at_commit = 0;
  int abort_after_commit = 0;
  int abort_in_next_fetch = 0;
  desc_t d;

  // One round against the status issue: the status write of the event at the
  // head waits for hold cycles behind a burst held on AW, and the abort write
  // starts delay cycles after that burst's grant. The abort write's
  // completion, the hand-off and the first AWVALID come back counted from
  // the grant.
  task automatic abort_at_issue(input int hold, input int delay, output longint abort_at,
                                output longint handoff_at, output longint issue_at,
                                output bit aborted);
    int first;
    int follow;
    int cycles;
    logic [31:0] done_before;
    desc_t event_desc;
    first = int'(ring_head);
    follow = (first + 1) % RING_SIZE;
    event_desc = good_desc();
    put_desc(first, event_desc);
    reg_write(RING_TAIL, follow);
    wait_fetched(1);
    reg_write(IRQ_STATUS, 32'h1F);
    reg_read(EVENTS_DONE, done_before);
    status_aws.delete();
    first_aw_cycle.delete();
    hog_granted = 0;
    hog_line = 1;
    expect_offer(first);
    fire();
    fires++;
    cycles = 0;
    while (!hog_granted && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    check(hog_granted, "a burst is held on AW ahead of the status write");

    fork
      begin
        idle(delay);
        reg_write(CTRL, 32'h2);
      end
      begin
        idle(hold);
        aw_mode = AW_OPEN;
      end
    join
    wait_head(follow);
    wait_live(0);
    cycles = 0;
    while (hog_line && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    aw_mode = AW_RANDOM;

    // ABORTED exactly when the abort write completed two or more cycles
    // before the first AWVALID of the status write
    check(first_aw_cycle.exists(first), $sformatf("status write of slot %0d on AW", first));
    aborted = first_aw_cycle[first] - abort_apb_cycle >= 2;
    $display("abort write at %0d, hand-off at %0d, first AWVALID at %0d: %s", abort_apb_cycle,
             handoff_cycle, first_aw_cycle[first], aborted ? "ABORTED" : "DONE");
    abort_at   = abort_apb_cycle - hog_grant_cycle;
    handoff_at = handoff_cycle - hog_grant_cycle;
    issue_at   = first_aw_cycle[first] - hog_grant_cycle;
    expect_status(first, aborted ? F_ABORTED : 11'd0, 0, 20, fires);
    check_status(first);
    check(status_aws[first] == 1, $sformatf("one status write of slot %0d", first));
    reg_expect(IRQ_STATUS, {30'd0, aborted, 1'b1}, 32'h3);
    reg_expect(EVENTS_DONE, done_before + 1);
    reg_expect(STATUS, 0);

    // the next event of the compounding set is broken exactly when this one
    // was aborted
    event_desc.compound = 1;
    put_desc(follow, event_desc);
    reg_write(RING_TAIL, (follow + 1) % RING_SIZE);
    reg_write(CTRL, 1);
    fires = 0;
    wait_fetched(1);
    expect_offer(follow);
    fire();
    fires++;
    expect_status(follow, aborted ? F_BROKEN : 11'd0, 0, 20, fires);
    wait_head((follow + 1) % RING_SIZE);
    check_status(follow);
  endtask

  // ---------------------------------------------------------------------------
  // Compounding sets, kept here by the rule of the interface: a failed event
  // sets its set's broken bit, the set's next index-0 event clears it, and an
  // event of index above 0 is flagged with its own set's bit. A set is known
  // once an index-0 event of it has run here or after a reset.

  localparam logic [10:0] F_FAILED = F_INVALID | F_MISSED | F_OVERRUN | F_BUS_ERROR | F_ABORTED;

  bit set_broken[4];
  bit set_known [4];

  function automatic logic [10:0] compound_flags(input desc_t d, input logic [10:0] flags);
    bit broken;
    check(d.compound == 0 || set_known[d.set], $sformatf(
          "state of set %0d known before an event of index %0d", d.set, d.compound));
    broken = (d.compound != 0) && set_broken[d.set];
    set_broken[d.set] = ((d.compound != 0) && set_broken[d.set]) || ((flags & F_FAILED) != 0);
    set_known[d.set] = 1;
    return flags | (broken ? F_BROKEN : 11'd0);
  endfunction

  // Events of one batch are all placed in the ring before the first fire, so
  // later ones are fetched before earlier ones complete. Each fire waits for
  // its own descriptor's commit, and a BUS_ERROR report can be sent for any
  // of them once it has been taken.
  desc_t batch[$];
  bit batch_bus_error[$];

  task automatic run_batch();
    int first;
    int count;
    int fire_of[$];
    logic [10:0] flags;
    first = int'(ring_head);
    count = batch.size();
    for (int i = 0; i < count; i++) begin
      put_desc((first + i) % RING_SIZE, batch[i]);
      commit_cycle.delete((first + i) % RING_SIZE);
    end
    reg_write(RING_TAIL, (first + count) % RING_SIZE);
    for (int i = 0; i < count; i++) begin
      int slot = (first + i) % RING_SIZE;
      int cycles = 0;
      while (!commit_cycle.exists(
          slot
      ) && cycles < TIMEOUT) begin
        @(negedge clk);
        cycles++;
      end
      check(commit_cycle.exists(slot), $sformatf("slot %0d fetched", slot));
      if (descriptor_valid(batch[i])) expect_offer(slot);
      taken_before = taken_count;
      fire();
      fires++;
      fire_of.push_back(fires);
      if (batch_bus_error[i]) begin
        while (taken_count == taken_before) @(negedge clk);
        @(negedge clk);
        flag_valid_dma = 1;
        flag_tag_dma   = 2'(cap_latest_tag);
        flag_bits_dma  = F_BUS_ERROR;
        @(negedge clk);
        flag_valid_dma = 0;
      end
      idle(60);
    end
    wait_head((first + count) % RING_SIZE);
    for (int i = 0; i < count; i++) begin
      bit valid = descriptor_valid(batch[i]);
      flags = (valid ? 11'd0 : F_INVALID) | (batch_bus_error[i] ? F_BUS_ERROR : 11'd0);
      expect_status((first + i) % RING_SIZE, compound_flags(batch[i], flags), 0, valid ? 20 : 0,
                    fire_of[i]);
      check_status((first + i) % RING_SIZE);
    end
    batch.delete();
    batch_bus_error.delete();
  endtask

  task automatic add_to_batch(input desc_t d, input bit bus_error = 0);
    batch.push_back(d);
    batch_bus_error.push_back(bus_error);
  endtask

  task automatic single_event(input desc_t d);
    add_to_batch(d);
    run_batch();
  endtask

  // A descriptor case of transmit model 3. The rules of the interface decide
  // whether it is INVALID, and the case states which way it is meant to go.
  int virtual_cases = 0;

  task automatic validation_case(input string name, input desc_t d, input bit intended);
    check(descriptor_valid(d) == intended, $sformatf(
          "model 3 case '%s' is meant to be %s", name, intended ? "valid" : "invalid"));
    $display("[%0t] validation: %s (%s)", $time, name, intended ? "valid" : "invalid");
    virtual_cases++;
    single_event(d);
  endtask

  // Table 6 access expected on the table bus, or refused with PSLVERR
  task automatic tx_window_write(input int bank, input int word, input logic [31:0] value,
                                 input bit refused = 0);
    logic [17:0] addr = 18'h28000 + 18'(bank) * 18'h2000 + 18'(word) * 4;
    last_table = 0;
    reg_write(addr, value, refused);
    if (!refused) begin
      check(last_table == 3'd6 && last_bank == 1'(bank) && last_word == 11'(word) && last_write,
            $sformatf("write 0x%05h reaches table 6 bank %0d word %0d", addr, bank, word));
    end
  endtask

  task automatic tx_window_expect(input int bank, input int word, input logic [31:0] value);
    logic [17:0] addr = 18'h28000 + 18'(bank) * 18'h2000 + 18'(word) * 4;
    reg_expect(addr, value);
    check(last_table == 3'd6 && last_bank == 1'(bank) && last_word == 11'(word) && !last_write,
          $sformatf("read 0x%05h reaches table 6 bank %0d word %0d", addr, bank, word));
  endtask

  task automatic tx_window_refused(input int bank, input int word);
    logic [17:0] addr = 18'h28000 + 18'(bank) * 18'h2000 + 18'(word) * 4;
    reg_read(addr, data, 1);
    reg_write(addr, 32'h1111, 1);
  endtask

  initial begin
    for (int i = 0; i < 64; i++) mem[longint'((SCRATCH_BASE>>4)+i)] = {4{$urandom}};
    repeat (5) @(negedge clk);
    rst_n = 1;

    // registers after reset
    reg_expect(ID, 32'h44570101);
    reg_expect(BUILD, {8'(BEAMS_MAX), 8'(GROUPS_MAX), 8'(UNITS), 8'(LANES)});
    reg_expect(RING_SIZE_REG, 1);
    reg_expect(STATUS, 0);
    reg_write(ID, 1, 1);
    reg_write(BUILD, 1, 1);
    reg_write(STATUS, 1, 1);
    reg_write(RING_HEAD, 1, 1);
    reg_write(FIRE_DEBT, 1, 1);
    reg_write(BANK_BUSY, 1, 1);
    reg_read(18'h030, data, 1);
    reg_read(18'h068, data, 1);
    reg_read(18'h00100, data, 1);
    reg_read(18'h2C000, data, 1);
    reg_write(IRQ_ENABLE, 32'h1F, 0, 4'h2);
    reg_expect(IRQ_ENABLE, 0);
    reg_write(IRQ_ENABLE, 32'h1F);
    reg_expect(IRQ_ENABLE, 32'h1F);
    reg_write(RING_BASE_LO, 32'hFFFF_FFFF);
    reg_expect(RING_BASE_LO, 32'hFFFF_F800);
    reg_write(RING_BASE_LO, 32'h0000_0000, 0, 4'h1);
    reg_expect(RING_BASE_LO, 32'hFFFF_F800);
    reg_write(RING_BASE_LO, RING_BASE[31:0]);
    reg_write(RING_BASE_HI, {24'd0, RING_BASE[39:32]});
    reg_expect(RING_BASE_LO, RING_BASE[31:0]);
    reg_write(RING_SIZE_REG, 0, 1);
    reg_write(RING_SIZE_REG, 4097, 1);
    reg_write(RING_SIZE_REG, RING_SIZE);
    reg_write(RING_TAIL, RING_SIZE, 1);
    reg_expect(RING_TAIL, 0);

    // tables: forwarded accesses and refused ones
    $display("[%0t] %s", $time, "tables: forwarded");
    reg_write(18'h10000 + 18'h4000 * 2 + 18'd12, 32'h1234_5678);
    reg_expect(18'h10000 + 18'h4000 * 2 + 18'd12, 32'h1234_5678);
    reg_expect(18'h10000 + 18'h4000 * 2 + 18'h2000 + 18'd12, 32'h0);
    reg_write(18'h10000 + 18'h4000 * 2 + 18'd16, 32'h1, 1, 4'h7);
    reg_read(18'h10000 + 18'h4000 * 3 + 18'd64, data, 1);
    reg_expect(18'h10000 + 18'h4000 * 3 + 18'd60, {13'd0, 3'd3, 5'd0, 11'd15});
    reg_read(18'h10000 + 18'h4000 * 7, data, 1);
    reg_expect(18'h0C000 + 18'd20, {13'd0, 3'd7, 5'd0, 11'd5});
    reg_read(18'h0C000 + 18'(4 * LANES * GROUPS_MAX), data, 1);

    // basic ring: three events, fetch ahead, fires spaced so captures finish
    $display("[%0t] %s", $time, "basic ring");
    d = good_desc();
    for (int i = 0; i < 3; i++) begin
      d.irq_bit = (i != 1);
      put_desc(i, d);
    end
    reg_write(RING_TAIL, 3);
    reg_write(CTRL, 1);
    wait_fetched(3);
    reg_expect(STATUS, {26'd0, 1'b0, 3'd3, 1'b0, 1'b1});
    reg_expect(BANK_BUSY, 1);
    reg_read(18'h10000 + 18'h4000 * 2 + 18'd12, data, 1);
    reg_expect(18'h10000 + 18'h4000 * 2 + 18'h2000 + 18'd12, 32'h0);
    reg_write(RING_SIZE_REG, 4, 1);
    reg_write(RING_BASE_LO, 0, 1);
    for (int i = 0; i < 3; i++) begin
      expect_offer(i);
      fire();
      fires++;
      idle(60);
      expect_status(i, 0, 0, 20, fires);
    end
    wait_head(3);
    for (int i = 0; i < 3; i++) check_status(i);
    reg_expect(EVENTS_DONE, 3);
    reg_expect(IRQ_STATUS, 32'h11);
    check(irq, "irq follows EVENT_DONE and RING_EMPTY");
    reg_write(IRQ_ENABLE, 32'h0E);
    idle(2);
    check(!irq, "irq masked by IRQ_ENABLE");
    reg_write(IRQ_ENABLE, 32'h1F);
    reg_write(IRQ_STATUS, 32'h1);
    reg_expect(IRQ_STATUS, 32'h10);
    reg_write(IRQ_STATUS, 32'h10);
    idle(2);
    check(!irq, "irq clears");

    // early fire, spread and range flags
    $display("[%0t] %s", $time, "early fire");
    d = good_desc();
    d.length = 200;
    put_desc(3, d);
    put_desc(4, d);
    reg_write(RING_TAIL, 5);
    wait_fetched(2);
    taken_before = taken_count;
    expect_offer(3);
    fire();
    fires++;
    idle(30);
    expect_offer(4);
    fire();
    fires++;
    while (taken_count < taken_before + 2) @(negedge clk);
    @(negedge clk);
    flag_valid_beam = '0;
    flag_valid_beam[0] = 1;
    flag_valid_beam[UNITS-1] = 1;
    flag_tag_beam[1:0] = 2'(cap_latest_tag);
    flag_tag_beam[2*(UNITS-1)+:2] = 2'(cap_latest_tag);
    flag_bits_beam[10:0] = F_SPREAD;
    flag_bits_beam[11*(UNITS-1)+:11] = F_SPREAD | F_RANGE;
    spread_count_beam[15:0] = 3;
    spread_count_beam[16*(UNITS-1)+:16] = 4;
    @(negedge clk);
    flag_valid_beam = '0;
    flag_valid_beam[1] = 1;
    flag_tag_beam[3:2] = 2'(cap_latest_tag);
    flag_bits_beam[21:11] = F_SPREAD;
    spread_count_beam[31:16] = 5;
    @(negedge clk);
    flag_valid_beam = '0;
    wait_head(5);
    begin
      logic [127:0] got;
      got = mem_line(slot_addr(3) + 40'h70);
      check(got[10:0] == (F_DONE | F_FIRE_EARLY), "early fire flags");
      check(got[95:64] > 20 && got[95:64] < 40, "early fire sample count");
      check(got[127:96] == 32'(fires - 1), "early fire number");
    end
    expect_status(4, F_SPREAD | F_RANGE, 12, 200, fires);
    check_status(4);
    reg_expect(SPREAD_OVERFLOWS, 12);
    reg_expect(RANGE_EVENTS, 1);
    reg_write(RANGE_EVENTS, 0);
    reg_expect(RANGE_EVENTS, 0);

    // invalid descriptors in a compounding set
    $display("[%0t] %s", $time, "invalid descriptors");
    d = good_desc();
    d.groups = 0;
    put_desc(5, d);
    d = good_desc();
    d.misalign = 1;
    d.compound = 1;
    put_desc(6, d);
    d = good_desc();
    d.groups = GROUPS_MAX;
    d.beams = 2 * UNITS + 1;
    d.cycles = 3 * GROUPS_MAX - 1;
    d.compound = 2;
    put_desc(7, d);
    d = good_desc();
    d.compound = 3;
    put_desc(0, d);
    starts_before = cap_starts;
    ends_before   = cap_ends_only;
    reg_write(RING_TAIL, 1);
    wait_fetched(4);
    for (int i = 5; i < 9; i++) begin
      if (i == 8) expect_offer(0);
      fire();
      fires++;
      idle(60);
    end
    expect_status(5, F_INVALID, 0, 0, fires - 3);
    expect_status(6, F_INVALID | F_BROKEN, 0, 0, fires - 2);
    expect_status(7, F_INVALID | F_BROKEN, 0, 0, fires - 1);
    expect_status(0, F_BROKEN, 0, 20, fires);
    wait_head(1);
    for (int i = 5; i < 8; i++) check_status(i);
    check_status(0);
    check(cap_starts == starts_before + 1 && cap_ends_only == ends_before + 3,
          "invalid events end captures only");
    reg_expect(INVALID_EVENTS, 3);

    // fire debt: two fires with an empty ring, then three descriptors
    $display("[%0t] %s", $time, "fire debt");
    reg_expect(FIRE_DEBT, 0);
    fire();
    fire();
    fires += 2;
    idle(4);
    reg_expect(FIRE_DEBT, 2);
    reg_expect(MISSED_FIRES, 2);
    reg_expect(IRQ_STATUS, 32'h04, 32'h04);
    d = good_desc();
    put_desc(1, d);
    put_desc(2, d);
    d.compound = 1;
    put_desc(3, d);
    reg_write(RING_TAIL, 4);
    wait_head(3);
    wait_fetched(1);
    expect_offer(3);
    fire();
    fires++;
    expect_status(1, F_MISSED, 0, 0, fires - 2);
    expect_status(2, F_MISSED, 0, 0, fires - 1);
    expect_status(3, F_BROKEN, 0, 20, fires);
    wait_head(4);
    for (int i = 1; i < 4; i++) check_status(i);
    reg_expect(FIRE_DEBT, 0);
    reg_write(IRQ_STATUS, 32'h1F);

    // abort with one event in the engine and two waiting
    $display("[%0t] %s", $time, "abort with");
    d = good_desc();
    for (int i = 4; i < 7; i++) put_desc(i, d);
    reg_write(RING_TAIL, 7);
    wait_fetched(3);
    engine_stall = 1;
    drops_before = drops_seen;
    expect_offer(4);
    fire();
    fires++;
    idle(40);
    reg_write(CTRL, 32'h3);
    reg_expect(CTRL, 0);
    reg_write(CTRL, 1, 1);
    wait_head(7);
    engine_stall = 0;
    expect_status(4, F_ABORTED, 0, 20, fires);
    expect_status(5, F_ABORTED, 0, 0, 0);
    expect_status(6, F_ABORTED, 0, 0, 0);
    for (int i = 4; i < 7; i++) check_status(i);
    check(drops_seen == drops_before + 3, "a drop for every live tag");
    reg_expect(IRQ_STATUS, 32'h02, 32'h02);
    reg_expect(STATUS, 0);

    // restart, then a stop with fetched events that have not fired
    $display("[%0t] %s", $time, "restart, then");
    d = good_desc();
    put_desc(7, d);
    put_desc(0, d);
    put_desc(1, d);
    reg_write(RING_TAIL, 2);
    reg_write(CTRL, 1);
    fires = 0;
    wait_fetched(3);
    reg_expect(FIRE_DEBT, 0);
    expect_offer(7);
    fire();
    fires++;
    idle(10);
    reg_write(CTRL, 0);
    reg_expect(IGNORED_FIRES, 0);
    fire();
    idle(4);
    reg_expect(IGNORED_FIRES, 1);
    wait_head(0);
    wait_live(0);
    expect_status(7, 0, 0, 20, 1);
    check_status(7);
    check_unwritten(0);
    check_unwritten(1);
    reg_write(CTRL, 1);
    fires = 0;
    wait_fetched(2);
    for (int i = 0; i < 2; i++) begin
      expect_offer(i);
      fire();
      fires++;
      idle(60);
      expect_status(i, 0, 0, 20, fires);
    end
    wait_head(2);
    check_status(0);
    check_status(1);

    // descriptor read error halts the ring
    $display("[%0t] %s", $time, "descriptor read error");
    reg_write(IRQ_STATUS, 32'h1F);
    reg_write(BUS_ERRORS, 0);
    d = good_desc();
    put_desc(2, d);
    read_error_base = slot_addr(2);
    reg_write(RING_TAIL, 3);
    idle(100);
    reg_expect(STATUS, 32'h2, 32'h3);
    reg_expect(IRQ_STATUS, 32'h08, 32'h08);
    reg_expect(BUS_ERRORS, 1);
    reg_write(IGNORED_FIRES, 0);
    fire();
    idle(4);
    reg_expect(IGNORED_FIRES, 1);
    reg_expect(FIRE_DEBT, 0);
    reg_write(CTRL, 0);
    reg_expect(STATUS, 0);
    read_error_base = 40'hFF_FFFF_F800;
    reg_write(CTRL, 1);
    fires = 0;
    wait_fetched(1);
    expect_offer(2);
    fire();
    fires++;
    expect_status(2, 0, 0, 20, 1);
    wait_head(3);
    check_status(2);

    // overrun drops the event and breaks its compounding set
    $display("[%0t] %s", $time, "overrun drops");
    d = good_desc();
    put_desc(3, d);
    d.compound = 1;
    put_desc(4, d);
    reg_write(RING_TAIL, 5);
    wait_fetched(2);
    taken_before = taken_count;
    drops_before = drops_seen;
    engine_stall = 1;
    expect_offer(3);
    fire();
    fires++;
    while (taken_count == taken_before) @(negedge clk);
    idle(25);
    @(negedge clk);
    flag_valid_window = 1;
    flag_tag_window   = 2'(cap_latest_tag);
    flag_bits_window  = F_OVERRUN;
    @(negedge clk);
    flag_valid_window = 0;
    idle(10);
    check(drops_seen == drops_before + 1, "overrun drops its event");
    engine_stall = 0;
    expect_offer(4);
    fire();
    fires++;
    expect_status(3, F_OVERRUN, 0, 20, fires - 1);
    expect_status(4, F_BROKEN, 0, 20, fires);
    wait_head(5);
    check_status(3);
    check_status(4);
    reg_expect(OVERRUNS, 1);

    // status write error
    $display("[%0t] %s", $time, "status write error");
    reg_write(IRQ_STATUS, 32'h1F);
    d = good_desc();
    d.irq_bit = 0;
    put_desc(5, d);
    reg_write(RING_TAIL, 6);
    wait_fetched(1);
    write_error = 1;
    expect_offer(5);
    fire();
    fires++;
    wait_head(6);
    write_error = 0;
    reg_expect(IRQ_STATUS, 32'h02, 32'h03);
    reg_expect(BUS_ERRORS, 3);
    check(mem_line(slot_addr(5) + 40'h70) != 0, "status written despite the error");

    // an abort ends the running capture with a beat of its own
    $display("[%0t] %s", $time, "abort ends the capture");
    d = good_desc();
    d.length = 200;
    put_desc(6, d);
    reg_write(RING_TAIL, 7);
    wait_fetched(1);
    engine_stall = 1;
    drops_before = drops_seen;
    ends_before  = drop_ends;
    expect_offer(6);
    fire();
    fires++;
    idle(30);
    reg_write(CTRL, 32'h3);
    idle(10);
    check(drop_ends == ends_before + 1, "abort sends one capture end");
    check(
        abort_count > 0 && cap_samples[cap_latest_tag] >= abort_count &&
            cap_samples[cap_latest_tag] <= abort_count + 8,
        $sformatf(
        "abort ends the capture at once (%0d samples, abort at %0d)",
        cap_samples[cap_latest_tag],
        abort_count
        ));
    wait_head(7);
    engine_stall = 0;
    expect_status(6, F_ABORTED, 0, cap_samples[cap_latest_tag], fires);
    check_status(6);

    // an overrun ends the running capture of its event
    $display("[%0t] %s", $time, "overrun ends the capture");
    reg_write(CTRL, 1);
    fires = 0;
    d = good_desc();
    d.length = 200;
    put_desc(7, d);
    reg_write(RING_TAIL, 0);
    wait_fetched(1);
    taken_before = taken_count;
    drops_before = drops_seen;
    ends_before  = drop_ends;
    engine_stall = 1;
    expect_offer(7);
    fire();
    fires++;
    while (taken_count == taken_before) @(negedge clk);
    idle(20);
    @(negedge clk);
    starts_before = cap_count;
    flag_valid_window = 1;
    flag_tag_window = 2'(cap_latest_tag);
    flag_bits_window = F_OVERRUN;
    @(negedge clk);
    flag_valid_window = 0;
    idle(10);
    check(drops_seen == drops_before + 1 && drop_ends == ends_before + 1,
          "overrun drops its event and ends its capture");
    check(
        cap_samples[cap_latest_tag] > starts_before &&
            cap_samples[cap_latest_tag] <= starts_before + 12,
        $sformatf(
        "overrun ends the capture at once (%0d samples, flag at %0d)",
        cap_samples[cap_latest_tag],
        starts_before
        ));
    engine_stall = 0;
    expect_status(7, F_OVERRUN, 0, cap_samples[cap_latest_tag], fires);
    wait_head(0);
    check_status(7);

    // an overrun of an event whose capture is over leaves the next capture alone
    $display("[%0t] %s", $time, "overrun after the capture");
    d = good_desc();
    put_desc(0, d);
    d.length = 200;
    put_desc(1, d);
    reg_write(RING_TAIL, 2);
    wait_fetched(2);
    taken_before = taken_count;
    drops_before = drops_seen;
    ends_before  = drop_ends;
    engine_stall = 1;
    expect_offer(0);
    fire();
    fires++;
    idle(40);
    starts_before = cap_latest_tag;
    expect_offer(1);
    fire();
    fires++;
    while (taken_count < taken_before + 2) @(negedge clk);
    idle(10);
    @(negedge clk);
    flag_valid_window = 1;
    flag_tag_window   = 2'(starts_before);
    flag_bits_window  = F_OVERRUN;
    @(negedge clk);
    flag_valid_window = 0;
    idle(10);
    check(drops_seen == drops_before + 1 && drop_ends == ends_before,
          "overrun of an ended capture sends no capture end");
    engine_stall = 0;
    expect_status(0, F_OVERRUN, 0, 20, fires - 1);
    expect_status(1, 0, 0, 200, fires);
    wait_head(2);
    check_status(0);
    check_status(1);
    check(drop_ends == ends_before, "no capture end for the later event");

    // abort while the header read of the second event is held: the fetched
    // event and the one in flight complete ABORTED, the next slot is left
    $display("[%0t] %s", $time, "abort inside a fetch");
    reg_write(IRQ_STATUS, 32'h1F);
    reg_read(EVENTS_DONE, events_before);
    drops_before = drops_seen;
    taken_before = taken_count;
    d = good_desc();
    d.irq_bit = 0;
    put_desc(2, d);
    d.irq_bit = 1;
    put_desc(3, d);
    put_desc(4, d);
    fetch_slots.delete();
    read_hold_at = slot_addr(3) + 40'h30;
    reg_write(RING_TAIL, 5);
    wait_read_held();
    idle(5);
    check(events_live == 2, "a fetch in flight counts as live");
    reg_write(CTRL, 32'h2);
    wait_head(3);
    idle(30);
    check(ring_head == 3 && events_live == 1, "the head waits for the held fetch");
    read_hold_at = '1;
    wait_live(0);
    idle(50);
    check(ring_head == 4, "the head passes the event that was being fetched");
    check(fetch_slots.size() == 2 && fetch_slots[0] == 2 && fetch_slots[1] == 3,
          "no fetch after the abort");
    expect_status(2, F_ABORTED, 0, 0, 0);
    expect_status(3, F_ABORTED, 0, 0, 0);
    check_status(2);
    check_status(3);
    check_unwritten(4);
    check(drops_seen == drops_before + 1, "a drop for the fetched event only");
    check(taken_count == taken_before, "nothing offered");
    reg_expect(IRQ_STATUS, 32'h03);
    reg_expect(EVENTS_DONE, events_before + 2);
    reg_expect(STATUS, 0);
    reg_write(CTRL, 1);
    fires = 0;
    wait_fetched(1);
    expect_offer(4);
    fire();
    fires++;
    expect_status(4, 0, 0, 20, fires);
    wait_head(5);
    check_status(4);

    // the event in flight pays an owed fire, so it reports that fire
    $display("[%0t] %s", $time, "abort inside a fetch that pays a debt");
    fire();
    fires++;
    idle(4);
    reg_expect(FIRE_DEBT, 1);
    d = good_desc();
    put_desc(5, d);
    read_hold_at = slot_addr(5) + 40'h10;
    reg_write(RING_TAIL, 6);
    wait_read_held();
    reg_write(CTRL, 32'h2);
    idle(10);
    read_hold_at = '1;
    wait_head(6);
    wait_live(0);
    expect_status(5, F_MISSED | F_ABORTED, 0, 0, fires);
    check_status(5);
    reg_expect(FIRE_DEBT, 0);

    // an error on the read in flight halts the ring and leaves the slot
    $display("[%0t] %s", $time, "abort inside a fetch that fails");
    reg_write(IRQ_STATUS, 32'h1F);
    reg_write(BUS_ERRORS, 0);
    d = good_desc();
    put_desc(6, d);
    read_error_base = slot_addr(6);
    read_hold_at = slot_addr(6) + 40'h20;
    reg_write(RING_TAIL, 7);
    reg_write(CTRL, 1);
    fires = 0;
    wait_read_held();
    reg_write(CTRL, 32'h2);
    idle(10);
    read_hold_at = '1;
    wait_live(0);
    idle(20);
    check(ring_head == 6, "a failed fetch is not consumed");
    check_unwritten(6);
    reg_expect(STATUS, 32'h2);
    reg_expect(IRQ_STATUS, 32'h08);
    reg_expect(BUS_ERRORS, 1);
    read_error_base = 40'hFF_FFFF_F800;
    reg_write(CTRL, 1);
    fires = 0;
    wait_fetched(1);
    reg_expect(STATUS, 32'h5);
    expect_offer(6);
    fire();
    fires++;
    expect_status(6, 0, 0, 20, fires);
    wait_head(7);
    check_status(6);

    // The last beam beat of the fetch is held, and its release is moved
    // against the abort one cycle per round, so the abort lands before the
    // commit, in its cycle, in the cycle after and once the next fetch began.
    // Odd rounds use an invalid descriptor.
    $display("[%0t] %s", $time, "abort around the end of a fetch");
    comp_pause = 1;
    for (int offset = -6; offset <= 8; offset++) begin
      int first;
      int second;
      int fetched;
      int clean;
      bit invalid;
      longint relation;
      first = int'(ring_head);
      second = (first + 1) % RING_SIZE;
      invalid = offset[0];
      d = good_desc();
      d.misalign = invalid;
      put_desc(first, d);
      d = good_desc();
      put_desc(second, d);
      fetch_slots.delete();
      commit_cycle.delete();
      read_hold_at = slot_addr(first) + 40'h80 + 40'(16 * (2 * d.beams - 1));
      reg_write(RING_TAIL, (first + 2) % RING_SIZE);
      wait_read_held();
      idle(2);
      read_steady = 1;
      fork
        begin
          if (offset < 0) idle(-offset);
          reg_write(CTRL, 32'h2);
        end
        begin
          if (offset > 0) idle(offset);
          read_hold_at = '1;
        end
      join
      wait_live(0);
      idle(20);
      read_steady = 0;
      check(commit_cycle.exists(first), $sformatf("slot %0d committed", first));
      relation = abort_cycle - commit_cycle[first];
      if (relation < 0) abort_before_commit++;
      else if (relation == 0) abort_at_commit++;
      else if (relation == 1) abort_after_commit++;
      else abort_in_next_fetch++;
      fetched = fetch_slots.size();
      check(
          fetched >= 1 && fetched <= 2 && fetch_slots[0] == first &&
                (fetched == 1 || fetch_slots[1] == second),
          $sformatf("slots fetched before the abort (%0d)", fetched));
      check(int'(ring_head) == (first + fetched) % RING_SIZE, $sformatf(
            "head %0d passes the %0d slots whose fetch began (abort %0d cycles after the commit)",
            ring_head,
            fetched,
            relation
            ));
      expect_status(first, F_ABORTED | (invalid ? F_INVALID : 11'd0), 0, 0, 0);
      check_status(first);
      if (fetched == 2) begin
        expect_status(second, F_ABORTED, 0, 0, 0);
        check_status(second);
        put_desc((first + 2) % RING_SIZE, d);
        reg_write(RING_TAIL, (first + 3) % RING_SIZE);
      end else begin
        check_unwritten(second);
      end
      clean = (first + fetched) % RING_SIZE;
      reg_write(CTRL, 1);
      fires = 0;
      wait_fetched(1);
      expect_offer(clean);
      fire();
      fires++;
      expect_status(clean, 0, 0, 20, fires);
      wait_head((clean + 1) % RING_SIZE);
      check_status(clean);
    end
    comp_pause = 0;
    $display("abort timings: %0d before the commit, %0d at it, %0d after it, %0d later",
             abort_before_commit, abort_at_commit, abort_after_commit, abort_in_next_fetch);
    check(
        abort_before_commit > 0 && abort_at_commit > 0 && abort_after_commit > 0 &&
              abort_in_next_fetch > 0,
        $sformatf(
        "abort timings: %0d before the commit, %0d at it, %0d after it, %0d later",
        abort_before_commit,
        abort_at_commit,
        abort_after_commit,
        abort_in_next_fetch
        ));

    // abort with an event in the engine, one fetched and the last one before
    // the tail in flight: the head reaches the tail, and RING_EMPTY waits for
    // the restart
    $display("[%0t] %s", $time, "abort during the last fetch");
    begin
      int first;
      first = int'(ring_head);
      reg_write(IRQ_STATUS, 32'h1F);
      d = good_desc();
      d.irq_bit = 0;
      put_desc(first, d);
      put_desc((first + 1) % RING_SIZE, d);
      d.irq_bit = 1;
      put_desc((first + 2) % RING_SIZE, d);
      read_hold_at = slot_addr((first + 2) % RING_SIZE) + 40'h80;
      drops_before = drops_seen;
      engine_stall = 1;
      reg_write(RING_TAIL, (first + 3) % RING_SIZE);
      wait_read_held();
      expect_offer(first);
      fire();
      fires++;
      idle(10);
      reg_write(CTRL, 32'h2);
      idle(10);
      read_hold_at = '1;
      wait_head((first + 3) % RING_SIZE);
      wait_live(0);
      engine_stall = 0;
      check(ring_head == ring_tail, "the head reaches the tail");
      expect_status(first, F_ABORTED, 0, cap_samples[cap_latest_tag], fires);
      expect_status((first + 1) % RING_SIZE, F_ABORTED, 0, 0, 0);
      expect_status((first + 2) % RING_SIZE, F_ABORTED, 0, 0, 0);
      for (int i = 0; i < 3; i++) check_status((first + i) % RING_SIZE);
      check(drops_seen == drops_before + 2, "drops for the two fetched events");
      reg_expect(IRQ_STATUS, 32'h03);
      reg_expect(STATUS, 0);
      d = good_desc();
      put_desc((first + 3) % RING_SIZE, d);
      reg_write(RING_TAIL, (first + 4) % RING_SIZE);
      reg_write(IRQ_STATUS, 32'h1F);
      reg_write(CTRL, 1);
      fires = 0;
      wait_fetched(1);
      expect_offer((first + 3) % RING_SIZE);
      fire();
      fires++;
      expect_status((first + 3) % RING_SIZE, 0, 0, 20, fires);
      wait_head((first + 4) % RING_SIZE);
      check_status((first + 3) % RING_SIZE);
      reg_expect(IRQ_STATUS, 32'h11);
    end

    // The abort write is moved one cycle per round from before the status
    // write's hand-off to past its first AWVALID, with AW held for 40 cycles
    // and then for 400. An abort before the hand-off delays it by the drop.
    $display("[%0t] %s", $time, "abort around the status issue");
    begin
      longint abort_at;
      longint handoff_at;
      longint issue_at;
      longint abort_first;
      longint handoff_nominal;
      longint issue_first;
      longint target;
      bit aborted;
      bit offset_seen[longint];
      int marked;
      int kept;
      marked = 0;
      kept = 0;
      handoff_nominal = -1;
      abort_at_issue(40, 0, abort_first, handoff_at, issue_first, aborted);
      check(abort_first < handoff_at, "the first abort completes before the hand-off");
      for (int delay = 1; abort_first + delay <= issue_first + 3; delay++) begin
        abort_at_issue(40, delay, abort_at, handoff_at, issue_at, aborted);
        check(abort_at == abort_first + delay, $sformatf(
              "abort write completes %0d cycles after the grant, %0d expected",
              abort_at,
              abort_first + delay
              ));
        check(issue_at == issue_first, $sformatf(
              "first AWVALID %0d cycles after the grant, %0d in the first round",
              issue_at,
              issue_first
              ));
        if (abort_at >= handoff_at) handoff_nominal = handoff_at;
        offset_seen[abort_at-handoff_at] = 1;
        if (aborted) marked++;
        else kept++;
      end
      for (longint seen = -1; seen <= issue_first - handoff_nominal + 2; seen++) begin
        check(offset_seen.exists(seen), $sformatf(
              "a round with the abort write completing %0d cycles after the hand-off", seen));
      end
      // DONE for an abort write completing from 1 cycle before the first
      // AWVALID to 3 after it
      check(marked > 0 && kept == 5, $sformatf(
            "AW held 40 cycles: %0d rounds DONE, 5 expected", kept));
      $display(
          "abort around the status issue, AW held 40 cycles: first AWVALID %0d cycles after the hand-off, %0d rounds ABORTED, %0d DONE",
          issue_first - handoff_nominal, marked, kept);

      // 400 cycles, the abort write completing 3 cycles before the first
      // AWVALID to 2 after it, and once in the middle of the wait
      marked = 0;
      kept   = 0;
      for (target = -3; target <= 2; target++) begin
        abort_at_issue(400, int'(issue_first + 360 + target - abort_first), abort_at, handoff_at,
                       issue_at, aborted);
        check(abort_at - issue_at == target, $sformatf(
              "AW held 400 cycles: abort write completes %0d cycles from the first AWVALID, %0d expected",
              abort_at - issue_at,
              target
              ));
        if (aborted) marked++;
        else kept++;
      end
      abort_at_issue(400, 200, abort_at, handoff_at, issue_at, aborted);
      check(aborted && abort_at > handoff_at,
            "an abort in the middle of the wait marks the record ABORTED");
      check(marked == 2 && kept == 4, $sformatf(
            "AW held 400 cycles: %0d rounds ABORTED and %0d DONE, 2 and 4 expected", marked, kept));
      $display(
          "abort around the status issue, AW held 400 cycles: first AWVALID %0d cycles after the hand-off",
          issue_at - handoff_at);
    end

    // Transmit model 3 validation, each rule alone at and beyond its limit.
    // The second round sends every read beat at once, so the last beam's
    // products are still in flight in the check cycle.
    comp_pause = 1;
    for (int round = 0; round < 2; round++) begin
      $display("[%0t] model 3 validation, %s read beats", $time, round ? "steady" : "random");
      read_steady = round == 1;
      d = virtual_desc();
      validation_case("reference", d, 1);
      d.lines = 1;
      validation_case("one line per event", d, 1);
      d.lines = 32;
      validation_case("32 lines per event", d, 1);
      d.lines = 0;
      validation_case("no lines per event", d, 0);
      d.lines = 33;
      validation_case("33 lines per event", d, 0);
      d = virtual_desc();
      d.focus = 1;
      validation_case("focal distance of one step", d, 1);
      d.focus = 0;
      validation_case("focal distance zero", d, 0);
      d.focus = 1 << 20;
      validation_case("focal distance zero with bit 20 set", d, 0);
      d = virtual_desc();
      d.zone = 1;
      validation_case("zone of one step", d, 1);
      d.zone = 0;
      validation_case("zone zero", d, 0);
      d.zone = 1 << 20;
      validation_case("zone zero with bit 20 set", d, 0);

      // (0, -32768) has length one exactly and lies on its own axis
      d = virtual_desc();
      d.tx_cos = -32768;
      d.beam_cos = -32768;
      validation_case("directions of length one", d, 1);
      d.tx_sin = 1;
      validation_case("transmit direction longer than one", d, 0);
      d.tx_sin   = 0;
      d.odd_beam = d.beams - 1;
      d.odd_sin  = 1;
      d.odd_cos  = -32768;
      validation_case("last beam longer than one", d, 0);
      d.odd_beam = 0;
      validation_case("first beam longer than one", d, 0);

      // d.u of 1063283884 exactly and one below it
      d = virtual_desc();
      d.tx_sin = 2;
      d.tx_cos = 32767;
      d.beam_sin = -2633;
      d.beam_cos = 32450;
      validation_case("every beam at 8 degrees", d, 1);
      d = virtual_desc();
      d.tx_sin = 3;
      d.tx_cos = 32766;
      d.odd_beam = d.beams - 1;
      d.odd_sin = -1861;
      d.odd_cos = 32451;
      validation_case("last beam just past 8 degrees", d, 0);
      d.odd_beam = UNITS;
      validation_case("first beam of the second pass just past 8 degrees", d, 0);
      d.odd_beam = d.beams;
      validation_case("beam past the beam count just past 8 degrees", d, 1);
      d = virtual_desc();
      d.beam_cos = -32767;
      validation_case("beams against the transmit axis", d, 0);

      // models 0 to 2 take none of these rules
      d = virtual_desc();
      d.lines = 0;
      d.focus = 0;
      d.zone = 0;
      d.tx_cos = -32768;
      d.tx_sin = 5;
      d.odd_beam = 1;
      d.odd_sin = 1;
      d.odd_cos = 1;
      for (int model = 0; model < 3; model++) begin
        d.tx_model = model;
        validation_case($sformatf("model %0d with every model 3 rule broken", model), d, 1);
      end
    end
    read_steady = 0;
    reg_write(INVALID_EVENTS, 0);

    // dma_line_accumulate: the MODE words with CONTROL bit 19, else the index
    $display("[%0t] %s", $time, "per-beam write or accumulate");
    d = good_desc();
    d.rtb_fields = 1;
    d.per_beam = 1;
    d.modes = 32'h5555_5555;
    single_event(d);
    d.compound = 7;
    d.modes = 32'h0000_0001 << (d.beams - 1);
    single_event(d);
    d.per_beam = 0;
    d.compound = 0;
    d.modes = '1;
    single_event(d);
    d = virtual_desc();
    d.compound = 2;
    d.modes = 0;
    single_event(d);
    d = virtual_desc();
    d.beams = BEAMS_MAX;
    d.cycles = 16;
    d.per_beam = 1;
    d.set = 3;
    d.modes = 32'hC3A5_96E1;
    single_event(d);
    d.per_beam = 0;
    d.compound = 0;
    d.set = 2;
    single_event(d);
    check(line_checks > 0, "line addresses checked");

    // Interleaved sets: R is set 1 and P set 0, the compounding index in
    // parentheses. First R0 fails, so R1 and R2 are broken and P is not.
    $display("[%0t] %s", $time, "compounding sets, R0(0) fails");
    d = good_desc();
    d.set = 1;
    d.groups = 0;
    add_to_batch(d);
    d.groups   = 4;
    d.compound = 1;
    add_to_batch(d);
    d.set = 0;
    d.compound = 0;
    add_to_batch(d);
    d.compound = 1;
    add_to_batch(d);
    d.set = 1;
    add_to_batch(d);
    run_batch();

    // then R1 fails and P0 has a bus error
    $display("[%0t] %s", $time, "compounding sets, R1(1) and P0(0) fail");
    d = good_desc();
    d.set = 1;
    add_to_batch(d);
    d = virtual_desc();
    d.set = 1;
    d.compound = 1;
    d.lines = 0;
    add_to_batch(d);
    d = good_desc();
    add_to_batch(d, 1);
    d.compound = 1;
    add_to_batch(d);
    d.set = 1;
    add_to_batch(d);
    run_batch();

    // sets 2 and 3, with a MISSED event in set 2
    $display("[%0t] %s", $time, "compounding sets, a MISSED event in set 2");
    d = good_desc();
    d.set = 2;
    single_event(d);
    d.set = 3;
    single_event(d);
    fire();
    fires++;
    idle(4);
    reg_expect(FIRE_DEBT, 1);
    begin
      int slot;
      slot = int'(ring_head);
      d.set = 2;
      d.compound = 1;
      put_desc(slot, d);
      reg_write(RING_TAIL, (slot + 1) % RING_SIZE);
      wait_head((slot + 1) % RING_SIZE);
      expect_status(slot, compound_flags(d, F_MISSED), 0, 0, fires);
      check_status(slot);
    end
    d.compound = 2;
    single_event(d);
    d.set = 3;
    single_event(d);
    d.set = 0;
    single_event(d);
    d.set = 1;
    single_event(d);
    comp_pause = 0;

    // transmit window table: mapping, busy banks and the unmapped range
    $display("[%0t] %s", $time, "transmit window table");
    for (int bank = 0; bank < 2; bank++) begin
      tx_window_write(bank, 0, 32'h0000_1000 + bank);
      tx_window_write(bank, 255, 32'h0000_FF00 + bank);
      tx_window_write(bank, 17, 32'h0000_0170 + bank, 0);
    end
    for (int bank = 0; bank < 2; bank++) begin
      tx_window_expect(bank, 0, 32'h0000_1000 + bank);
      tx_window_expect(bank, 255, 32'h0000_FF00 + bank);
      tx_window_expect(bank, 17, 32'h0000_0170 + bank);
      tx_window_refused(bank, 256);
      tx_window_refused(bank, 2047);
      reg_write(18'h28000 + 18'(bank) * 18'h2000 + 18'd8, 32'h2222, 1, 4'h3);
      tx_window_expect(bank, 2, 0);
    end
    reg_read(18'h2C000, data, 1);
    reg_write(18'h2C000, 32'h1, 1);
    reg_read(18'h2FFFC, data, 1);
    reg_read(18'h3FFFC, data, 1);
    reg_write(18'h3FFFC, 32'h1, 1);

    // bank 0 busy with a fetched event, then bank 1 with an invalid one
    begin
      int slot;
      slot = int'(ring_head);
      d = good_desc();
      put_desc(slot, d);
      reg_write(RING_TAIL, (slot + 1) % RING_SIZE);
      wait_fetched(1);
      reg_expect(BANK_BUSY, 1);
      tx_window_refused(0, 0);
      tx_window_expect(1, 0, 32'h0000_1001);
      tx_window_write(1, 1, 32'h0000_0011);
      expect_offer(slot);
      fire();
      fires++;
      expect_status(slot, compound_flags(d, 0), 0, 20, fires);
      wait_head((slot + 1) % RING_SIZE);
      check_status(slot);
      tx_window_expect(0, 0, 32'h0000_1000);

      slot = int'(ring_head);
      d.bank = 1;
      d.groups = 0;
      put_desc(slot, d);
      reg_write(RING_TAIL, (slot + 1) % RING_SIZE);
      wait_fetched(1);
      reg_expect(BANK_BUSY, 2);
      tx_window_refused(1, 1);
      tx_window_expect(0, 255, 32'h0000_FF00);
      fire();
      fires++;
      expect_status(slot, compound_flags(d, F_INVALID), 0, 0, fires);
      wait_head((slot + 1) % RING_SIZE);
      check_status(slot);
      tx_window_expect(1, 1, 32'h0000_0011);
    end

    // every set broken, then a reset clears all four
    $display("[%0t] %s", $time, "reset clears the broken sets");
    d = good_desc();
    d.groups = 0;
    for (int set = 0; set < 4; set++) begin
      d.set = set;
      add_to_batch(d);
    end
    run_batch();
    check(u_seq.u_status.broken_reg == 4'hF, "every set broken before the reset");
    comp_pause = 1;
    reg_write(CTRL, 0);
    wait_live(0);
    idle(200);
    rst_n = 0;
    idle(5);
    outstanding_reads = 0;
    outstanding_writes = 0;
    rst_n = 1;
    for (int set = 0; set < 4; set++) begin
      set_broken[set] = 0;
      set_known[set]  = 1;
    end
    reg_write(IRQ_ENABLE, 32'h1F);
    reg_write(RING_BASE_LO, RING_BASE[31:0]);
    reg_write(RING_BASE_HI, {24'd0, RING_BASE[39:32]});
    reg_write(RING_SIZE_REG, RING_SIZE);
    reg_write(CTRL, 1);
    fires = 0;
    d = good_desc();
    d.compound = 1;
    for (int set = 0; set < 4; set++) begin
      d.set = set;
      add_to_batch(d);
    end
    run_batch();
    comp_pause = 0;

    // a new ring size clears head and tail
    reg_write(CTRL, 0);
    wait_live(0);
    reg_write(RING_SIZE_REG, 16);
    reg_expect(RING_HEAD, 0);
    reg_expect(RING_TAIL, 0);
    reg_expect(RING_SIZE_REG, 16);

    idle(50);
    check(offer_expect.size() == 0, "every expected event offered");
    check(comp_reads > 5, "compounding reads ran");
    $display("tb_seq LANES=%0d UNITS=%0d: %0d checks, %0d errors", LANES, UNITS, checks, errors);
    if (errors == 0) $display("PASS");
    else $error("FAIL");
    $finish;
  end

  initial begin
    #(10 * 400000);
    $error("time-out");
    $finish;
  end

endmodule
