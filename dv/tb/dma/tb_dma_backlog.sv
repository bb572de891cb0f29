// Output DMA backlog over events fired back to back at the cost limit
`include "dwd_defs.vh"

module tb_dma_backlog #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
);

  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);
  localparam integer BEAMS_MAX = UNITS * 4;
  localparam integer EVENTS_MAX = 64;
  localparam integer WRITES_MAX = `DWD_AXI_OUTSTANDING;
  localparam integer SEGMENT_BYTES = 2048;
  localparam integer TIMEOUT = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DMA ports
  reg  [       UNITS-1:0] s_ot_valid = '0;
  wire [       UNITS-1:0] s_ot_ready;
  reg  [     2*UNITS-1:0] s_ot_tag = '0;
  reg  [BEAM_W*UNITS-1:0] s_ot_beam = '0;
  reg  [    14*UNITS-1:0] s_ot_sample = '0;
  reg  [       UNITS-1:0] s_ot_line_last = '0;
  reg  [    64*UNITS-1:0] s_ot_data = '0;
  reg                     evt_accept = 1'b0;
  reg  [             1:0] evt_accept_tag = 2'd0;
  wire [             1:0] hdr_tag;
  wire [             1:0] line_tag;
  wire [      BEAM_W-1:0] line_beam;
  wire                    m_wq_valid;
  wire [            39:0] m_wq_addr;
  wire [             7:0] m_wq_len;
  wire                    m_wd_valid;
  wire [           127:0] m_wd_data;
  wire [            15:0] m_wd_strb;
  wire                    m_wd_last;
  reg                     m_wb_valid = 1'b0;
  wire                    m_rq_valid;
  reg                     m_rq_ready = 1'b0;
  wire [            39:0] m_rq_addr;
  wire [             7:0] m_rq_len;
  reg                     m_rd_valid = 1'b0;
  reg  [           127:0] m_rd_data = '0;
  reg                     m_rd_last = 1'b0;
  wire                    lines_done;
  wire [             1:0] lines_done_tag;
  wire                    lines_done_err;

  reg  [  `DWD_HDR_W-1:0] header                [0:3];
  reg  [            39:0] line_address          [0:3] [0:BEAMS_MAX-1];
  reg                     tag_accumulates       [0:3];

  dwd_dma #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ot_valid     (s_ot_valid),
      .s_ot_ready     (s_ot_ready),
      .s_ot_tag       (s_ot_tag),
      .s_ot_beam      (s_ot_beam),
      .s_ot_sample    (s_ot_sample),
      .s_ot_line_last (s_ot_line_last),
      .s_ot_data      (s_ot_data),
      .evt_accept     (evt_accept),
      .evt_accept_tag (evt_accept_tag),
      .hdr_tag        (hdr_tag),
      .hdr            (header[hdr_tag]),
      .line_tag       (line_tag),
      .line_beam      (line_beam),
      .line_addr      (line_address[line_tag][line_beam]),
      .line_accumulate(tag_accumulates[line_tag]),
      .drop_valid     (1'b0),
      .drop_tag       (2'd0),
      .m_wq_valid     (m_wq_valid),
      .m_wq_ready     (1'b1),
      .m_wq_addr      (m_wq_addr),
      .m_wq_len       (m_wq_len),
      .m_wd_valid     (m_wd_valid),
      .m_wd_ready     (1'b1),
      .m_wd_data      (m_wd_data),
      .m_wd_strb      (m_wd_strb),
      .m_wd_last      (m_wd_last),
      .m_wb_valid     (m_wb_valid),
      .m_wb_err       (1'b0),
      .m_rq_valid     (m_rq_valid),
      .m_rq_ready     (m_rq_ready),
      .m_rq_addr      (m_rq_addr),
      .m_rq_len       (m_rq_len),
      .m_rd_valid     (m_rd_valid),
      .m_rd_data      (m_rd_data),
      .m_rd_last      (m_rd_last),
      .m_rd_err       (1'b0),
      .lines_done     (lines_done),
      .lines_done_tag (lines_done_tag),
      .lines_done_err (lines_done_err),
      .flag_valid     (),
      .flag_tag       (),
      .flag_bits      ()
  );

  // Run settings
  int beams = BEAMS_MAX;
  int outputs = 288;
  int groups = 2;
  int event_count = 12;
  int latency = 480;
  int rated_expected = -1;
  bit accumulate = 1'b0;
  int passes;
  int cost;
  int event_cycles;
  int errors = 0;

  // ---------------------------------------------------------------
  // Bus slave: no back pressure, fixed latency from the last beat
  // ---------------------------------------------------------------
  typedef struct {
    longint unsigned address;
    int beats;
  } burst_t;
  typedef struct {
    longint unsigned address;
    int unsigned words[$];
    bit written[$];
    int due;
  } response_t;

  burst_t open_bursts[$];
  response_t waiting[$];
  int unsigned beat_words[$];
  bit beat_written[$];
  int beats_seen = 0;
  int outstanding = 0;
  int outstanding_peak = 0;
  int unsigned memory[longint unsigned];

  typedef struct {
    longint unsigned address;
    int beats;
    int due;
  } fetch_t;
  fetch_t fetches[$];
  int read_beats = 0;

  always @(posedge clk) begin : slave
    burst_t burst;
    response_t landing;
    fetch_t fetch;
    m_wb_valid <= 1'b0;
    if (rst_n) begin
      if (m_wq_valid) begin
        if ((m_wq_addr % 4096) + 16 * (m_wq_len + 1) > 4096) begin
          $error("burst at %h of %0d beats crosses 4 KiB", m_wq_addr, m_wq_len + 1);
          errors++;
        end
        burst.address = m_wq_addr;
        burst.beats   = m_wq_len + 1;
        open_bursts.push_back(burst);
        outstanding++;
        if (outstanding > outstanding_peak) outstanding_peak = outstanding;
      end

      if (m_wd_valid) begin
        for (int k = 0; k < 4; k++) begin
          beat_words.push_back(m_wd_data[32*k+:32]);
          beat_written.push_back(m_wd_strb[4*k+:4] == 4'hf);
          if (m_wd_strb[4*k+:4] != 4'hf && m_wd_strb[4*k+:4] != 4'h0) begin
            $error("partial word strobe %h", m_wd_strb);
            errors++;
          end
        end
        beats_seen++;
        if (open_bursts.size() == 0) begin
          $error("write data ahead of its address");
          errors++;
        end else if (m_wd_last != (beat_words.size() == 4 * open_bursts[0].beats)) begin
          $error("WLAST at beat %0d of a burst of %0d", beat_words.size() / 4,
                 open_bursts[0].beats);
          errors++;
        end else if (m_wd_last) begin
          landing.address = open_bursts[0].address;
          landing.words = beat_words;
          landing.written = beat_written;
          landing.due = cycle + latency;
          waiting.push_back(landing);
          void'(open_bursts.pop_front());
          beat_words.delete();
          beat_written.delete();
        end
      end

      // Responses in order, and the data lands with them
      if (waiting.size() > 0 && waiting[0].due <= cycle) begin
        foreach (waiting[0].words[k]) begin
          if (waiting[0].written[k]) memory[waiting[0].address+4*k] = waiting[0].words[k];
        end
        void'(waiting.pop_front());
        m_wb_valid <= 1'b1;
        outstanding--;
      end

      // Reads: as many outstanding as writes, data from the latency on
      m_rd_valid <= 1'b0;
      m_rd_last  <= 1'b0;
      if (m_rq_valid && m_rq_ready) begin
        if (!accumulate) begin
          $error("read at %h from a plain-write event", m_rq_addr);
          errors++;
        end
        if ((m_rq_addr % 4096) + 16 * (m_rq_len + 1) > 4096) begin
          $error("read at %h of %0d beats crosses 4 KiB", m_rq_addr, m_rq_len + 1);
          errors++;
        end
        fetch.address = m_rq_addr;
        fetch.beats = m_rq_len + 1;
        fetch.due = cycle + latency;
        fetches.push_back(fetch);
      end
      if (fetches.size() > 0 && fetches[0].due <= cycle) begin
        for (int k = 0; k < 4; k++)
        m_rd_data[32*k+:32] <= memory.exists(
            fetches[0].address + 4 * k
        ) ? memory[fetches[0].address+4*k] : 32'd0;
        m_rd_valid <= 1'b1;
        read_beats++;
        fetches[0].address += 16;
        fetches[0].beats--;
        if (fetches[0].beats == 0) begin
          m_rd_last <= 1'b1;
          void'(fetches.pop_front());
        end
      end
      m_rq_ready <= (fetches.size() < WRITES_MAX);
    end
  end

  // ---------------------------------------------------------------
  // Events: fired every event_cycles, handed over once their tag is free
  // ---------------------------------------------------------------
  int fire_cycle[EVENTS_MAX];
  int done_cycle[EVENTS_MAX];
  bit accepted[EVENTS_MAX];
  int live_event[4];
  int done_count = 0;
  int late_peak = 0;
  int unsigned expected[longint unsigned];

  always @(posedge clk) begin
    if (rst_n && lines_done) begin
      done_cycle[live_event[lines_done_tag]] = cycle;
      live_event[lines_done_tag] = -1;
      done_count++;
      if (lines_done_err) begin
        $error("bus error reported on tag %0d", lines_done_tag);
        errors++;
      end
    end
  end

  // Lines sit in their own 4 KiB, inside one 2 KiB segment each. In a
  // compounding run every event after the first sums onto the first's lines.
  function automatic longint unsigned line_of(int event_index, int beam);
    int frame = accumulate ? 0 : event_index;
    return 40'h20_0000_0000 + 40'h40000 * frame + 40'h1000 * beam + 32 * (beam % 8);
  endfunction

  function automatic bit sums(int event_index);
    return accumulate && event_index > 0;
  endfunction

  function automatic int unsigned saturated_sum(int unsigned old_value, int unsigned value);
    longint signed total = longint'(int'(old_value)) + longint'(int'(value));
    if (total > 64'sh7fff_ffff) total = 64'sh7fff_ffff;
    if (total < -64'sh8000_0000) total = -64'sh8000_0000;
    return total[31:0];
  endfunction

  task automatic hand_over(int event_index);
    int tag = event_index % 4;
    while (cycle < fire_cycle[event_index] || live_event[tag] >= 0) @(posedge clk);
    header[tag] = '0;
    header[tag][`DWD_CTL_BEAMS] = beams;
    header[tag][`DWD_CTL_GROUPS] = groups;
    header[tag][32*`DWD_HDR_OUTPUT+:14] = outputs - 1;
    for (int beam = 0; beam < BEAMS_MAX; beam++)
      line_address[tag][beam] = line_of(event_index, beam);
    tag_accumulates[tag] = sums(event_index);
    live_event[tag] = event_index;
    evt_accept <= 1'b1;
    evt_accept_tag <= tag;
    @(posedge clk);
    evt_accept <= 1'b0;
    @(posedge clk);
    accepted[event_index] = 1'b1;
  endtask

  // One unit's outputs in engine order (tile, pass, output). Each output is
  // offered at its slot of one per G cycles from the fire, or at once when
  // the unit is behind, so a stall is caught up as fast as the DMA takes it.
  task automatic unit_stream(int unit);
    for (int event_index = 0; event_index < event_count; event_index++) begin
      int slot = 0;
      wait (accepted[event_index]);
      for (int tile = 0; tile < (outputs + 63) / 64; tile++) begin
        for (int pass = 0; pass < passes; pass++) begin
          int beam = pass * UNITS + unit;
          for (int n = 64 * tile; n < outputs && n < 64 * tile + 64; n++) begin
            int unsigned value;
            longint unsigned address;
            value = $urandom;
            while (cycle < fire_cycle[event_index] + groups * slot) @(posedge clk);
            slot++;
            if (beam >= beams) continue;
            s_ot_valid[unit] <= 1'b1;
            s_ot_tag[2*unit+:2] <= event_index % 4;
            s_ot_beam[BEAM_W*unit+:BEAM_W] <= beam;
            s_ot_sample[14*unit+:14] <= n;
            s_ot_line_last[unit] <= (n == outputs - 1);
            s_ot_data[64*unit+:64] <= {32'd0, value};
            @(posedge clk);
            while (!s_ot_ready[unit]) @(posedge clk);
            s_ot_valid[unit] <= 1'b0;
            if (cycle - fire_cycle[event_index] - groups * (slot - 1) > late_peak)
              late_peak = cycle - fire_cycle[event_index] - groups * (slot - 1);
            address = line_of(event_index, beam) + 4 * n;
            expected[address] = sums(event_index) ? saturated_sum(expected[address], value) : value;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------
  // Prediction from the output rule
  // ---------------------------------------------------------------
  // Each event completes later than the one before, counted from its fire,
  // by what its write slots or beats take beyond the event time.
  real line_bytes;
  real demand;
  real burst_rate;
  real slot_cycles;
  real beat_cycles;
  real chain_cycles;
  real busiest;
  real predicted_growth;
  real tolerance;
  real lag_bound;
  bit  rated;
  int  line_beats;

  task automatic predict();
    int beats = (4 * outputs + 15) / 16;
    int waves;
    line_beats = beats;
    line_bytes = 4.0 * outputs;
    demand = 4.0 * beams / cost;
    burst_rate = WRITES_MAX * line_bytes / (latency + beats);
    slot_cycles = real'(beams) * (latency + beats) / WRITES_MAX;
    beat_cycles = real'(beams) * beats;
    chain_cycles = accumulate ? 2.0 * (latency + beats) : 0.0;
    rated = (demand <= 16.0) && (burst_rate >= demand) && (chain_cycles <= event_cycles);

    // The slowest of the three decides
    busiest = slot_cycles;
    if (beat_cycles > busiest) busiest = beat_cycles;
    if (chain_cycles > busiest) busiest = chain_cycles;
    predicted_growth = (busiest > event_cycles) ? busiest - event_cycles : 0.0;
    tolerance = (predicted_growth / 10.0 > 16.0) ? predicted_growth / 10.0 : 16.0;

    // At a rated point the bus takes each event's bursts in one event time,
    // so an event completes within its own bursts' write time after its last
    // output, with one tile of engine time for the pipeline
    waves = (beams + WRITES_MAX - 1) / WRITES_MAX;
    lag_bound = beat_cycles + latency;
    if (waves * (latency + beats) > lag_bound) lag_bound = waves * (latency + beats);
    lag_bound += 64 * cost;
    if (accumulate) lag_bound += latency + beats;

    $display("%0d beams of %0d outputs, G %0d, C %0d: event %0d cycles, %0.2f bytes per cycle",
             beams, outputs, groups, cost, event_cycles, demand);
    $display("segments of %0.0f bytes carry %0.2f bytes per cycle at latency %0d: %s", line_bytes,
             burst_rate, latency, rated ? "rated" : "outside the rule");
    $display("per event: write slots %0.1f, beats %0.0f, chain %0.0f cycles", slot_cycles,
             beat_cycles, chain_cycles);
    $display("predicted growth %0.1f +- %0.1f cycles per event", predicted_growth, tolerance);
  endtask

  // Least-squares slope of the lag over the events after the first two
  task automatic judge();
    real sum_x = 0.0, sum_y = 0.0, sum_xx = 0.0, sum_xy = 0.0, slope;
    int lag, lag_peak = -TIMEOUT;
    int points = 0;
    for (int k = 0; k < event_count; k++) begin
      lag = done_cycle[k] - fire_cycle[k] - event_cycles;
      $display("event %0d fired %0d done %0d lag %0d", k, fire_cycle[k], done_cycle[k], lag);
      if (lag > lag_peak) lag_peak = lag;
      if (k >= 2) begin
        sum_x += k;
        sum_y += lag;
        sum_xx += real'(k) * k;
        sum_xy += real'(k) * lag;
        points++;
      end
    end
    slope = (points * sum_xy - sum_x * sum_y) / (points * sum_xx - sum_x * sum_x);
    $display("lag grows %0.1f cycles per event, predicted %0.1f; peak lag %0d, bound %0.0f", slope,
             predicted_growth, lag_peak, lag_bound);
    $display("%0d write beats, %0d read beats, at most %0d writes outstanding", beats_seen,
             read_beats, outstanding_peak);
    $display("an output was taken up to %0d cycles after its slot", late_peak);

    if (slope < predicted_growth - tolerance || slope > predicted_growth + tolerance) begin
      $error("lag grows %0.1f cycles per event, outside %0.1f +- %0.1f", slope, predicted_growth,
             tolerance);
      errors++;
    end
    if (rated && lag_peak > lag_bound) begin
      $error("peak lag %0d above the bound of %0.0f", lag_peak, lag_bound);
      errors++;
    end
    // A unit's second tile buffer covers a wait of one tile pass, and a
    // longer one stalls the engine
    if (rated && late_peak > 64 * groups) begin
      $error("an output waited %0d cycles, more than one tile pass", late_peak);
      errors++;
    end
    if (read_beats != (accumulate ? (event_count - 1) * beams * line_beats : 0)) begin
      $error("%0d read beats, but the accumulating lines hold %0d", read_beats,
             accumulate ? (event_count - 1) * beams * line_beats : 0);
      errors++;
    end
    if (outstanding_peak > WRITES_MAX) begin
      $error("%0d writes outstanding, more than %0d", outstanding_peak, WRITES_MAX);
      errors++;
    end
  endtask

  task automatic check_memory();
    int mismatches = 0;
    foreach (expected[address]) begin
      int unsigned seen;
      seen = memory.exists(address) ? memory[address] : 32'hdead_beef;
      if (!memory.exists(address) || seen !== expected[address]) begin
        if (mismatches < 20)
          $error("word at %h: expected %h, seen %h", address, expected[address], seen);
        mismatches++;
      end
    end
    foreach (memory[address]) begin
      if (!expected.exists(address)) begin
        if (mismatches < 20) $error("word at %h written, but no line covers it", address);
        mismatches++;
      end
    end
    $display("checked %0d words, %0d mismatches", expected.num(), mismatches);
    errors += mismatches;
  endtask

  initial begin : run
    automatic int watchdog = 0;
    void'($value$plusargs("beams=%d", beams));
    void'($value$plusargs("outputs=%d", outputs));
    void'($value$plusargs("groups=%d", groups));
    void'($value$plusargs("events=%d", event_count));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("rated=%d", rated_expected));
    accumulate = $test$plusargs("accumulate");
    passes = (beams + UNITS - 1) / UNITS;
    cost = groups * passes;
    event_cycles = outputs * cost;
    if (beams < 1 || beams > BEAMS_MAX || event_count < 5 || event_count > EVENTS_MAX ||
        4 * outputs + 32 * 7 > SEGMENT_BYTES || cost < 8)
      $fatal(1, "run settings outside what this testbench measures");
    predict();
    if (rated_expected != int'(rated))
      $fatal(1, "the rule gives %0d for rated, the run asks for %0d", rated, rated_expected);

    for (int tag = 0; tag < 4; tag++) live_event[tag] = -1;
    for (int k = 0; k < event_count; k++) begin
      accepted[k]   = 1'b0;
      done_cycle[k] = -1;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    for (int k = 0; k < event_count; k++) fire_cycle[k] = cycle + 8 + k * event_cycles;

    for (int u = 0; u < UNITS; u++) begin
      automatic int unit = u;
      fork
        unit_stream(unit);
      join_none
    end
    for (int k = 0; k < event_count; k++) hand_over(k);
    while (done_count < event_count && watchdog < TIMEOUT) begin
      @(posedge clk);
      watchdog++;
    end
    if (done_count != event_count)
      $fatal(1, "%0d of %0d events completed", done_count, event_count);
    repeat (4) @(posedge clk);

    judge();
    check_memory();
    if (errors != 0) $fatal(1, "dma backlog test failed with %0d errors", errors);
    $display("dma backlog test passed");
    $finish;
  end

endmodule
