// Output DMA testbench: random unit drains, AXI slave with latency, compounding,
// directed drop and hazard cases chosen by +case
module tb_dma #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
);

  localparam integer BEAM_W = (UNITS == 8) ? 5 : 4;
  localparam integer BEAMS_MAX = UNITS * 4;
  localparam integer EVENTS = 6;
  localparam integer EVENTS_MAX = 128;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  // Unit streams
  reg  [       UNITS-1:0] ot_valid;
  wire [       UNITS-1:0] ot_ready;
  reg  [     2*UNITS-1:0] ot_tag;
  reg  [BEAM_W*UNITS-1:0] ot_beam;
  reg  [    14*UNITS-1:0] ot_sample;
  reg  [       UNITS-1:0] ot_line_last;
  reg  [    64*UNITS-1:0] ot_data;

  reg                     evt_accept;
  reg  [             1:0] evt_accept_tag;
  wire [             1:0] hdr_tag;
  reg  [           767:0] hdr_table      [0:3];
  wire [             1:0] line_tag;
  wire [      BEAM_W-1:0] line_beam;
  reg  [            39:0] line_table     [0:3] [0:BEAMS_MAX-1];
  reg                     mode_table     [0:3] [0:BEAMS_MAX-1];
  reg                     drop_valid;
  reg  [             1:0] drop_tag;

  wire                    wq_valid;
  reg                     wq_ready;
  wire [            39:0] wq_addr;
  wire [             7:0] wq_len;
  wire                    wd_valid;
  reg                     wd_ready;
  wire [           127:0] wd_data;
  wire [            15:0] wd_strb;
  wire                    wd_last;
  reg                     wb_valid;
  reg                     wb_err;
  wire                    rq_valid;
  reg                     rq_ready;
  wire [            39:0] rq_addr;
  wire [             7:0] rq_len;
  reg                     rd_valid;
  reg  [           127:0] rd_data;
  reg                     rd_last;
  reg                     rd_err;
  wire                    lines_done;
  wire [             1:0] lines_done_tag;
  wire                    lines_done_err;
  wire                    flag_valid;
  wire [             1:0] flag_tag;
  wire [            10:0] flag_bits;

  dwd_dma #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) dut (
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
      .evt_accept_tag(evt_accept_tag),
      .hdr_tag       (hdr_tag),
      .hdr           (hdr_table[hdr_tag]),
      .line_tag      (line_tag),
      .line_beam     (line_beam),
      .line_addr     (line_table[line_tag][line_beam]),
      .line_accumulate(mode_table[line_tag][line_beam]),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .m_wq_valid    (wq_valid),
      .m_wq_ready    (wq_ready),
      .m_wq_addr     (wq_addr),
      .m_wq_len      (wq_len),
      .m_wd_valid    (wd_valid),
      .m_wd_ready    (wd_ready),
      .m_wd_data     (wd_data),
      .m_wd_strb     (wd_strb),
      .m_wd_last     (wd_last),
      .m_wb_valid    (wb_valid),
      .m_wb_err      (wb_err),
      .m_rq_valid    (rq_valid),
      .m_rq_ready    (rq_ready),
      .m_rq_addr     (rq_addr),
      .m_rq_len      (rq_len),
      .m_rd_valid    (rd_valid),
      .m_rd_data     (rd_data),
      .m_rd_last     (rd_last),
      .m_rd_err      (rd_err),
      .lines_done    (lines_done),
      .lines_done_tag(lines_done_tag),
      .lines_done_err(lines_done_err),
      .flag_valid    (flag_valid),
      .flag_tag      (flag_tag),
      .flag_bits     (flag_bits)
  );

  // Frame memory, 32-bit words; writes become visible at their response
  int unsigned memory[longint unsigned];
  int unsigned expected[longint unsigned];
  int last_writer[longint unsigned];
  int errors = 0;
  int latency_max = 64;
  string test_case = "mixed";

  // Directed cases stall one address channel at a time
  bit read_stall = 1'b0;
  bit write_stall = 1'b0;

  // Rate cases: the slave takes every request and beat at once, and the
  // units offer an output every cycle
  bit full_rate = 1'b0;
  bit fixed_latency = 1'b0;

  // Read beats per 16-byte word against what the reference needs
  int read_beats[longint unsigned];
  int reads_needed[longint unsigned];
  bit reads_free[longint unsigned];
  bit read_marked[longint unsigned];

  function automatic int unsigned mem_read(longint unsigned address);
    if (memory.exists(address)) return memory[address];
    return 32'h0;
  endfunction

  function automatic int unsigned sat_add(int unsigned a, int unsigned b);
    longint signed sum;
    sum = longint'(signed'(a)) + longint'(signed'(b));
    if (sum > 64'sh7fffffff) return 32'h7fffffff;
    if (sum < -64'sh80000000) return 32'h80000000;
    return int'(sum);
  endfunction

  // ---------------------------------------------------------------
  // AXI slave
  // ---------------------------------------------------------------
  typedef struct {
    longint unsigned address;
    int beats;
  } burst_t;
  burst_t aw_queue[$];
  typedef struct {
    longint unsigned address;
    int unsigned words[$];
    int due;
  } pending_write_t;
  pending_write_t responses[$];
  typedef struct {
    longint unsigned address;
    int beats;
    int due;
  } pending_read_t;
  pending_read_t reads[$];
  int cycle = 0;
  int unsigned w_words[$];
  int w_beats = 0;
  int outstanding_writes = 0;
  int outstanding_reads = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_ready <= 1'b0;
      wd_ready <= 1'b0;
      wb_valid <= 1'b0;
      wb_err   <= 1'b0;
      rq_ready <= 1'b0;
      rd_valid <= 1'b0;
      rd_last  <= 1'b0;
      rd_err   <= 1'b0;
    end else begin
      // Address channels
      if (wq_valid && wq_ready) begin
        burst_t b;
        b.address = wq_addr;
        b.beats   = wq_len + 1;
        if ((wq_addr & 40'hfff) + 16 * (wq_len + 1) > 40'h1000) begin
          $error("write burst crosses 4 KiB at %h len %0d", wq_addr, wq_len);
          errors++;
        end
        if (wq_len > 127) begin
          $error("write burst longer than 128 beats");
          errors++;
        end
        aw_queue.push_back(b);
        outstanding_writes++;
      end
      wq_ready <= (full_rate || ($urandom % 4 != 0)) && (outstanding_writes < 8) && !write_stall;

      // Write data
      if (wd_valid && wd_ready) begin
        if (aw_queue.size() == 0) begin
          $error("write data before its address");
          errors++;
        end else begin
          for (int k = 0; k < 4; k++) begin
            if (wd_strb[4*k+:4] == 4'hf) w_words.push_back(wd_data[32*k+:32]);
            else if (wd_strb[4*k+:4] == 4'h0) w_words.push_back(32'hdead_0000);
            else begin
              $error("partial word strobe %h", wd_strb);
              errors++;
            end
          end
          w_beats++;
          if (wd_last != (w_beats == aw_queue[0].beats)) begin
            $error("WLAST wrong at beat %0d of %0d", w_beats, aw_queue[0].beats);
            errors++;
          end
          if (wd_last) begin
            pending_write_t p;
            p.address = aw_queue[0].address;
            p.words = w_words;
            p.due = cycle + (fixed_latency ? latency_max : $urandom % latency_max);
            responses.push_back(p);
            void'(aw_queue.pop_front());
            w_words.delete();
            w_beats = 0;
          end
        end
      end
      wd_ready <= full_rate || ($urandom % 4 != 0);

      // Write responses in order; data lands now
      wb_valid <= 1'b0;
      if (responses.size() > 0 && responses[0].due <= cycle) begin
        for (int k = 0; k < responses[0].words.size(); k++) begin
          if (responses[0].words[k] != 32'hdead_0000)
            memory[responses[0].address+4*k] = responses[0].words[k];
        end
        void'(responses.pop_front());
        wb_valid <= 1'b1;
        outstanding_writes--;
      end

      // Reads
      if (rq_valid && rq_ready) begin
        pending_read_t r;
        r.address = rq_addr;
        r.beats = rq_len + 1;
        r.due = cycle + (fixed_latency ? latency_max : $urandom % latency_max);
        if ((rq_addr & 40'hfff) + 16 * (rq_len + 1) > 40'h1000) begin
          $error("read burst crosses 4 KiB");
          errors++;
        end
        reads.push_back(r);
        outstanding_reads++;
      end
      rq_ready <= (full_rate || ($urandom % 3 != 0)) && (outstanding_reads < 8) && !read_stall;
      rd_valid <= 1'b0;
      rd_last  <= 1'b0;
      if (reads.size() > 0 && reads[0].due <= cycle) begin
        for (int k = 0; k < 4; k++) rd_data[32*k+:32] <= mem_read(reads[0].address + 4 * k);
        read_beats[reads[0].address>>4] = read_beats.exists(reads[0].address >> 4) ?
            read_beats[reads[0].address>>4] + 1 : 1;
        rd_valid <= 1'b1;
        reads[0].address += 16;
        reads[0].beats--;
        if (reads[0].beats == 0) begin
          rd_last <= 1'b1;
          void'(reads.pop_front());
          outstanding_reads--;
        end
      end
    end
  end

  // ---------------------------------------------------------------
  // Events and unit drains
  // ---------------------------------------------------------------
  typedef struct {
    int tag;
    int beams;
    int count;
    int iq;
    int decimation;
    int compound;
    bit dropped;
  } event_t;
  event_t events[EVENTS_MAX];
  // Line mode of each beam, as the sequencer gives it
  bit beam_accumulate[EVENTS_MAX][BEAMS_MAX];
  int done_count = 0;
  int done_seen[4];
  int tag_uses[4];

  // Per event: line addresses at the hand-off, place among its tag's events,
  // and what the ports showed of it (-1 where nothing happened)
  longint unsigned event_line[EVENTS_MAX][BEAMS_MAX];
  int event_use[EVENTS_MAX];
  int tag_event[4];
  int accepted_count = 0;
  int event_last_taken[EVENTS_MAX];
  int event_drop_cycle[EVENTS_MAX];
  int event_done_cycle[EVENTS_MAX];
  int event_done_reports[EVENTS_MAX];
  int unit_taken[UNITS];
  bit drop_sent[EVENTS_MAX];

  // Values each event handed over, by event and byte address, dropped or not
  int unsigned staged[longint unsigned];

  function automatic longint unsigned staged_key(input int ev, input longint unsigned address);
    return (longint'(ev) << 48) | address;
  endfunction
  int drains_left;

  // Stage one output of one beam and record what frame memory must hold
  task automatic drive_output(input int unit, input int ev, input int beam, input int m,
                              input int outputs);
    longint unsigned address;
    longint unsigned key;
    int unsigned i_value, q_value;
    i_value = $urandom;
    i_value = {{8{i_value[23]}}, i_value[23:0]};
    q_value = $urandom;
    q_value = {{8{q_value[23]}}, q_value[23:0]};
    while (!full_rate && ($urandom % 3 == 0)) @(posedge clk);
    ot_valid[unit] <= 1'b1;
    ot_tag[2*unit+:2] <= events[ev].tag;
    ot_beam[BEAM_W*unit+:BEAM_W] <= beam;
    ot_sample[14*unit+:14] <= m;
    ot_line_last[unit] <= (m == outputs - 1);
    ot_data[64*unit+:64] <= {q_value, i_value};
    @(posedge clk);
    while (!ot_ready[unit]) begin
      // A beat of a dropped event not taken by the drop cycle is withdrawn,
      // as the units clear the tag's work in that cycle
      if (drop_sent[ev] || (drop_valid && drop_tag == events[ev].tag)) begin
        ot_valid[unit] <= 1'b0;
        return;
      end
      @(posedge clk);
    end
    ot_valid[unit] <= 1'b0;
    address = line_table[events[ev].tag][beam] + (events[ev].iq ? 8 * m : 4 * m);
    staged[staged_key(ev, address)] = i_value;
    if (events[ev].iq) staged[staged_key(ev, address+4)] = q_value;
    if (events[ev].dropped) return;
    // Units may deliver two events interleaved, and memory must end in event
    // order. A sum cannot be put back in order, so accumulating outputs must
    // come after every earlier event's.
    if (last_writer.exists(address) && last_writer[address] > ev) begin
      if (beam_accumulate[ev][beam])
        $fatal(
            1,
            "event %0d accumulates at %h after event %0d wrote it",
            ev,
            address,
            last_writer[address]
        );
      return;
    end
    last_writer[address] = ev;
    if (events[ev].iq) last_writer[address+4] = ev;
    if (beam_accumulate[ev][beam]) begin
      expected[address] = sat_add(expected.exists(address) ? expected[address] : 0, i_value);
      if (events[ev].iq)
        expected[address+4] = sat_add(
            expected.exists(address + 4) ? expected[address+4] : 0, q_value
        );
      key = (longint'(ev) << 48) | (address >> 4);
      if (!read_marked.exists(key)) begin
        read_marked[key] = 1'b1;
        reads_needed[address>>4] = reads_needed.exists(address >> 4) ?
            reads_needed[address>>4] + 1 : 1;
      end
    end else begin
      expected[address] = i_value;
      if (events[ev].iq) expected[address+4] = q_value;
    end
  endtask

  // One unit's beams of an event, in engine order, for input samples
  // first to last - 1
  task automatic drain_unit(input int unit, input int ev, input int first, input int last);
    int beams = events[ev].beams;
    int count = events[ev].count;
    int passes = (beams + UNITS - 1) / UNITS;
    int tiles = (count + 63) / 64;
    int d = events[ev].decimation;
    int outputs = events[ev].iq ? (count + d - 1) / d : count;
    for (int tile = 0; tile < tiles; tile++) begin
      for (int pass = 0; pass < passes; pass++) begin
        int beam = pass * UNITS + unit;
        if (beam < beams) begin
          for (int n = 64 * tile; n < 64 * tile + 64 && n < count; n++) begin
            if (n < first || n >= last) continue;
            if (events[ev].iq && (n % d != 0)) continue;
            drive_output(unit, ev, beam, events[ev].iq ? n / d : n, outputs);
          end
        end
      end
    end
  endtask

  // A stuck drain fails the test instead of hanging it
  localparam int DRAIN_LIMIT = 200000;

  // Outputs first to last - 1 of an event on units 0 to unit_count - 1, in
  // parallel
  task automatic drain_units(input int ev, input int unit_count, input int first, input int last);
    drains_left = unit_count;
    for (int u = 0; u < unit_count; u++) begin
      automatic int unit = u;
      fork
        begin
          drain_unit(unit, ev, first, last);
          drains_left--;
        end
      join_none
    end
    wait_drained(ev);
  endtask

  task automatic drain_event(input int ev, input int first, input int last);
    drain_units(ev, UNITS, first, last);
  endtask

  task automatic wait_drained(input int ev);
    int watchdog = 0;
    while (drains_left != 0 && watchdog < DRAIN_LIMIT) begin
      @(posedge clk);
      watchdog++;
    end
    if (drains_left != 0)
      $fatal(1, "event %0d: streams not drained after %0d cycles", ev, DRAIN_LIMIT);
  endtask

  // Header words used by the DMA, then the hand-off
  task automatic accept_event(input int ev);
    int tag = events[ev].tag;
    event_use[ev]  = tag_uses[tag];
    tag_event[tag] = ev;
    for (int b = 0; b < BEAMS_MAX; b++) event_line[ev][b] = line_table[tag][b];
    accepted_count = ev + 1;
    tag_uses[tag]++;
    hdr_table[tag] = '0;
    hdr_table[tag][5:0] = events[ev].beams;
    hdr_table[tag][13] = events[ev].iq;
    hdr_table[tag][18:16] = events[ev].decimation - 1;
    hdr_table[tag][31:24] = events[ev].compound;
    hdr_table[tag][64+:14] = events[ev].count - 1;
    // Words the DMA does not read carry junk
    for (int word = 15; word < 24; word++) hdr_table[tag][32*word+:32] = $urandom;
    for (int b = 0; b < BEAMS_MAX; b++) mode_table[tag][b] = beam_accumulate[ev][b];
    evt_accept <= 1'b1;
    evt_accept_tag <= tag;
    @(posedge clk);
    evt_accept <= 1'b0;
    // The header is taken a cycle after the hand-off, and the engine's
    // first output of the event comes far later than that
    repeat (2) @(posedge clk);
  endtask

  task automatic set_event(input int ev, input int tag, input int beams, input int count,
                           input int iq, input int decimation, input int compound);
    events[ev].tag = tag;
    events[ev].beams = beams;
    events[ev].count = count;
    events[ev].iq = iq;
    events[ev].decimation = decimation;
    events[ev].compound = compound;
    for (int b = 0; b < BEAMS_MAX; b++) beam_accumulate[ev][b] = (compound != 0);
    events[ev].dropped = 1'b0;
  endtask

  // Old frame memory contents under a line, which accumulate events add to
  task automatic fill_line(input longint unsigned address, input int bytes);
    for (longint unsigned a = address; a < address + bytes; a += 4) begin
      memory[a]   = $urandom;
      expected[a] = memory[a];
    end
  endtask

  // A dropped event's lines are undefined, and its reads may or may not go out
  task automatic free_line(input longint unsigned address, input int bytes);
    for (longint unsigned a = address & ~longint'(2047); a < address + bytes; a += 16) begin
      reads_free[a>>4] = 1'b1;
      for (int k = 0; k < 16; k += 4) expected.delete(a + k);
    end
  endtask

  task automatic drop_event(input int ev);
    events[ev].dropped = 1'b1;
    drop_valid <= 1'b1;
    drop_tag   <= events[ev].tag;
    @(posedge clk);
    drop_valid <= 1'b0;
    drop_sent[ev] = 1'b1;
  endtask

  task automatic wait_done(input int count, input int limit);
    int watchdog = 0;
    while (done_count < count && watchdog < limit) begin
      @(posedge clk);
      watchdog++;
    end
  endtask

  always @(posedge clk) begin
    if (lines_done) begin
      $display("tag %0d done at cycle %0d", lines_done_tag, cycle);
      note_done(lines_done_tag);
      done_count++;
      done_seen[lines_done_tag]++;
      if (lines_done_err) begin
        $error("unexpected bus error on tag %0d", lines_done_tag);
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------

  // Write, write, compounding onto the first lines, IQ, short, IQ compounding
  task automatic case_mixed();
    for (int ev = 0; ev < EVENTS; ev++) begin
      set_event(ev, ev % 4,
                (ev == 0) ? BEAMS_MAX : (ev == 1) ? 8 : (ev == 2) ? BEAMS_MAX : (ev == 3) ? 5 :
                (ev == 4) ? 3 : 5,
                (ev == 0) ? 700 : (ev == 1) ? 130 : (ev == 2) ? 700 : (ev == 3) ? 301 :
                (ev == 4) ? 3 : 129,
                (ev == 3 || ev == 5), (ev == 3) ? 3 : (ev == 5) ? 2 : 1,
                (ev == 2 || ev == 5) ? 1 : 0);
    end
    for (int ev = 0; ev < EVENTS; ev++) begin
      int tag = events[ev].tag;
      // Lines of one event must not overlap one another
      for (int b = 0; b < BEAMS_MAX; b++) begin
        if (ev == 2) line_table[tag][b] = line_table[0][b];
        else if (ev == 5) line_table[tag][b] = line_table[3][b%5];
        else
          line_table[tag][b] = 40'h10_0000_0000 + 40'h40000 * ev + 40'h1200 * b + 16 * ($urandom % 64);
      end
      @(posedge clk);
      accept_event(ev);
      @(posedge clk);
      drain_event(ev, 0, events[ev].count);
      // Keep at most four events in the DMA
      if (ev >= 3) wait_done(ev - 2, 20000);
    end
    wait_done(EVENTS, 20000);
    if (done_count != EVENTS) begin
      $error("only %0d of %0d events completed", done_count, EVENTS);
      errors++;
    end
  endtask

  // An accumulate event is dropped while its reads wait behind a stalled
  // read channel, and the next accumulate event takes the freed slots at
  // once. The dropped event's slots were allocated out of index order (its
  // second segments reuse the slots of an earlier event), so the queue still
  // holds their entries when the new event allocates them.
  task automatic case_drop_reuse();
    set_event(0, 0, UNITS, 64, 0, 1, 0);
    set_event(1, 1, BEAMS_MAX, 128, 0, 1, 1);
    set_event(2, 2, BEAMS_MAX, 128, 0, 1, 1);
    for (int b = 0; b < BEAMS_MAX; b++) begin
      line_table[0][b] = 40'h10_0000_0000 + 40'h1000 * b;
      line_table[1][b] = 40'h10_1000_0000 + 40'h1000 * b + 40'h800 - 64;
      line_table[2][b] = 40'h10_2000_0000 + 40'h1000 * b + 16 * ($urandom % 64);
      fill_line(line_table[2][b], 4 * 128);
    end

    // Complete slots of a plain event wait for a stalled write channel
    write_stall = 1'b1;
    read_stall  = 1'b1;
    accept_event(0);
    drain_event(0, 0, 64);

    // First segments of the accumulate event, four words each
    accept_event(1);
    drain_event(1, 0, 16);
    repeat (20) @(posedge clk);
    write_stall = 1'b0;
    wait_done(1, 20000);

    // Second segments take the plain event's slots, then the drop
    drain_event(1, 16, 40);
    repeat (10) @(posedge clk);
    drop_event(1);
    accept_event(2);
    for (int b = 0; b < BEAMS_MAX; b++) free_line(line_table[1][b], 4 * 128);
    fork
      begin
        repeat (300) @(posedge clk);
        read_stall = 1'b0;
      end
    join_none
    drain_event(2, 0, 128);
    wait_done(3, 40000);
    if (done_count != 3) begin
      $error("only %0d of 3 events completed", done_count);
      errors++;
    end
  endtask

  // An accumulate event is dropped while its reads are out on the bus, and
  // its open slots must be freed when the reads land, or it never completes
  task automatic case_drop_in_flight();
    set_event(0, 0, BEAMS_MAX, 128, 0, 1, 1);
    set_event(1, 1, BEAMS_MAX, 128, 0, 1, 0);
    for (int b = 0; b < BEAMS_MAX; b++) begin
      line_table[0][b] = 40'h10_7000_0000 + 40'h1000 * b + 16 * ($urandom % 64);
      line_table[1][b] = 40'h10_7100_0000 + 40'h1000 * b + 16 * ($urandom % 64);
    end
    accept_event(0);
    drain_event(0, 0, 40);
    repeat (20) @(posedge clk);
    drop_event(0);
    for (int b = 0; b < BEAMS_MAX; b++) free_line(line_table[0][b], 4 * 128);
    accept_event(1);
    drain_event(1, 0, 128);
    wait_done(2, 40000);
    if (done_count != 2) begin
      $error("only %0d of 2 events completed", done_count);
      errors++;
    end
  endtask

  // A short write sits in the send register while a stalled write channel
  // keeps its address, its slot already freed, and an accumulate read of the
  // same block reaches the head of the read queue
  task automatic case_send_hazard();
    set_event(0, 0, 1, 3, 0, 1, 0);
    set_event(1, 1, 1, 3, 0, 1, 1);
    line_table[0][0] = 40'h10_3000_0000 + 16 * ($urandom % 128);
    line_table[1][0] = line_table[0][0];
    fill_line(line_table[0][0], 16);

    write_stall = 1'b1;
    accept_event(0);
    drain_event(0, 0, 3);
    repeat (50) @(posedge clk);
    accept_event(1);
    drain_event(1, 0, 3);
    repeat (400) @(posedge clk);
    write_stall = 1'b0;
    wait_done(2, 20000);
    if (done_count != 2) begin
      $error("only %0d of 2 events completed", done_count);
      errors++;
    end
  endtask


  // Every beam's line crosses a 2 KiB boundary at the same output, so all
  // beams close a segment in one tile and open the next while the closed
  // slots wait for the bus. Written once, then summed onto.
  task automatic case_segments_in_step();
    full_rate = 1'b1;
    set_event(0, 0, BEAMS_MAX, 700, 0, 1, 0);
    set_event(1, 1, BEAMS_MAX, 700, 0, 1, 1);
    for (int b = 0; b < BEAMS_MAX; b++) begin
      line_table[0][b] = 40'h10_4000_0000 + 40'h2000 * b + 40'h800 - 4 * 96;
      line_table[1][b] = line_table[0][b];
    end
    // Twice as many slots as beams carry the plain event without a wait
    slot_watch = 1'b1;
    accept_event(0);
    drain_event(0, 0, events[0].count);
    wait_done(1, 40000);
    slot_watch = 1'b0;
    if (slot_waits != 0) begin
      $error("new words waited %0d cycles for a free slot", slot_waits);
      errors++;
    end
    accept_event(1);
    drain_event(1, 0, events[1].count);
    wait_done(2, 40000);
    if (done_count != 2) begin
      $error("only %0d of 2 events completed", done_count);
      errors++;
    end
  endtask

  bit slot_watch = 1'b0;
  int slot_waits = 0;

  always @(posedge clk) begin
    if (rst_n && slot_watch && dut.b_valid_reg && !dut.b_dropped && !dut.b_hit && !dut.free_found)
      slot_waits++;
  end

  // Accumulate events at the full bus rate: the units offer more than one
  // word per cycle, the slave answers at a fixed 480-cycle latency with no
  // back pressure, and the sender must never idle while a burst is ready
  task automatic case_full_rate();
    full_rate     = 1'b1;
    fixed_latency = 1'b1;
    rate_watch    = 1'b1;
    set_event(0, 0, BEAMS_MAX, 2048, 0, 1, 1);
    set_event(1, 1, BEAMS_MAX, 2048, 0, 1, 1);
    for (int b = 0; b < BEAMS_MAX; b++) begin
      line_table[0][b] = 40'h10_5000_0000 + 40'h4000 * b + 16 * ($urandom % 128);
      line_table[1][b] = line_table[0][b];
      fill_line(line_table[0][b], 4 * 2048);
    end
    for (int ev = 0; ev < 2; ev++) begin
      accept_event(ev);
      drain_event(ev, 0, events[ev].count);
    end
    wait_done(2, 40000);
    rate_watch = 1'b0;
    if (done_count != 2) begin
      $error("only %0d of 2 events completed", done_count);
      errors++;
    end
    $display("bus beats %0d in %0d cycles with a burst ready, sender idle %0d of them", rate_beats,
             rate_cycles, rate_idle);
    $display("new words waited %0d cycles for a bank queue", bank_waits);
    // A wait here would hold the IQ drain
    if (bank_waits != 0) begin
      $error("new words waited %0d cycles for a bank queue", bank_waits);
      errors++;
    end
  endtask

  // Lines at 16 mod 32 bytes, and IQ tiles that end inside a 32-byte word
  task automatic case_half_words();
    int decimations[4] = '{3, 5, 6, 7};
    set_event(0, 0, BEAMS_MAX, 300, 0, 1, 0);
    set_event(1, 1, BEAMS_MAX, 300, 0, 1, 1);
    for (int k = 0; k < 4; k++)
      set_event(2 + k, (2 + k) % 4, BEAMS_MAX, 401, 1, decimations[k], k % 2);
    for (int ev = 0; ev < 6; ev++) begin
      int tag = events[ev].tag;
      for (int b = 0; b < BEAMS_MAX; b++) begin
        if (ev == 1 || ev == 3 || ev == 5) line_table[tag][b] = line_table[events[ev-1].tag][b];
        else
          line_table[tag][b] = 40'h10_6000_0000 + 40'h40000 * ev + 40'h1200 * b + 32 * ($urandom % 64) + 16;
      end
      accept_event(ev);
      drain_event(ev, 0, events[ev].count);
      if (ev >= 3) wait_done(ev - 2, 20000);
    end
    wait_done(6, 20000);
    if (done_count != 6) begin
      $error("only %0d of 6 events completed", done_count);
      errors++;
    end
  endtask

  // A tag is handed out again only after the event that held it completed
  task automatic wait_tag_free(input int tag, input int limit);
    int watchdog = 0;
    while (done_seen[tag] < tag_uses[tag] && watchdog < limit) begin
      @(posedge clk);
      watchdog++;
    end
    if (done_seen[tag] < tag_uses[tag]) $fatal(1, "tag %0d not free after %0d cycles", tag, limit);
  endtask

  // Events handed over back to back, as many live as there are tags
  task automatic run_events(input int first, input int last);
    for (int ev = first; ev <= last; ev++) begin
      wait_tag_free(events[ev].tag, 40000);
      accept_event(ev);
      drain_event(ev, 0, events[ev].count);
    end
  endtask

  task automatic expect_done(input int count, input int limit);
    wait_done(count, limit);
    if (done_count != count) begin
      $error("only %0d of %0d events completed", done_count, count);
      errors++;
    end
  endtask

  // Beams of one event write or accumulate as each beam's mode says, in RF
  // and in IQ, onto lines that an earlier event wrote
  task automatic case_per_beam();
    set_event(0, 0, BEAMS_MAX, 300, 0, 1, 0);
    set_event(1, 1, BEAMS_MAX, 300, 0, 1, 1);
    set_event(2, 2, BEAMS_MAX, 300, 1, 2, 1);
    set_event(3, 3, BEAMS_MAX, 300, 0, 1, 0);
    for (int b = 0; b < BEAMS_MAX; b++) begin
      line_table[0][b] = 40'h10_8000_0000 + 40'h1000 * b + 16 * ($urandom % 128);
      for (int tag = 1; tag < 4; tag++) line_table[tag][b] = line_table[0][b];
      // Modes against the compounding index: a plain index with accumulating
      // beams, and an accumulating index with plain beams
      beam_accumulate[1][b] = (b % 3 != 1);
      beam_accumulate[2][b] = (b % 2 == 0);
      beam_accumulate[3][b] = (b % 4 == 3) || (b == 0);
    end
    run_events(0, 3);
    expect_done(4, 40000);
  endtask

  // Short accumulating events of 16 lines, then a plain event into those
  // lines at 480 cycles of latency. The plain event's bursts have no
  // read to wait for and are ready long before the last accumulating writes,
  // which wait for the chain of reads and responses before them.
  task automatic case_write_after_write();
    fixed_latency = 1'b1;
    set_event(0, 0, 16, 64, 0, 1, 0);
    for (int ev = 1; ev < 4; ev++) set_event(ev, ev, 16, 64, 0, 1, ev);
    set_event(4, 0, 16, 64, 0, 1, 0);
    set_event(5, 1, 16, 64, 0, 1, 1);
    for (int b = 0; b < 16; b++) begin
      // One segment of 256 bytes per line
      line_table[0][b] = 40'h10_9000_0000 + 40'h800 * b + 16 * ($urandom % 112);
      for (int tag = 1; tag < 4; tag++) line_table[tag][b] = line_table[0][b];
      beam_accumulate[5][b] = (b % 2 == 1);
    end
    run_events(0, 5);
    expect_done(6, 40000);
  endtask

  // Two events on every unit, with one unit starting late
  task automatic drain_skewed(input int first_ev, input int second_ev, input int late_unit,
                              input int delay);
    drains_left = UNITS;
    for (int u = 0; u < UNITS; u++) begin
      automatic int unit = u;
      fork
        begin
          if (unit == late_unit) repeat (delay) @(posedge clk);
          drain_unit(unit, first_ev, 0, events[first_ev].count);
          drain_unit(unit, second_ev, 0, events[second_ev].count);
          drains_left--;
        end
      join_none
    end
    wait_drained(second_ev);
  endtask

  // A plain write of each beam covers half of an earlier event's line of the
  // beam before it. First the earlier line's write waits for its read behind
  // a stalled read channel, then the earlier line is still being delivered by
  // a late unit while the later one is complete. The later event's bytes
  // must land last both times.
  task automatic case_partial_overlap();
    set_event(0, 0, BEAMS_MAX, 200, 0, 1, 1);
    set_event(1, 1, BEAMS_MAX, 200, 0, 1, 0);
    set_event(2, 2, BEAMS_MAX, 200, 0, 1, 0);
    set_event(3, 3, BEAMS_MAX, 200, 0, 1, 0);
    for (int b = 0; b < BEAMS_MAX; b++) begin
      line_table[0][b] = 40'h10_a000_0000 + 40'h1000 * b + 64;
      fill_line(line_table[0][b], 4 * 200);
      line_table[1][b] = (b == 0) ? 40'h10_a100_0000 : line_table[0][b-1] + 400;
      line_table[2][b] = 40'h10_a200_0000 + 40'h1000 * b + 64;
      line_table[3][b] = (b == 0) ? 40'h10_a300_0000 : line_table[2][b-1] + 400;
    end
    read_stall = 1'b1;
    run_events(0, 1);
    repeat (200) @(posedge clk);
    read_stall = 1'b0;
    expect_done(2, 40000);

    accept_event(2);
    accept_event(3);
    drain_skewed(2, 3, 0, 2000);
    expect_done(4, 40000);
  endtask

  // A chain of accumulating events with an event dropped before any output
  // and one dropped halfway on other lines. Neither may hold the reads of
  // the events after it.
  task automatic case_drop_chain();
    set_event(0, 0, BEAMS_MAX, 128, 0, 1, 0);
    set_event(1, 1, BEAMS_MAX, 128, 0, 1, 1);
    set_event(2, 2, BEAMS_MAX, 128, 0, 1, 2);
    set_event(3, 3, BEAMS_MAX, 128, 0, 1, 3);
    set_event(4, 0, BEAMS_MAX, 128, 0, 1, 4);
    set_event(5, 1, BEAMS_MAX, 128, 0, 1, 5);
    for (int b = 0; b < BEAMS_MAX; b++) begin
      line_table[0][b] = 40'h10_b000_0000 + 40'h1000 * b + 16 * ($urandom % 96);
      line_table[1][b] = line_table[0][b];
      line_table[2][b] = line_table[0][b];
      line_table[3][b] = 40'h10_b100_0000 + 40'h1000 * b + 16 * ($urandom % 96);
    end
    run_events(0, 1);

    // No output at all
    accept_event(2);
    repeat (5) @(posedge clk);
    drop_event(2);

    // Part of its outputs, then the drop
    accept_event(3);
    drain_event(3, 0, 40);
    drop_event(3);
    for (int b = 0; b < BEAMS_MAX; b++) free_line(line_table[3][b], 4 * 128);

    run_events(4, 5);
    expect_done(6, 40000);
  endtask

  // Requests held by an earlier write must leave right after its response.
  // The response frees its table entry at the next edge and the registered
  // hazard clears a cycle later, so a held read is shown two cycles after the
  // response. A burst starts then and shows its address a cycle later.
  localparam int READ_RELEASE = 2;
  localparam int BURST_RELEASE = 3;
  bit release_watch = 1'b0;
  longint unsigned release_aw[$];
  int block_response[longint unsigned];
  int read_delays[$];
  int write_delays[$];

  // Cycles since the last write response to an address's 2 KiB block
  function automatic int since_response(input longint unsigned address);
    if (!block_response.exists(address >> 11)) return -1;
    return cycle - block_response[address>>11];
  endfunction

  always @(posedge clk) begin
    if (rst_n && release_watch) begin
      if (wq_valid && wq_ready) begin
        release_aw.push_back(wq_addr);
        write_delays.push_back(since_response(wq_addr));
      end
      if (wb_valid) begin
        if (release_aw.size() == 0) begin
          $error("write response with no burst address seen");
          errors++;
        end else begin
          block_response[release_aw[0]>>11] = cycle;
          void'(release_aw.pop_front());
        end
      end
      if (rq_valid && rq_ready) read_delays.push_back(since_response(rq_addr));
    end
  end

  // A chain on one line at 480 cycles of latency: a write, three accumulating
  // events and a plain write. Each read waits only for the previous event's
  // write, and the last write only for the burst of the event before it.
  // Then an accumulating event waits on a stalled read channel while a later
  // plain event on other blocks must still write every line.
  task automatic case_prompt_release();
    int accepted;
    int watchdog;
    full_rate     = 1'b1;
    fixed_latency = 1'b1;
    set_event(0, 0, 1, 64, 0, 1, 0);
    for (int ev = 1; ev < 4; ev++) set_event(ev, ev, 1, 64, 0, 1, ev);
    set_event(4, 0, 1, 64, 0, 1, 0);
    line_table[0][0] = 40'h10_c000_0000 + 16 * ($urandom % 112);
    for (int tag = 1; tag < 4; tag++) line_table[tag][0] = line_table[0][0];
    release_watch = 1'b1;
    run_events(0, 4);
    expect_done(5, 40000);
    release_watch = 1'b0;

    if (read_delays.size() != 3 || write_delays.size() != 5) begin
      $error("chain saw %0d reads and %0d bursts, expected 3 and 5", read_delays.size(),
             write_delays.size());
      errors++;
    end else begin
      foreach (read_delays[k]) begin
        $display("read %0d left %0d cycles after the previous write's response", k + 1,
                 read_delays[k]);
        if (read_delays[k] < 0 || read_delays[k] > READ_RELEASE) begin
          $error("read %0d left %0d cycles after the response it waited for", k + 1,
                 read_delays[k]);
          errors++;
        end
      end
      $display("last burst left %0d cycles after the previous write's response", write_delays[4]);
      if (write_delays[4] < 0 || write_delays[4] > BURST_RELEASE) begin
        $error("last burst left %0d cycles after the response it waited for", write_delays[4]);
        errors++;
      end
    end

    // No read lands, so the accumulating bursts stay queued
    set_event(5, 1, 8, 64, 0, 1, 1);
    set_event(6, 2, 8, 64, 0, 1, 0);
    for (int b = 0; b < 8; b++) begin
      line_table[1][b] = 40'h10_c100_0000 + 40'h800 * b + 16 * ($urandom % 112);
      line_table[2][b] = 40'h10_c200_0000 + 40'h800 * b + 16 * ($urandom % 112);
      fill_line(line_table[1][b], 4 * 64);
    end
    read_stall = 1'b1;
    accepted   = 0;
    watchdog   = 0;
    fork
      run_events(5, 6);
      while (accepted < 8 && watchdog < 5000) begin
        @(posedge clk);
        if (wq_valid && wq_ready) accepted++;
        watchdog++;
      end
    join
    $display("%0d of 8 plain bursts left behind the waiting reads", accepted);
    if (accepted != 8) begin
      $error("%0d of 8 bursts of the later plain event left while the reads waited", accepted);
      errors++;
    end
    read_stall = 1'b0;
    expect_done(7, 40000);
  endtask

  // The sender is idle in a cycle without a beat. A burst counts as ready
  // when the send queue's head may start: its read has landed, its event is
  // live and a write slot is free. The watch allows the pipeline from the
  // start of a burst to its first beat.
  localparam int START_CYCLES = 8;
  bit rate_watch = 1'b0;
  int rate_beats = 0;
  int rate_cycles = 0;
  int rate_idle = 0;
  int ready_run = 0;
  int bank_waits = 0;

  always @(posedge clk) begin
    if (rst_n && rate_watch && dut.b_valid_reg && !dut.b_dropped && !dut.stage_new_ready)
      bank_waits++;
    if (rst_n && rate_watch) begin
      automatic
      bit
      burst_ready = dut.send_head_valid && dut.send_read_ok &&
          !dut.u_events.event_dropped_reg[dut.send_tag] && dut.writes_room;
      ready_run = burst_ready ? ready_run + 1 : 0;
      if (ready_run > START_CYCLES) begin
        rate_cycles++;
        if (wd_valid && wd_ready) rate_beats++;
        else begin
          rate_idle++;
          if (rate_idle <= 10)
            $error("sender idle at cycle %0d with a burst ready for %0d cycles", cycle, ready_run);
          errors++;
        end
      end
    end
  end

  // ---------------------------------------------------------------
  // Port log: bursts, reads, outputs taken, drops and completions
  // ---------------------------------------------------------------
  typedef struct {
    longint unsigned address;
    int beats;
    int issue;
    int accepted;
    int response;
    longint unsigned word_address[$];
    int unsigned word_value[$];
  } write_record_t;
  typedef struct {
    longint unsigned address;
    int beats;
    int issue;
  } read_record_t;
  write_record_t write_log[$];
  read_record_t read_log[$];
  bit port_watch = 1'b0;
  // A request address from the cycle it is first shown until it is taken
  typedef struct {
    int cycle;
    longint unsigned address;
    int len;
  } shown_t;
  shown_t write_shown = '{-1, 0, 0};
  shown_t read_shown = '{-1, 0, 0};
  int data_record = 0;
  int data_beat = 0;
  int response_record = 0;
  // Cycle in which each output was taken, by event and byte address
  int taken_at[longint unsigned];

  function automatic longint unsigned line_bytes(input int ev);
    int d = events[ev].decimation;
    if (events[ev].iq) return 8 * ((events[ev].count + d - 1) / d);
    return 4 * events[ev].count;
  endfunction

  // An address once shown stays unchanged until taken. Gives the cycle it
  // was first shown in the cycle it is taken, else -1.
  task automatic watch_request(input string channel, input bit valid, input bit ready,
                               input longint unsigned address, input int len, ref shown_t shown,
                               output int issued);
    issued = -1;
    if (valid) begin
      if (shown.cycle < 0) shown = '{cycle, address, len};
      else if (address != shown.address || len != shown.len) begin
        $error("%s address changed from %h while waiting, cycle %0d", channel, shown.address,
               cycle);
        errors++;
      end
      if (ready) begin
        issued = shown.cycle;
        shown.cycle = -1;
      end
    end else if (shown.cycle >= 0) begin
      $error("%s address %h withdrawn at cycle %0d", channel, shown.address, cycle);
      errors++;
      shown.cycle = -1;
    end
  endtask

  // A completion belongs to the oldest event of its tag not yet reported
  task automatic note_done(input int tag);
    int found = -1;
    for (int ev = 0; ev < accepted_count; ev++)
      if (events[ev].tag == tag && event_use[ev] == done_seen[tag]) found = ev;
    if (found < 0) begin
      if (port_watch) begin
        $error("completion on tag %0d at cycle %0d with no open event", tag, cycle);
        errors++;
      end
    end else begin
      event_done_reports[found]++;
      event_done_cycle[found] = cycle;
    end
  endtask

  always @(posedge clk) begin
    int issued;
    if (rst_n && port_watch) begin
      watch_request("write", wq_valid, wq_ready, wq_addr, wq_len, write_shown, issued);
      if (issued >= 0) begin
        write_record_t record;
        record.address = wq_addr;
        record.beats = wq_len + 1;
        record.issue = issued;
        record.accepted = cycle;
        record.response = -1;
        write_log.push_back(record);
      end

      if (wd_valid && wd_ready && data_record < write_log.size()) begin
        for (int k = 0; k < 4; k++) begin
          if (wd_strb[4*k+:4] == 4'hf) begin
            write_log[data_record].word_address.push_back(
                write_log[data_record].address + 16 * data_beat + 4 * k);
            write_log[data_record].word_value.push_back(wd_data[32*k+:32]);
          end
        end
        data_beat++;
        if (wd_last) begin
          data_record++;
          data_beat = 0;
        end
      end

      if (wb_valid && response_record < write_log.size()) begin
        write_log[response_record].response = cycle;
        response_record++;
      end

      watch_request("read", rq_valid, rq_ready, rq_addr, rq_len, read_shown, issued);
      if (issued >= 0) begin
        read_record_t record;
        record.address = rq_addr;
        record.beats   = rq_len + 1;
        record.issue   = issued;
        read_log.push_back(record);
      end

      for (int u = 0; u < UNITS; u++) begin
        if (ot_valid[u] && ot_ready[u]) begin
          automatic int ev = tag_event[ot_tag[2*u+:2]];
          automatic int beam = ot_beam[BEAM_W*u+:BEAM_W];
          automatic
          longint unsigned
          address = event_line[ev][beam] + (events[ev].iq ? 8 : 4) * ot_sample[14*u+:14];
          event_last_taken[ev] = cycle;
          unit_taken[u] = cycle;
          taken_at[staged_key(ev, address)] = cycle;
        end
      end

      if (drop_valid) event_drop_cycle[tag_event[drop_tag]] = cycle;
    end
  end

  // Burst checks against the events' own lines and the ordering rules of the
  // interface. The owner of a write is the event whose handed-over values it
  // carries. An accumulated write carries sums, so it goes to the oldest
  // accumulating event with the same segment that has no burst yet.
  localparam int COMPLETION_SLACK = 24;

  function automatic int beam_of(input int ev, input longint unsigned address);
    for (int b = 0; b < events[ev].beams; b++)
    if (address >= event_line[ev][b] && address < event_line[ev][b] + line_bytes(ev)) return b;
    return -1;
  endfunction

  function automatic longint unsigned segment_start(input int ev, input int b,
                                                    input longint unsigned address);
    longint unsigned block = address & ~longint'(2047);
    return (event_line[ev][b] > block) ? event_line[ev][b] : block;
  endfunction

  function automatic longint unsigned segment_stop(input int ev, input int b,
                                                   input longint unsigned address);
    longint unsigned block_end = (address & ~longint'(2047)) + 2048;
    longint unsigned line_end = event_line[ev][b] + line_bytes(ev);
    return (line_end < block_end) ? line_end : block_end;
  endfunction

  function automatic int segment_beats(input longint unsigned start, input longint unsigned stop);
    return int'(((stop - 1) >> 4) - (start >> 4) + 1);
  endfunction

  function automatic int segment_index(input int ev, input int b, input longint unsigned address);
    return int'((address >> 11) - (event_line[ev][b] >> 11));
  endfunction

  function automatic longint unsigned segment_key(input int ev, input int b, input int index);
    return (longint'(ev) << 16) | (longint'(b) << 8) | longint'(index);
  endfunction

  // Cycle in which an earlier event counts as delivered: its last output
  // taken, or its drop if that came first
  function automatic int delivered_cycle(input int ev);
    if (event_drop_cycle[ev] >= 0 &&
        (event_last_taken[ev] < 0 || event_drop_cycle[ev] < event_last_taken[ev]))
      return event_drop_cycle[ev];
    return event_last_taken[ev];
  endfunction

  // A request of an event is shown only after every earlier event delivered
  task automatic check_delivered(input string kind, input int owner, input longint unsigned address,
                                 input int issue);
    for (int ev = 0; ev < owner; ev++) begin
      if (delivered_cycle(ev) >= 0 && issue <= delivered_cycle(ev)) begin
        $error("event %0d %s %h shown at cycle %0d before event %0d delivered (cycle %0d)", owner,
               kind, address, issue, ev, delivered_cycle(ev));
        errors++;
      end
    end
  endtask

  function automatic int segment_count(input int ev, input int b);
    return int'(((event_line[ev][b] + line_bytes(ev) - 1) >> 11) - (event_line[ev][b] >> 11)) + 1;
  endfunction

  // Cycle in which the last output of a burst's words was taken
  function automatic int completed_cycle(input int ev, input int index);
    int done = -1;
    foreach (write_log[index].word_address[k]) begin
      longint unsigned key = staged_key(ev, write_log[index].word_address[k]);
      if (taken_at.exists(key) && taken_at[key] > done) done = taken_at[key];
    end
    return done;
  endfunction

  function automatic int data_owner(input int index);
    for (int ev = 0; ev < accepted_count; ev++) begin
      automatic bit match = 1'b1;
      foreach (write_log[index].word_address[k]) begin
        automatic longint unsigned key = staged_key(ev, write_log[index].word_address[k]);
        if (!staged.exists(key) || staged[key] != write_log[index].word_value[k]) begin
          match = 1'b0;
          break;
        end
      end
      if (match) return ev;
    end
    return -1;
  endfunction

  int write_owner[$];
  int write_beam[$];
  int write_segment[$];
  int segment_writes[longint unsigned];
  int segment_reads[longint unsigned];

  task automatic check_write_bursts();
    int last_index[longint unsigned];
    write_owner.delete();
    write_beam.delete();
    write_segment.delete();
    segment_writes.delete();
    foreach (write_log[i]) begin
      automatic int owner = -1;
      automatic int b = -1;
      automatic int index = -1;
      automatic longint unsigned first;
      automatic longint unsigned start;
      automatic longint unsigned stop;
      if (write_log[i].response < 0) begin
        $error("write burst %h had no response", write_log[i].address);
        errors++;
      end
      if (write_log[i].word_address.size() == 0) begin
        $error("write burst %h of %0d beats has no strobes", write_log[i].address,
               write_log[i].beats);
        errors++;
        write_owner.push_back(-1);
        write_beam.push_back(-1);
        write_segment.push_back(-1);
        continue;
      end
      first = write_log[i].word_address[0];
      owner = data_owner(i);
      if (owner < 0) begin
        for (int ev = 0; ev < accepted_count && owner < 0; ev++) begin
          automatic int beam = beam_of(ev, first);
          if (beam >= 0 && beam_accumulate[ev][beam] && !segment_writes.exists(
                  segment_key(ev, beam, segment_index(ev, beam, first))
              ) && segment_start(
                  ev, beam, first
              ) == first)
            owner = ev;
        end
      end
      if (owner >= 0) b = beam_of(owner, first);
      if (owner < 0) begin
        $error("write burst %h of %0d beats at cycle %0d carries no event's values",
               write_log[i].address, write_log[i].beats, write_log[i].issue);
        errors++;
      end else if (b < 0) begin
        $error(
            "write burst %h of %0d beats at cycle %0d carries event %0d's values outside its lines",
            write_log[i].address, write_log[i].beats, write_log[i].issue, owner);
        errors++;
        owner = -1;
      end else begin
        index = segment_index(owner, b, first);
        start = segment_start(owner, b, first);
        stop  = segment_stop(owner, b, first);
        if (write_log[i].address != (start & ~longint'(15)) || write_log[i].beats != segment_beats(
                start, stop
            ) || first != start || write_log[i].word_address.size() != (stop - start) / 4 ||
                write_log[i].word_address[$] != stop - 4) begin
          $error(
              "event %0d beam %0d segment %0d: burst %h of %0d beats writes %h to %h, expected %h of %0d beats writing %h to %h",
              owner, b, index, write_log[i].address, write_log[i].beats, first,
              write_log[i].word_address[$] + 4, start & ~longint'(15), segment_beats(start, stop),
              start, stop);
          errors++;
        end
        if (segment_writes.exists(segment_key(owner, b, index))) begin
          $error("event %0d beam %0d segment %0d written twice", owner, b, index);
          errors++;
          segment_writes[segment_key(owner, b, index)]++;
        end else segment_writes[segment_key(owner, b, index)] = 1;
        // Bursts of one beam's line in address order
        if (last_index.exists(
                segment_key(owner, b, 0)
            ) && last_index[segment_key(
                owner, b, 0
            )] >= index) begin
          $error("event %0d beam %0d: segment %0d issued after segment %0d", owner, b, index,
                 last_index[segment_key(owner, b, 0)]);
          errors++;
        end
        last_index[segment_key(owner, b, 0)] = index;
      end
      write_owner.push_back(owner);
      write_beam.push_back(b);
      write_segment.push_back(index);
    end
  endtask

  // Each live event's segments written exactly once, a dropped event's at
  // most once and only if its burst had started at the drop
  task automatic check_segments_written();
    for (int ev = 0; ev < accepted_count; ev++) begin
      for (int b = 0; b < events[ev].beams; b++) begin
        int segments = segment_count(ev, b);
        for (int index = 0; index < segments; index++) begin
          int count = segment_writes.exists(
              segment_key(ev, b, index)
          ) ? segment_writes[segment_key(
              ev, b, index
          )] : 0;
          if (!events[ev].dropped && count != 1) begin
            $error("event %0d beam %0d segment %0d written %0d times", ev, b, index, count);
            errors++;
          end
        end
      end
    end
    foreach (write_log[i]) begin
      automatic int owner = write_owner[i];
      if (owner >= 0 && events[owner].dropped) begin
        if (event_drop_cycle[owner] < 0) begin
          $error("event %0d was never dropped at the port", owner);
          errors++;
        end else if (write_log[i].issue > event_drop_cycle[owner] + 1) begin
          $error(
              "event %0d beam %0d segment %0d: burst shown at cycle %0d, %0d cycles after its drop",
              owner, write_beam[i], write_segment[i], write_log[i].issue,
              write_log[i].issue - event_drop_cycle[owner]);
          errors++;
        end else
          $display(
              "event %0d beam %0d segment %0d: burst shown at cycle %0d, its drop at %0d",
              owner,
              write_beam[i],
              write_segment[i],
              write_log[i].issue,
              event_drop_cycle[owner]
          );
      end
    end
  endtask

  // Write after write, delivery before issue, completion after responses
  task automatic check_write_order();
    for (int y = 0; y < write_log.size(); y++) begin
      int later = write_owner[y];
      if (later < 0) continue;
      check_delivered("burst", later, write_log[y].address, write_log[y].issue);
      for (int x = 0; x < write_log.size(); x++) begin
        longint unsigned x_first, x_last, y_first, y_last;
        if (write_owner[x] < 0 || write_owner[x] >= later) continue;
        x_first = write_log[x].word_address[0];
        x_last  = write_log[x].word_address[$];
        y_first = write_log[y].word_address[0];
        y_last  = write_log[y].word_address[$];
        if (x_first <= y_last && y_first <= x_last && write_log[y].issue <= write_log[x].response) begin
          $error(
              "event %0d burst %h shown at cycle %0d, before the response (cycle %0d) of event %0d's write of the same words",
              later, write_log[y].address, write_log[y].issue, write_log[x].response,
              write_owner[x]);
          errors++;
        end
      end
      // Bursts of one event in the order their segments are complete, given
      // some slack for the packing and the pick among units
      for (int x = 0; x < write_log.size(); x++) begin
        int x_done;
        int y_done;
        if (write_owner[x] != later || x == y) continue;
        x_done = completed_cycle(later, x);
        y_done = completed_cycle(later, y);
        if (x_done >= 0 && y_done >= 0 && x_done + COMPLETION_SLACK < y_done &&
            write_log[x].issue > write_log[y].issue) begin
          $error("event %0d: burst %h complete at cycle %0d shown after burst %h complete at %0d",
                 later, write_log[x].address, x_done, write_log[y].address, y_done);
          errors++;
        end
      end
    end
    for (int ev = 0; ev < accepted_count; ev++) begin
      if (event_done_reports[ev] != 1) begin
        $error("event %0d on tag %0d reported complete %0d times", ev, events[ev].tag,
               event_done_reports[ev]);
        errors++;
      end
    end
    foreach (write_log[i]) begin
      automatic int owner = write_owner[i];
      if (owner >= 0 && event_done_reports[owner] > 0 &&
          event_done_cycle[owner] <= write_log[i].response) begin
        $error(
            "event %0d reported complete at cycle %0d before its burst %h had its response (cycle %0d)",
            owner, event_done_cycle[owner], write_log[i].address, write_log[i].response);
        errors++;
      end
    end
  endtask

  // Each accumulating segment read once with its burst's address and length,
  // after every earlier event delivered and wrote its block
  task automatic check_reads();
    segment_reads.delete();
    foreach (read_log[r]) begin
      automatic int owner = -1;
      automatic int b = -1;
      automatic int index = -1;
      for (int ev = 0; ev < accepted_count && owner < 0; ev++) begin
        for (int beam = 0; beam < events[ev].beams && owner < 0; beam++) begin
          longint unsigned line = event_line[ev][beam];
          longint unsigned start;
          longint unsigned stop;
          if (!beam_accumulate[ev][beam]) continue;
          if (read_log[r].address + 16 <= line || read_log[r].address >= line + line_bytes(ev))
            continue;
          start =
              segment_start(ev, beam, (read_log[r].address < line) ? line : read_log[r].address);
          stop = segment_stop(ev, beam, start);
          index = segment_index(ev, beam, start);
          if (read_log[r].address == (start & ~longint'(15)) && read_log[r].beats == segment_beats(
                  start, stop
              ) && !segment_reads.exists(
                  segment_key(ev, beam, index)
              )) begin
            owner = ev;
            b = beam;
          end
        end
      end
      if (owner < 0) begin
        $error("read %h of %0d beats at cycle %0d is no accumulating segment", read_log[r].address,
               read_log[r].beats, read_log[r].issue);
        errors++;
        continue;
      end
      segment_reads[segment_key(owner, b, index)] = 1;
      check_delivered("read", owner, read_log[r].address, read_log[r].issue);
      foreach (write_log[x]) begin
        if (write_owner[x] < 0 || write_owner[x] >= owner) continue;
        if ((write_log[x].address >> 11) == (read_log[r].address >> 11) &&
            read_log[r].issue <= write_log[x].response) begin
          $error(
              "event %0d read %h shown at cycle %0d, before the response (cycle %0d) of event %0d's write to its block",
              owner, read_log[r].address, read_log[r].issue, write_log[x].response, write_owner[x]);
          errors++;
        end
      end
    end
    for (int ev = 0; ev < accepted_count; ev++) begin
      if (events[ev].dropped) continue;
      for (int b = 0; b < events[ev].beams; b++) begin
        int segments = segment_count(ev, b);
        if (!beam_accumulate[ev][b]) continue;
        for (int index = 0; index < segments; index++) begin
          if (!segment_reads.exists(segment_key(ev, b, index))) begin
            $error("event %0d beam %0d segment %0d never read", ev, b, index);
            errors++;
          end
        end
      end
    end
  endtask

  task automatic check_ports();
    if (write_shown.cycle >= 0 || read_shown.cycle >= 0 || data_record != write_log.size() ||
        response_record != write_log.size()) begin
      $error("bus not idle at the end: %0d bursts, %0d with data, %0d answered", write_log.size(),
             data_record, response_record);
      errors++;
    end
    check_write_bursts();
    check_segments_written();
    check_write_order();
    check_reads();
    $display("port checks: %0d write bursts, %0d reads, %0d events, %0d errors", write_log.size(),
             read_log.size(), accepted_count, errors);
  endtask

  // ---------------------------------------------------------------
  // Cases around the completion of a segment
  // ---------------------------------------------------------------

  // The last output of an event on one unit, with its drop in the cycle that
  // output is taken (after = 0) or that many cycles later
  task automatic last_output_with_drop(input int unit, input int ev, input int beam,
                                       input int after);
    int m = events[ev].count - 1;
    if (after == 0) begin
      fork
        drive_output(unit, ev, beam, m, events[ev].count);
        drop_event(ev);
      join
    end else begin
      drive_output(unit, ev, beam, m, events[ev].count);
      repeat (after - 1) @(posedge clk);
      drop_event(ev);
    end
    repeat (2) @(posedge clk);
    if (event_drop_cycle[ev] - unit_taken[unit] != after) begin
      $error("event %0d: drop at cycle %0d, last output taken at %0d, wanted %0d cycles apart", ev,
             event_drop_cycle[ev], unit_taken[unit], after);
      errors++;
    end
  endtask

  // A tag that is never free ends a sweep, whose checks then still run
  function automatic bit tag_free(input int tag);
    return done_seen[tag] >= tag_uses[tag];
  endfunction

  task automatic wait_round_tag(input int tag, output bit free);
    int watchdog = 0;
    while (!tag_free(
        tag
    ) && watchdog < 40000) begin
      @(posedge clk);
      watchdog++;
    end
    free = tag_free(tag);
    if (!free) begin
      $error("tag %0d not free after 40000 cycles, sweep ended", tag);
      errors++;
    end
  endtask

  // One event written (A, tag 0), then an event on tag 1 (B) dropped around
  // the completion of its last segment, then the next event on tag 1 (C).
  // With held set, B writes A's words, so A's outstanding writes hold every
  // burst of B and none may reach memory. Otherwise B's lines are its own and
  // a burst may go out only if it started by the drop. With together set,
  // every unit's last output is offered in one cycle and the drop comes that
  // many cycles after the offer instead.
  task automatic drop_round(input int first_ev, input int round, input bit held, input bit together,
                            input int after, output bit ran);
    int a = first_ev;
    int b = first_ev + 1;
    int c = first_ev + 2;
    int beams = together ? UNITS : 2;
    longint unsigned region = 40'h10_d000_0000 + 40'h40000 * round;
    set_event(a, 0, beams, 48, 0, 1, 0);
    set_event(b, 1, beams, 48, 0, 1, 0);
    set_event(c, 1, beams, 48, 0, 1, 0);
    wait_round_tag(0, ran);
    if (ran) wait_round_tag(1, ran);
    if (!ran) return;
    // Beam 0 crosses a 2 KiB boundary 16 outputs in, so B has two segments there
    for (int beam = 0; beam < beams; beam++) begin
      line_table[0][beam] = region + 40'h1000 * beam + ((beam == 0) ? 40'h800 - 64 : 40'h100 + 16 * beam);
      line_table[1][beam] = held ? line_table[0][beam] : line_table[0][beam] + 40'h10000;
    end
    accept_event(a);
    drain_units(a, beams, 0, 48);
    repeat (20) @(posedge clk);

    // B's bookkeeping drops it from the start, so its values never enter
    // the expected memory
    events[b].dropped = 1'b1;
    accept_event(b);
    if (!together) begin
      drains_left = 2;
      fork
        begin
          drain_unit(0, b, 0, 48);
          drains_left--;
        end
        begin
          drain_unit(1, b, 0, 47);
          drains_left--;
        end
      join_none
      wait_drained(b);
      repeat (20) @(posedge clk);
      last_output_with_drop(1, b, 1, after);
      $display("round %0d, %s: drop %0d cycles after the last output", round,
               held ? "held behind A" : "own lines", after);
    end else begin
      int last = -1;
      drain_units(b, beams, 0, 47);
      repeat (20) @(posedge clk);
      fork
        begin
          drain_units(b, beams, 47, 48);
        end
        begin
          repeat (after) @(posedge clk);
          drop_event(b);
        end
      join
      repeat (2) @(posedge clk);
      for (int u = 0; u < UNITS; u++) if (unit_taken[u] > last) last = unit_taken[u];
      $display(
          "round %0d: drop %0d cycles after the last outputs were offered, %0d after the last was taken",
          round, after, event_drop_cycle[b] - last);
    end

    // C may take tag 1 once B is reported complete
    wait_round_tag(1, ran);
    if (!ran) return;
    for (int beam = 0; beam < beams; beam++)
      line_table[1][beam] = region + 40'h20000 + 40'h1000 * beam + 40'h800 - 32 * (beam + 1);
    accept_event(c);
    drain_units(c, beams, 0, 48);
  endtask

  // Held and free rounds with the last output on one unit, or held rounds
  // with every unit's last output in one cycle
  task automatic case_drop_sweep(input bit together);
    int ev = 0;
    int round = 0;
    bit ran = 1'b1;
    full_rate = 1'b1;
    fixed_latency = 1'b1;
    port_watch = 1'b1;
    for (int variant = 0; variant < 2 && ran; variant++) begin
      if (together && variant == 1) break;
      for (int after = 0; after <= 6 && ran; after++) begin
        drop_round(ev, round, variant == 0, together, after, ran);
        ev += 3;
        round++;
      end
    end
    if (ran) expect_done(ev, 40000);
    repeat (20) @(posedge clk);
    check_ports();
  endtask

  // Two events write the same words. The later event's segment completes
  // while the earlier event's burst of those words is about to start,
  // waits for its address or is outstanding, so the later burst must wait
  // for the earlier write's response. The earlier event has one beam on
  // unit 0. The later one has two, and its beam 1 on unit 1 writes the
  // shared words, starting skew cycles after the earlier line.
  typedef struct {
    int earlier;
    int later;
    int skew;
    bit stalled;
    int completed;
  } hold_probe_t;
  hold_probe_t hold_probes[$];

  task automatic hold_round(input int first_ev, input int round, input int skew, input bit stalled,
                            output bit ran);
    int early = first_ev;
    int late = first_ev + 1;
    int offsets[3] = '{0, 16, -16};
    bit early_done = 1'b0;
    bit late_done = 1'b0;
    hold_probe_t probe;
    longint unsigned region = 40'h10_e000_0000 + 40'h8000 * round;
    set_event(early, 0, 1, 16, 0, 1, 0);
    set_event(late, 1, 2, 16, 0, 1, 0);
    wait_round_tag(0, ran);
    if (ran) wait_round_tag(1, ran);
    if (!ran) return;
    line_table[0][0] = region + 40'h100;
    line_table[1][0] = region + 40'h2000 + 40'h100;
    line_table[1][1] = region + 40'h100 + longint'(offsets[round%3]);
    accept_event(early);
    accept_event(late);
    write_stall = stalled;
    drains_left = 2;
    fork
      begin
        if (skew < 0) repeat (-skew) @(posedge clk);
        drain_unit(0, early, 0, 16);
        early_done = 1'b1;
        drain_unit(0, late, 0, 16);
        drains_left--;
      end
      begin
        if (skew > 0) repeat (skew) @(posedge clk);
        drain_unit(1, late, 0, 16);
        late_done = 1'b1;
        drains_left--;
      end
    join_none
    if (stalled) begin
      while (!(early_done && late_done)) @(posedge clk);
      repeat (12) @(posedge clk);
      write_stall = 1'b0;
    end
    wait_drained(late);
    repeat (2) @(posedge clk);
    probe.earlier = early;
    probe.later = late;
    probe.skew = skew;
    probe.stalled = stalled;
    probe.completed = -1;
    for (int m = 0; m < 16; m++) begin
      longint unsigned key = staged_key(late, event_line[late][1] + 4 * m);
      if (taken_at.exists(key) && taken_at[key] > probe.completed) probe.completed = taken_at[key];
    end
    hold_probes.push_back(probe);
  endtask

  task automatic case_hold_sweep();
    int ev = 0;
    int round = 0;
    int phases[5] = '{0, 0, 0, 0, 0};
    string names[5] = '{
        "still open",
        "about to start",
        "waiting for its address",
        "outstanding",
        "answered"
    };
    bit ran = 1'b1;
    full_rate = 1'b1;
    fixed_latency = 1'b1;
    port_watch = 1'b1;
    for (int skew = -3; skew <= 18 && ran; skew++) begin
      hold_round(ev, round, skew, 1'b0, ran);
      ev += 2;
      round++;
    end
    for (int skew = -3; skew <= 10 && ran; skew++) begin
      hold_round(ev, round, skew, 1'b1, ran);
      ev += 2;
      round++;
    end
    if (ran) expect_done(ev, 40000);
    repeat (20) @(posedge clk);
    check_ports();

    // Where the earlier burst of the shared words was when the later segment
    // completed, from the port log
    foreach (hold_probes[p]) begin
      int phase = -1;
      int later_issue = -1;
      int earlier_response = -1;
      foreach (write_log[i]) begin
        if (write_owner[i] == hold_probes[p].earlier) begin
          int c = hold_probes[p].completed;
          earlier_response = write_log[i].response;
          if (event_last_taken[hold_probes[p].earlier] >= c) phase = 0;
          else if (write_log[i].issue > c) phase = 1;
          else if (write_log[i].accepted > c) phase = 2;
          else if (write_log[i].response >= c) phase = 3;
          else phase = 4;
        end
        if (write_owner[i] == hold_probes[p].later && write_beam[i] == 1)
          later_issue = write_log[i].issue;
      end
      if (phase < 0 || later_issue < 0) begin
        $error("round %0d: a burst of the shared words is missing", p);
        errors++;
        continue;
      end
      phases[phase]++;
      $display(
          "skew %0d%s: earlier burst %s when the later segment completed (cycle %0d), later burst shown %0d cycles after the earlier response",
          hold_probes[p].skew, hold_probes[p].stalled ? " stalled" : "", names[phase],
          hold_probes[p].completed, later_issue - earlier_response);
    end
    for (int phase = 1; phase <= 3; phase++) begin
      $display("%0d rounds with the earlier burst %s", phases[phase], names[phase]);
      if (phases[phase] == 0) begin
        $error("no round with the earlier burst %s", names[phase]);
        errors++;
      end
    end
  endtask

  localparam int WORD_EVENTS = 10;
  longint unsigned event_place[WORD_EVENTS][BEAMS_MAX];

  // Segments of one 16-byte word or one value on every beam, so that
  // segments complete in consecutive cycles. Lines start one word before a
  // 2 KiB boundary and end one word or one value past it, or are one value,
  // one IQ pair or one word long, at either half of a 32-byte word.
  // Accumulating events add onto three of the line sets.
  task automatic case_one_word_segments();
    longint unsigned region = 40'h10_f000_0000;
    bit ran = 1'b1;
    full_rate  = 1'b1;
    port_watch = 1'b1;
    set_event(0, 0, BEAMS_MAX, 5, 0, 1, 0);
    set_event(1, 1, BEAMS_MAX, 1, 0, 1, 0);
    set_event(2, 2, BEAMS_MAX, 3, 1, 1, 0);
    set_event(3, 3, BEAMS_MAX, 5, 0, 1, 1);
    set_event(4, 0, BEAMS_MAX, 4, 0, 1, 0);
    set_event(5, 1, BEAMS_MAX, 3, 1, 1, 1);
    set_event(6, 2, BEAMS_MAX, 4, 0, 1, 0);
    set_event(7, 3, BEAMS_MAX, 1, 0, 1, 0);
    set_event(8, 0, BEAMS_MAX, 1, 1, 1, 0);
    set_event(9, 1, BEAMS_MAX, 1, 0, 1, 1);
    for (int ev = 0; ev < WORD_EVENTS; ev++) begin
      for (int b = 0; b < BEAMS_MAX; b++) begin
        longint unsigned place = region + 40'h100000 * ev + 40'h1000 * b;
        case (ev)
          0, 3: place = region + 40'h1000 * b + 40'h800 - 16;
          1, 7, 9: place = region + 40'h100000 + 40'h1000 * b + 16 * b;
          2, 5: place = region + 40'h200000 + 40'h1000 * b + 40'h800 - 16;
          4: place = place + 40'h800 - 16;
          6, 8: place = place + 16 * b;
          default: ;
        endcase
        event_place[ev][b] = place;
      end
    end
    for (int ev = 0; ev < WORD_EVENTS && ran; ev++) begin
      wait_round_tag(events[ev].tag, ran);
      if (!ran) break;
      for (int b = 0; b < BEAMS_MAX; b++) line_table[events[ev].tag][b] = event_place[ev][b];
      accept_event(ev);
      drain_event(ev, 0, events[ev].count);
    end
    if (ran) expect_done(WORD_EVENTS, 40000);
    repeat (20) @(posedge clk);
    check_ports();
  endtask

  // ---------------------------------------------------------------
  // Checks against the reference
  // ---------------------------------------------------------------
  task automatic check_memory();
    int words = 0;
    foreach (expected[address]) begin
      if (mem_read(address) !== expected[address]) begin
        if (errors < 20)
          $error("word at %h: expected %h, seen %h", address, expected[address], mem_read(address));
        errors++;
      end
    end
    // Every accumulate segment reads its old words exactly once
    foreach (reads_needed[word]) begin
      if (!reads_free.exists(
              word
          ) && (!read_beats.exists(
              word
          ) || read_beats[word] != reads_needed[word])) begin
        if (errors < 20)
          $error(
              "word at %h read %0d times, expected %0d",
              word << 4,
              read_beats.exists(
                  word
              ) ? read_beats[word] : 0,
              reads_needed[word]
          );
        errors++;
      end
    end
    foreach (read_beats[word]) begin
      if (!reads_free.exists(word) && !reads_needed.exists(word)) begin
        if (errors < 20) $error("word at %h read but never needed", word << 4);
        errors++;
      end
    end
    $display("checked %0d words and %0d read words, %0d errors", expected.num(),
             reads_needed.num(), errors);
  endtask

  initial begin
    if (!$value$plusargs("latency=%d", latency_max)) latency_max = 64;
    if (!$value$plusargs("case=%s", test_case)) test_case = "mixed";
    ot_valid = '0;
    ot_tag = '0;
    ot_beam = '0;
    ot_sample = '0;
    ot_line_last = '0;
    ot_data = '0;
    evt_accept = 1'b0;
    evt_accept_tag = 2'd0;
    drop_valid = 1'b0;
    drop_tag = 2'd0;
    for (int ev = 0; ev < EVENTS_MAX; ev++) begin
      event_last_taken[ev]   = -1;
      event_drop_cycle[ev]   = -1;
      event_done_cycle[ev]   = -1;
      event_done_reports[ev] = 0;
    end
    for (int u = 0; u < UNITS; u++) unit_taken[u] = -1;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    case (test_case)
      "mixed": case_mixed();
      "drop_reuse": case_drop_reuse();
      "send_hazard": case_send_hazard();
      "drop_in_flight": case_drop_in_flight();
      "segments_in_step": case_segments_in_step();
      "full_rate": case_full_rate();
      "half_words": case_half_words();
      "per_beam": case_per_beam();
      "write_after_write": case_write_after_write();
      "partial_overlap": case_partial_overlap();
      "drop_chain": case_drop_chain();
      "prompt_release": case_prompt_release();
      "drop_sweep": case_drop_sweep(1'b0);
      "drop_together": case_drop_sweep(1'b1);
      "hold_sweep": case_hold_sweep();
      "one_word_segments": case_one_word_segments();
      default: $fatal(1, "unknown case %s", test_case);
    endcase

    if (done_count < 4) begin
      for (int t = 0; t < 4; t++)
      $display(
          "tag %0d open %0d lines %0d beams %0d slots %0d writes %0d reads %0d dropped %0d",
          t,
          dut.u_events.event_open_reg[t],
          dut.u_events.event_lines_reg[t],
          dut.u_events.event_beams_reg[t],
          dut.u_events.event_slots_reg[t],
          dut.u_events.event_writes_reg[t],
          dut.u_events.event_reads_reg[t],
          dut.u_events.event_dropped_reg[t]
      );
    end
    repeat (10) @(posedge clk);
    check_memory();
    if (errors != 0) $error("dma test failed");
    $finish;
  end

endmodule
