// Focusing generator testbench: events from the case file, every block
// header and every delay checked against the bit-exact model's stream
`timescale 1ns / 1ps

module tb_focus;

  parameter integer LANES = 8;
  parameter integer UNITS = 4;

  localparam integer PAIRS = LANES * UNITS;
  localparam integer DELAY_W = 20 * PAIRS;
  localparam integer HEADER_W = DELAY_W + 50;
  localparam integer GROUPS_MAX = (LANES == 16) ? 16 : 8;
  localparam integer BEAMS_MAX = 4 * UNITS;
  localparam integer BEAM_W = (UNITS == 8) ? 5 : 4;
  localparam integer HEADER_WORDS = 24;
  localparam integer EVENT_WORDS = HEADER_WORDS + 5 * BEAMS_MAX;
  localparam integer TABLE_WORDS = 2 * GROUPS_MAX * LANES;
  localparam integer MAX_EVENTS = 32;
  localparam integer MAX_HEADERS = 4096;
  localparam integer MAX_OUTPUTS = 65536;
  localparam integer TIMEOUT = 2000000;
  localparam integer CONTROL_WORDS = 13;

  // Control words of an event, in the order of control.hex
  localparam integer C_TAG = 0;
  localparam integer C_OFFER_GAP = 1;
  localparam integer C_DROP_AFTER_HEADER = 2;
  localparam integer C_STALL_AFTER_TAKEN = 3;
  localparam integer C_STALL_TAKEN_LENGTH = 4;
  localparam integer C_STALL_AFTER_OUTPUTS = 5;
  localparam integer C_STALL_OUTPUTS_LENGTH = 6;
  localparam integer C_DROP_IN_STALL = 7;
  localparam integer C_DROP_IN_HOLD = 8;
  localparam integer C_KEEP_TABLE = 9;
  localparam integer C_ALONE = 10;
  localparam integer C_TAKEN_IN_STALL = 11;
  localparam integer C_DROP_BACK = 12;
  localparam integer NEVER = -1;

  // A run in which nothing moves for this long has hung. It is longer than
  // any consumer stall of the case files.
  localparam integer HANG_CYCLES = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  reg                evt_valid = 1'b0;
  wire               evt_ready;
  reg  [        1:0] evt_tag = 2'd0;
  wire [        1:0] hdr_tag;
  reg  [      767:0] hdr_words_by_tag  [0:3];
  wire               beam_req;
  wire [        1:0] beam_tag;
  wire [ BEAM_W-1:0] beam_index;
  reg  [      159:0] beam_words;
  reg  [      159:0] beam_by_tag       [0:3] [0:BEAMS_MAX-1];
  reg                tbl_valid = 1'b0;
  reg  [        2:0] tbl_table = 3'd0;
  reg                tbl_bank = 1'b0;
  reg  [       10:0] tbl_addr = 11'd0;
  reg                tbl_write = 1'b0;
  reg  [       31:0] tbl_wdata = 32'd0;
  wire               tbl_ready;
  wire [       31:0] tbl_rdata;
  wire               fb_valid;
  reg                fb_ready;
  wire [       33:0] fb_context;
  wire [DELAY_W-1:0] fb_first_delay;
  wire [       15:0] fb_hold_sample;
  wire               fc_valid;
  reg                fc_ready;
  wire [DELAY_W-1:0] fc_delay;
  wire               fc_last;
  wire [        1:0] fc_tag;
  reg                drop_valid = 1'b0;
  reg  [        1:0] drop_tag = 2'd0;

  dwd_focus #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .evt_valid     (evt_valid),
      .evt_ready     (evt_ready),
      .evt_tag       (evt_tag),
      .hdr_tag       (hdr_tag),
      .hdr_words     (hdr_words_by_tag[hdr_tag]),
      .beam_req      (beam_req),
      .beam_tag      (beam_tag),
      .beam_index    (beam_index),
      .beam_words    (beam_words),
      .tbl_valid     (tbl_valid),
      .tbl_table     (tbl_table),
      .tbl_bank      (tbl_bank),
      .tbl_addr      (tbl_addr),
      .tbl_write     (tbl_write),
      .tbl_wdata     (tbl_wdata),
      .tbl_ready     (tbl_ready),
      .tbl_rdata     (tbl_rdata),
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

  // Beam entries, one cycle after the request
  always @(posedge clk) begin
    if (beam_req) beam_words <= beam_by_tag[beam_tag][beam_index];
  end

  // Case data from the model
  reg [31:0] stim[0:MAX_EVENTS*EVENT_WORDS-1];
  reg [19:0] elements[0:MAX_EVENTS*TABLE_WORDS-1];
  reg [HEADER_W-1:0] exp_header[0:MAX_HEADERS-1];
  reg [DELAY_W:0] exp_output[0:MAX_OUTPUTS-1];
  reg [31:0] counts[0:2+2*MAX_EVENTS];
  reg [31:0] drops[0:3*MAX_EVENTS-1];
  reg [31:0] timing[0:3*MAX_EVENTS-1];
  reg [31:0] controls[0:CONTROL_WORDS*MAX_EVENTS-1];
  integer header_late;
  integer idle;
  string dir;

  integer events;
  integer header_total;
  integer output_total;
  integer headers_seen = 0;
  integer outputs_seen = 0;
  integer errors = 0;
  integer checks = 0;
  integer seed = 1;
  integer backpressure = 30;
  bit trace = 1'b0;

  // Expected stream positions of every event
  integer header_goal[0:MAX_EVENTS-1];
  integer output_goal[0:MAX_EVENTS-1];
  integer output_start[0:MAX_EVENTS-1];
  integer accept_cycle[0:MAX_EVENTS-1];
  reg [MAX_EVENTS-1:0] accepted = '0;
  reg [MAX_EVENTS-1:0] drop_sent = '0;
  reg [MAX_EVENTS-1:0] stray_sent = '0;
  integer cycles = 0;
  integer last_output_cycle = 0;
  integer first_header_cycle[0:MAX_EVENTS-1];
  integer last_output_of[0:MAX_EVENTS-1];
  integer drop_cycle[0:MAX_EVENTS-1];
  integer errors_of[0:MAX_EVENTS-1];
  integer stall_start[0:MAX_EVENTS-1];
  integer stall_length[0:MAX_EVENTS-1];
  reg [MAX_EVENTS-1:0] header_seen = '0;
  reg stalled = 1'b0;
  reg stall_now;
  integer last_progress = 0;

  // Tags dropped and not yet taken again. Like the window bank, the
  // consumer takes and discards a header or beat of such a tag.
  reg [3:0] tag_dead = 4'd0;
  integer discarded = 0;

  // Controls of an event from the case file
  function automatic integer control_of(input integer k, input integer word);
    return int'(controls[CONTROL_WORDS*k+word]);
  endfunction

  function automatic bit [1:0] tag_of(input integer k);
    return controls[CONTROL_WORDS*k+C_TAG][1:0];
  endfunction

  // Drops timed from the first header or from the start of a stall
  function automatic bit late_drop_due(input integer k);
    integer after_header;
    integer in_stall;
    after_header = control_of(k, C_DROP_AFTER_HEADER);
    in_stall = control_of(k, C_DROP_IN_STALL);
    return (after_header != NEVER && header_seen[k] &&
            cycles >= first_header_cycle[k] + after_header) ||
           (in_stall != NEVER && stall_start[k] != NEVER && cycles >= stall_start[k] + in_stall);
  endfunction

  function automatic bit event_done(input integer k);
    return accepted[k] && headers_seen >= header_goal[k] && outputs_seen >= output_goal[k];
  endfunction

  function automatic integer header_start(input integer k);
    return (k == 0) ? 0 : header_goal[k-1];
  endfunction

  // Event of the next expected output, for the tag check
  function automatic integer output_event(input integer index);
    integer k;
    output_event = events - 1;
    for (k = events - 1; k >= 0; k = k - 1) if (index < output_goal[k]) output_event = k;
  endfunction

  // Block headers and delays. Like the window bank, the consumer takes a
  // block's header before its outputs.
  integer blocks_out = 0;
  integer p;
  reg fb_random = 1'b0;
  reg fc_random = 1'b0;

  // Backpressure of the event whose outputs stream
  integer stall;

  always @(posedge clk) begin
    stall = timing[3*output_event(outputs_seen)+2];
    if (stall == -1) stall = backpressure;
    fb_random <= ($urandom_range(99) >= stall);
    fc_random <= ($urandom_range(99) >= stall);
  end

  always @* begin
    fb_ready = rst_n && fb_random && !stalled;
    fc_ready = rst_n && fc_random && !stalled && (headers_seen > blocks_out);
  end

  integer next_headers;
  integer next_outputs;
  integer next_blocks;
  integer d;
  reg [31:0] drop_outputs;
  reg [31:0] drop_cycles;
  reg [31:0] stray_cycles;
  integer stall_outputs;

  always @(posedge clk) begin
    next_headers = headers_seen;
    next_outputs = outputs_seen;
    next_blocks  = blocks_out;
    if (rst_n) cycles = cycles + 1;
    if (trace && fb_valid && fb_ready) begin
      $display("cycle %0d: header %0d taken, context %h hold %0d", cycles, headers_seen, fb_context,
               fb_hold_sample);
    end
    if (trace && fc_valid && fc_ready && fc_last) begin
      $display("cycle %0d: last output of a block taken, output %0d, tag %0d", cycles,
               outputs_seen, fc_tag);
    end
    if (fb_valid && fb_ready && tag_dead[fb_context[1:0]]) begin
      discarded = discarded + 1;
    end else if (fb_valid && fb_ready) begin
      if (headers_seen >= header_total) begin
        $error("extra block header %h", fb_context);
        errors = errors + 1;
      end else if ({fb_hold_sample, fb_first_delay, fb_context} !== exp_header[headers_seen]) begin
        for (d = 0; d < events; d = d + 1) begin
          if (headers_seen >= header_start(d) && headers_seen < header_goal[d]) begin
            errors_of[d] = errors_of[d] + 1;
          end
        end
        if (errors < 20) begin
          $error(
              "header %0d: context %h hold %0d, expected context %h hold %0d%s", headers_seen,
              fb_context, fb_hold_sample, exp_header[headers_seen][33:0],
              exp_header[headers_seen][HEADER_W-1-:16],
              (fb_first_delay !== exp_header[headers_seen][34+:DELAY_W]) ? ", first delays differ" : "");
        end
        errors = errors + 1;
      end
      checks = checks + 1;
      for (d = 0; d < events; d = d + 1) begin
        if (accepted[d] && headers_seen == header_start(d)) begin
          $display("event %0d: first header %0d cycles after it was taken", d,
                   cycles - accept_cycle[d]);
          first_header_cycle[d] = cycles;
          header_seen[d] = 1'b1;
        end
      end
      next_headers = next_headers + 1;
    end
    if (fc_valid && fc_ready && tag_dead[fc_tag]) begin
      discarded = discarded + 1;
    end else if (fc_valid && fc_ready) begin
      if (outputs_seen >= output_total) begin
        $error("extra output");
        errors = errors + 1;
      end else begin
        if ({fc_last, fc_delay} !== exp_output[outputs_seen] ||
            fc_tag !== tag_of(output_event(outputs_seen))) begin
          errors_of[output_event(outputs_seen)] = errors_of[output_event(outputs_seen)] + 1;
          if (errors < 20) begin
            for (p = 0; p < PAIRS; p = p + 1) begin
              if (fc_delay[20*p+:20] !== exp_output[outputs_seen][20*p+:20]) begin
                $error("output %0d pair %0d: delay %0d, expected %0d", outputs_seen, p,
                       fc_delay[20*p+:20], exp_output[outputs_seen][20*p+:20]);
              end
            end
            if (fc_last !== exp_output[outputs_seen][DELAY_W]) begin
              $error("output %0d: last %b", outputs_seen, fc_last);
            end
            if (fc_tag !== tag_of(output_event(outputs_seen))) begin
              $error("output %0d: tag %0d", outputs_seen, fc_tag);
            end
          end
          errors = errors + 1;
        end
        checks = checks + 1;
      end
      for (d = 0; d < events; d = d + 1) begin
        if (outputs_seen == output_goal[d] - 1) last_output_of[d] = cycles;
      end
      next_outputs = next_outputs + 1;
      last_output_cycle = cycles;
      if (fc_last) next_blocks = next_blocks + 1;
    end

    // Consumer stalls, from a number of cycles after an event was taken or
    // of its outputs
    for (d = 0; d < events; d = d + 1) begin
      stall_outputs = control_of(d, C_STALL_AFTER_OUTPUTS);
      if (accepted[d] && stall_start[d] == NEVER && stall_outputs != NEVER &&
          outputs_seen >= output_start[d] + stall_outputs) begin
        stall_start[d]  = cycles;
        stall_length[d] = control_of(d, C_STALL_OUTPUTS_LENGTH);
      end
    end
    stall_now = 1'b0;
    for (d = 0; d < events; d = d + 1) begin
      if (stall_start[d] != NEVER && cycles >= stall_start[d] &&
          cycles < stall_start[d] + stall_length[d]) begin
        stall_now = 1'b1;
      end
    end
    stalled <= stall_now;

    // Drops. A drop of an event skips the rest of its stream, and the next
    // event's stream must follow with nothing of the dropped event between.
    drop_valid <= 1'b0;
    for (d = 0; d < events; d = d + 1) begin
      drop_outputs = drops[3*d];
      drop_cycles  = drops[3*d+1];
      stray_cycles = drops[3*d+2];
      if (accepted[d] && !drop_sent[d] && !event_done(d) &&
          ((drop_outputs != 32'hFFFFFFFF && outputs_seen >= output_start[d] + int'(drop_outputs)) ||
           (drop_cycles != 32'hFFFFFFFF && cycles >= accept_cycle[d] + int'(drop_cycles)) ||
           late_drop_due(d))) begin
        drop_valid <= 1'b1;
        drop_tag   <= tag_of(d);
        tag_dead[tag_of(d)] = 1'b1;
        drop_sent[d] = 1'b1;
        drop_cycle[d] = cycles;
        $display("event %0d dropped at cycle %0d, after %0d outputs, %0d cycles", d, cycles,
                 (outputs_seen > output_start[d]) ? outputs_seen - output_start[d] : 0,
                 cycles - accept_cycle[d]);
        // A drop meant for the hold pass must come before the first header
        if (control_of(d, C_DROP_IN_HOLD) != 0) begin
          if (header_seen[d] || (fb_valid && fb_context[1:0] == tag_of(d))) begin
            $error("event %0d: the drop meant for its hold pass came after its first header", d);
            errors = errors + 1;
          end
          checks = checks + 1;
        end
      end else if (accepted[d] && !stray_sent[d] && stray_cycles != 32'hFFFFFFFF &&
                   cycles >= accept_cycle[d] + int'(stray_cycles) &&
                   (d < 2 || event_done(d - 2)) && !(d + 2 < events && accepted[d+2])) begin
        // The stray tag belongs to no event in the unit
        drop_valid <= 1'b1;
        drop_tag   <= (d + 2) % 4;
        stray_sent[d] = 1'b1;
      end
    end

    // The rest of a dropped event's stream is skipped once the stream
    // reaches it, which can be later when older events still run
    for (d = 0; d < events; d = d + 1) begin
      if (drop_sent[d]) begin
        if (next_headers >= header_start(d) && next_headers < header_goal[d]) begin
          next_headers = header_goal[d];
        end
        if (next_blocks >= header_start(d) && next_blocks < header_goal[d]) begin
          next_blocks = header_goal[d];
        end
        if (next_outputs >= output_start[d] && next_outputs < output_goal[d]) begin
          next_outputs = output_goal[d];
        end
      end
    end
    headers_seen <= next_headers;
    outputs_seen <= next_outputs;
    blocks_out   <= next_blocks;

    if (evt_valid && evt_ready) tag_dead[evt_tag] = 1'b0;

    // Hang watchdog
    if ((fb_valid && fb_ready) || (fc_valid && fc_ready) || (evt_valid && evt_ready) ||
        (tbl_valid && tbl_ready) || stall_now || drop_valid || !rst_n) begin
      last_progress = cycles;
    end
    if (cycles > last_progress + HANG_CYCLES) begin
      $error("hang: nothing moved for %0d cycles, %0d of %0d headers, %0d of %0d outputs",
             HANG_CYCLES, headers_seen, header_total, outputs_seen, output_total);
      $display("evt_valid %b evt_ready %b fb_valid %b fc_valid %b", evt_valid, evt_ready,
               fb_valid, fc_valid);
      $fatal(1, "FAIL");
    end
  end

  // Table bus
  task automatic table_access(input bit write, input bit bank, input integer addr,
                              input [31:0] data, output [31:0] rdata);
    @(posedge clk);
    tbl_valid <= 1'b1;
    tbl_table <= 3'd0;
    tbl_bank  <= bank;
    tbl_addr  <= addr[10:0];
    tbl_write <= write;
    tbl_wdata <= data;
    do @(posedge clk); while (!tbl_ready);
    rdata = tbl_rdata;
    tbl_valid <= 1'b0;
  endtask

  // An event may start while earlier ones still stream, unless it would
  // overwrite their element table bank, header or beams, or take the tag of a
  // pending stray drop
  function automatic bit may_start(input integer k);
    integer j;
    bit same_bank;
    may_start = 1'b1;
    for (j = 0; j < k; j = j + 1) begin
      same_bank = stim[j*EVENT_WORDS][14] == stim[k*EVENT_WORDS][14];
      if (!event_done(j) && !drop_sent[j] &&
          ((same_bank && control_of(k, C_KEEP_TABLE) == 0) || tag_of(j) == tag_of(k))) begin
        may_start = 1'b0;
      end
      if (drops[3*j+2] != 32'hFFFFFFFF && !stray_sent[j] && j + 2 == k) may_start = 1'b0;
    end
  endfunction

  function automatic bit all_out(input integer k);
    integer j;
    all_out = 1'b1;
    for (j = 0; j < k; j = j + 1) if (!event_done(j) && !drop_sent[j]) all_out = 1'b0;
  endfunction

  integer k;
  integer e;
  integer w;
  integer b;
  integer bank;
  integer ahead;
  integer trigger;
  reg [31:0] rdata;
  reg [31:0] control;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 30;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $readmemh({dir, "/counts.hex"}, counts);
    $readmemh({dir, "/stim.hex"}, stim);
    $readmemh({dir, "/elements.hex"}, elements);
    $readmemh({dir, "/headers.hex"}, exp_header);
    $readmemh({dir, "/outputs.hex"}, exp_output);
    $readmemh({dir, "/drops.hex"}, drops);
    $readmemh({dir, "/timing.hex"}, timing);
    $readmemh({dir, "/control.hex"}, controls);
    events = counts[0];
    header_total = counts[1];
    output_total = counts[2];
    if (events == 0 || output_total == 0) begin
      $fatal(1, "no case data in %s", dir);
    end
    for (k = 0; k < events; k = k + 1) begin
      output_start[k] = (k == 0) ? 0 : output_goal[k-1];
      header_goal[k] = ((k == 0) ? 0 : header_goal[k-1]) + counts[3+k];
      output_goal[k] = output_start[k] + counts[3+events+k];
      stall_start[k] = NEVER;
      stall_length[k] = 0;
      drop_cycle[k] = NEVER;
      errors_of[k] = 0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (k = 0; k < events && cycles < TIMEOUT; k = k + 1) begin
      while (!may_start(k) && cycles < TIMEOUT) @(posedge clk);
      control = stim[k*EVENT_WORDS];
      bank = control[14];

      // Element table of the event's bank, with a read-back of two words.
      // A bank that already holds the table is not written again.
      for (e = 0; e < GROUPS_MAX * LANES && control_of(k, C_KEEP_TABLE) == 0; e = e + 1) begin
        for (w = 0; w < 2; w = w + 1) begin
          table_access(1'b1, bank[0], 4 * e + w, {12'hABC, elements[k*TABLE_WORDS+2*e+w]}, rdata);
        end
      end
      for (e = 0; e < 2 && control_of(k, C_KEEP_TABLE) == 0; e = e + 1) begin
        table_access(1'b0, bank[0], 4 * (3 * e + 1) + e, 32'd0, rdata);
        if (rdata !== {12'd0, elements[k*TABLE_WORDS+2*(3*e+1)+e]}) begin
          $error("table read element %0d word %0d: %h", 3 * e + 1, e, rdata);
          errors = errors + 1;
        end
        checks = checks + 1;
      end

      // An event offered alone finds the unit idle
      while (control_of(k, C_ALONE) != 0 && !all_out(k) && cycles < TIMEOUT) @(posedge clk);

      // An event offered after a drop waits for that many cycles past the
      // drop of an event before it, on the falling edge so that the offer is
      // seen exactly that many cycles after the drop
      if (control_of(k, C_OFFER_GAP) != NEVER) begin
        trigger = k - control_of(k, C_DROP_BACK);
        @(negedge clk);
        while (!drop_sent[trigger] && !event_done(trigger) && cycles < TIMEOUT) @(negedge clk);
        if (!drop_sent[trigger]) begin
          $error("event %0d ended before its drop point", trigger);
          errors = errors + 1;
        end else begin
          while (cycles < drop_cycle[trigger] + control_of(k, C_OFFER_GAP)) @(negedge clk);
        end
      end

      for (w = 0; w < HEADER_WORDS; w = w + 1) hdr_words_by_tag[tag_of(k)][32*w+:32] = stim[k*EVENT_WORDS+w];
      for (b = 0; b < BEAMS_MAX; b = b + 1) begin
        beam_by_tag[tag_of(k)][b] = {
          stim[k*EVENT_WORDS+HEADER_WORDS+5*b+4],
          stim[k*EVENT_WORDS+HEADER_WORDS+5*b+3],
          stim[k*EVENT_WORDS+HEADER_WORDS+5*b+2],
          stim[k*EVENT_WORDS+HEADER_WORDS+5*b+1],
          stim[k*EVENT_WORDS+HEADER_WORDS+5*b]
        };
      end

      if (control_of(k, C_OFFER_GAP) != NEVER) begin
        evt_valid <= 1'b1;
        evt_tag   <= tag_of(k);
        $display("event %0d offered at cycle %0d, %0d cycles after the drop of event %0d", k,
                 cycles, cycles - drop_cycle[trigger], trigger);
      end else begin
        @(posedge clk);
        evt_valid <= 1'b1;
        evt_tag   <= tag_of(k);
      end
      do @(posedge clk); while (!evt_ready && cycles < TIMEOUT);
      evt_valid <= 1'b0;
      accept_cycle[k] = cycles;
      accepted[k] = 1'b1;
      // Taken without the consumer's advance
      if (control_of(k, C_TAKEN_IN_STALL) != 0) begin
        if (!stalled) begin
          $error("event %0d: taken only after the consumer resumed", k);
          errors = errors + 1;
        end
        checks = checks + 1;
      end
      if (control_of(k, C_STALL_AFTER_TAKEN) != NEVER) begin
        stall_start[k]  = cycles + control_of(k, C_STALL_AFTER_TAKEN);
        stall_length[k] = control_of(k, C_STALL_TAKEN_LENGTH);
      end
      ahead = (k > 0 && !event_done(k - 1)) ? output_goal[k-1] - outputs_seen : 0;
      $display("event %0d taken at cycle %0d, %0d outputs of earlier events still to come", k,
               cycles, ahead);
    end

    while (!(accepted[events-1] && event_done(events - 1)) && cycles < TIMEOUT) @(posedge clk);
    if (cycles >= TIMEOUT) begin
      $error("time-out: %0d of %0d events taken, %0d of %0d headers, %0d of %0d outputs", k,
             events, headers_seen, header_total, outputs_seen, output_total);
      errors = errors + 1;
    end
    for (k = 0; k < events; k = k + 1) begin
      if ((drops[3*k] != 32'hFFFFFFFF || drops[3*k+1] != 32'hFFFFFFFF) && !drop_sent[k]) begin
        $error("event %0d ended before its drop point", k);
        errors = errors + 1;
      end
      if (drops[3*k+2] != 32'hFFFFFFFF && !stray_sent[k]) begin
        $error("event %0d ended before its stray drop", k);
        errors = errors + 1;
      end
    end

    // Events right behind a longer one: the first header must come within
    // its bound after the last output of the event ahead, and the event's
    // outputs must follow with no more idle cycles than its bound
    for (k = 1; k < events; k = k + 1) begin
      if (timing[3*k] != 32'hFFFFFFFF) begin
        if (drop_sent[k] || drop_sent[k-1] || !accepted[k] || !event_done(k)) begin
          $error("event %0d: its timing after event %0d was not measured", k, k - 1);
          errors = errors + 1;
        end else begin
          header_late = first_header_cycle[k] - last_output_of[k-1];
          idle = last_output_of[k] - last_output_of[k-1] - (output_goal[k] - output_start[k]);
          $display("event %0d: first header %0d cycles after the last output of event %0d, %0d idle cycles in its outputs",
                   k, header_late, k - 1, idle);
          if (header_late > int'(timing[3*k])) begin
            $error("event %0d: first header more than %0d cycles after the last output of event %0d",
                   k, timing[3*k], k - 1);
            errors = errors + 1;
          end
          if (timing[3*k+1] != 32'hFFFFFFFF && idle > int'(timing[3*k+1])) begin
            $error("event %0d: more than %0d idle cycles in its outputs", k, timing[3*k+1]);
            errors = errors + 1;
          end
        end
        checks = checks + 1;
      end
    end

    repeat (200) @(posedge clk);
    if (headers_seen != header_total || outputs_seen != output_total || fb_valid || fc_valid) begin
      $error("received %0d headers and %0d outputs, expected %0d and %0d", headers_seen,
             outputs_seen, header_total, output_total);
      errors = errors + 1;
    end
    for (k = 0; k < events; k = k + 1) begin
      if (errors_of[k] != 0) $display("event %0d: %0d headers or outputs differ", k, errors_of[k]);
    end
    $display("%0d headers and beats of dropped tags discarded", discarded);
    $display("focus testbench: %0d checks, %0d errors, last output at cycle %0d", checks, errors,
             last_output_cycle);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
