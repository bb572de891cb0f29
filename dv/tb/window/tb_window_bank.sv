// Window bank testbench: synthetic focus and apod streams, a capture and
// channel memory model, and a reference model of every beat
module tb_window_bank #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8,
    // 0 random events, 1 utilization at the cost limit, 2 overrun and drop,
    // 3 overruns and aborts with the dropped work withdrawn, 4 utilization
    // with the channel memory's refill timing, 5 runs of short blocks against
    // the arrival tracker's lookup timing, 6 drops whose tag the next event
    // takes again right away
    parameter integer SCENARIO = 0
);

  localparam integer PAIRS = LANES * UNITS;
  localparam integer GROUP_W = (LANES == 16) ? 4 : 3;
  localparam integer GROUPS_MAX = (LANES == 16) ? 16 : 8;
  localparam integer EVENTS_MAX = 12;
  localparam integer LATENCY = 3;
  localparam integer TIMEOUT = 400000;
  localparam integer SHORT_MARGIN = 6;
  // Scenario 6: the refill ports stall this long after a drop, so requests of
  // the dropped tag are still held when the next event takes the tag, which
  // it does this many cycles after the drop (after the capture end report)
  localparam integer REUSE_STALL = 12;
  localparam integer REUSE_GAP = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Design ports
  logic                     fb_valid;
  logic                     fb_ready;
  logic [             33:0] fb_context;
  logic [     20*PAIRS-1:0] fb_first_delay;
  logic [             15:0] fb_hold_sample;
  logic                     ab_valid;
  logic                     ab_ready;
  logic [             33:0] ab_context;
  logic [        PAIRS-1:0] ab_active;
  logic                     fc_valid;
  logic                     fc_ready;
  logic [     20*PAIRS-1:0] fc_delay;
  logic                     fc_last;
  logic [              1:0] fc_tag;
  logic                     ac_valid;
  logic                     ac_ready;
  logic [     16*PAIRS-1:0] ac_weight;
  logic [        PAIRS-1:0] ac_zero;
  logic [     16*UNITS-1:0] ac_tx_weight;
  logic                     ac_last;
  logic [              1:0] ac_tag;
  logic [        LANES-1:0] rq_valid;
  logic [        LANES-1:0] rq_ready;
  logic [      2*LANES-1:0] rq_tag;
  logic [GROUP_W*LANES-1:0] rq_group;
  logic [     16*LANES-1:0] rq_word;
  logic [        LANES-1:0] rs_valid;
  logic [     64*LANES-1:0] rs_data;
  logic [      2*LANES-1:0] rs_status;
  logic [             15:0] landed_samples;
  logic [              1:0] landed_tag;
  logic                     cap_valid;
  logic                     cap_start;
  logic [              1:0] cap_tag;
  logic                     cap_end;
  logic [              1:0] cap_report_tag;
  logic [             15:0] cap_end_samples;
  logic [        UNITS-1:0] acc_free;
  logic                     ln_valid;
  logic [             33:0] ln_context;
  logic [              5:0] ln_index;
  logic                     ln_last;
  logic [    512*LANES-1:0] ln_window;
  logic [     32*LANES-1:0] ln_late;
  logic [      5*PAIRS-1:0] ln_offset;
  logic [        PAIRS-1:0] ln_over;
  logic [      4*PAIRS-1:0] ln_phase;
  logic [     16*PAIRS-1:0] ln_weight;
  logic [        PAIRS-1:0] ln_zero;
  logic [     16*UNITS-1:0] ln_tx_weight;
  logic                     drop_valid;
  logic [              1:0] drop_tag;
  logic                     flag_valid_window;
  logic [              1:0] flag_tag_window;
  logic [             10:0] flag_bits_window;

  dwd_window_bank #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) dut (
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
      .ac_tx_weight     (ac_tx_weight),
      .ac_last          (ac_last),
      .ac_tag           (ac_tag),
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

  // Events
  int events;
  int ev_groups       [EVENTS_MAX];
  int ev_beams        [EVENTS_MAX];
  int ev_passes       [EVENTS_MAX];
  int ev_tiles        [EVENTS_MAX];
  int ev_outputs      [EVENTS_MAX];
  int ev_length       [EVENTS_MAX];
  int ev_cps          [EVENTS_MAX];
  int ev_hold         [EVENTS_MAX];
  int ev_lane_span    [EVENTS_MAX];
  int ev_spread       [EVENTS_MAX];
  int ev_rate_low     [EVENTS_MAX];
  int ev_far          [EVENTS_MAX];
  int ev_lost_word    [EVENTS_MAX];
  int ev_fire         [EVENTS_MAX];
  int ev_streamed     [EVENTS_MAX];
  bit ev_dropped      [EVENTS_MAX];
  int ev_drop_at      [EVENTS_MAX];
  int ev_abort        [EVENTS_MAX];
  int ev_abort_block  [EVENTS_MAX];
  int ev_abort_index  [EVENTS_MAX];
  bit ev_abort_next   [EVENTS_MAX];
  int ev_abort_due    [EVENTS_MAX];
  // tag, the earlier event whose tag it takes after that event's drop (or -1),
  // and the cycle a drop ended the capture early
  int ev_tag          [EVENTS_MAX];
  int ev_reuse        [EVENTS_MAX];
  int ev_end_at       [EVENTS_MAX];
  int stall_until = 0;
  // cycle from which each stream (fb, ab, fc, ac) stops sending an event
  int ev_cut          [         4] [EVENTS_MAX];
  int tag_event       [         4];

  int errors = 0;
  int checked = 0;
  int cycle = 0;
  bit gaps;
  bit stalls;
  bit rated;
  bit paced;
  bit short_run;

  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c,
                                      int unsigned d);
    int unsigned h;
    h = a * 32'h9E3779B1 + 32'h7F4A7C15;
    h = (h ^ (h >> 15)) * 32'h85EBCA6B + b;
    h = (h ^ (h >> 13)) * 32'hC2B2AE35 + c;
    h = (h ^ (h >> 16)) * 32'h27D4EB2F + d;
    h = (h ^ (h >> 15)) * 32'h165667B1;
    return h ^ (h >> 16);
  endfunction

  // Transmit weight of one beam unit's output, the same in every group
  function automatic logic [15:0] tx_weight_of(int e, int b, int u, int n);
    int unsigned h;
    h = mix(e + 300, n, u, pass_of(e, b));
    return h[15:0];
  endfunction

  function automatic int blocks_of(int e);
    return ev_tiles[e] * ev_passes[e] * ev_groups[e];
  endfunction

  function automatic int tile_of(int e, int b);
    return b / (ev_passes[e] * ev_groups[e]);
  endfunction

  function automatic int pass_of(int e, int b);
    return (b / ev_groups[e]) % ev_passes[e];
  endfunction

  function automatic int group_of(int e, int b);
    return b % ev_groups[e];
  endfunction

  function automatic int count_of(int e, int b);
    int rest;
    rest = ev_outputs[e] - 64 * tile_of(e, b);
    return (rest > 64) ? 64 : rest;
  endfunction

  function automatic logic [33:0] context_of(int e, int b);
    logic [33:0] c;
    int p;
    int g;
    p = pass_of(e, b);
    g = group_of(e, b);
    c = '0;
    c[1:0] = ev_tag[e];
    c[9:2] = tile_of(e, b);
    c[11:10] = p;
    c[15:12] = g;
    c[22:16] = count_of(e, b);
    c[23] = (g == 0);
    c[24] = (g == ev_groups[e] - 1);
    c[25] = (b == blocks_of(e) - 1);
    for (int u = 0; u < UNITS; u++) c[26+u] = (p * UNITS + u < ev_beams[e]);
    return c;
  endfunction

  // Delay of a pair in sixteenths, never decreasing and never more than one
  // sample per output
  function automatic int delay_of(int e, int g, int j, int beam, int n);
    int unsigned h;
    int offset;
    int rate;
    h = mix(e, g, j, beam);
    offset = mix(e, g, j, 77) % ev_lane_span[e] + h % (ev_spread[e] + 1);
    if (ev_far[e] != 0 && h[31:27] == 0) offset = offset + 26 + h[3:0];
    rate = ev_rate_low[e] + (h >> 8) % (257 - ev_rate_low[e]);
    return offset * 16 + ((h >> 20) & 15) + (n * rate) / 16;
  endfunction

  function automatic bit active_of(int e, int b, int j, int u);
    int beam;
    beam = pass_of(e, b) * UNITS + u;
    if (beam >= ev_beams[e]) return 1'b0;
    if (mix(e, b, j, 5) % 8 == 0) return 1'b0;
    return (mix(e, b, j, u + 11) % 10) < 8;
  endfunction

  function automatic logic [15:0] sample_of(int e, int g, int j, int s);
    if (s < 0 || s >= ev_length[e]) return 16'd0;
    return mix(e + 100, g, j, s) & 16'hFFFF;
  endfunction

  function automatic int landed_of(int e, int t);
    int n;
    if (ev_fire[e] < 0 || t <= ev_fire[e]) return 0;
    n = (t - ev_fire[e]) / ev_cps[e];
    return (n > ev_length[e]) ? ev_length[e] : n;
  endfunction

  function automatic bit ended_of(int e, int t);
    if (ev_end_at[e] >= 0 && t >= ev_end_at[e]) return 1'b1;
    return ev_fire[e] >= 0 && t >= ev_fire[e] + ev_length[e] * ev_cps[e];
  endfunction

  // Scenario set-up
  initial begin
    rated     = (SCENARIO == 1 || SCENARIO == 4);
    paced     = (SCENARIO == 4);
    short_run = (SCENARIO == 5);
    gaps      = !rated && !short_run;
    stalls    = !rated && !short_run;
    for (int t = 0; t < 4; t++) tag_event[t] = -1;
    for (int e = 0; e < EVENTS_MAX; e++) begin
      ev_tag[e]    = e % 4;
      ev_reuse[e]  = -1;
      ev_end_at[e] = -1;
    end
    if (short_run) begin
      // One tile of 1 to 16 outputs per event, both ends of the range
      // always, every pair one sample further per output, and the whole
      // capture landed before the first block
      events = EVENTS_MAX;
      for (int e = 0; e < events; e++) begin
        ev_groups[e] = GROUPS_MAX;
        ev_beams[e] = 2 * UNITS;
        ev_tiles[e] = 1;
        ev_outputs[e] = (e == 0) ? 1 : (e == 1) ? 16 : (e == 2) ? 8 : 1 + $urandom % 16;
        ev_cps[e] = 2;
        ev_lane_span[e] = 24;
        ev_spread[e] = 16;
        ev_rate_low[e] = 256;
        ev_far[e] = 0;
        ev_length[e] = 160;
        ev_lost_word[e] = -1;
      end
    end else if (rated) begin
      events = 1;
      ev_groups[0] = GROUPS_MAX;
      ev_beams[0] = UNITS;
      ev_tiles[0] = 12;
      ev_outputs[0] = 64 * 12;
      ev_cps[0] = GROUPS_MAX;
      ev_lane_span[0] = 24;
      ev_spread[0] = 16;
      ev_rate_low[0] = 256;
      ev_far[0] = 0;
      ev_length[0] = 64 * 12 + 80;
      ev_lost_word[0] = -1;
    end else begin
      events = (SCENARIO == 2) ? 6 : 9;
      // Scenario 6 tags: 0 1 1 2 2 2 3 0 1, where event 2 takes the tag of
      // dropped event 1, and events 4 and 5 that of dropped events 3 and 4
      if (SCENARIO == 6) begin
        ev_tag = '{0, 1, 1, 2, 2, 2, 3, 0, 1, 0, 0, 0};
        ev_reuse[2] = 1;
        ev_reuse[4] = 3;
        ev_reuse[5] = 4;
      end
      for (int e = 0; e < events; e++) begin
        ev_groups[e] = 1 + $urandom % ((e % 3 == 0) ? GROUPS_MAX : 4);
        ev_beams[e] = 1 + $urandom % (2 * UNITS);
        ev_tiles[e] = 1 + $urandom % 3;
        ev_outputs[e] = 64 * (ev_tiles[e] - 1) + 1 + $urandom % 64;
        ev_cps[e] = 8 + $urandom % 8;
        ev_lane_span[e] = 1 + $urandom % 40;
        ev_spread[e] = $urandom % 20;
        ev_rate_low[e] = 128 + $urandom % 129;
        ev_far[e] = ($urandom % 3 == 0);
        ev_length[e] = ev_outputs[e] + 10 + $urandom % 60;
        ev_lost_word[e] = (SCENARIO == 2 && (e == 1 || e == 4)) ? 8 + $urandom % 8 : -1;
        // Words 4 to 9 lie inside the first window of every event, so these
        // overruns always happen
        if (SCENARIO == 3 && (e == 1 || e == 5)) ev_lost_word[e] = 4 + $urandom % 6;
      end
    end
    for (int e = 0; e < events; e++) begin
      int need;
      ev_passes[e] = (ev_beams[e] + UNITS - 1) / UNITS;
      ev_fire[e] = -1;
      ev_streamed[e] = -1;
      ev_dropped[e] = 1'b0;
      ev_drop_at[e] = -1;
      ev_abort_due[e] = -1;
      for (int k = 0; k < 4; k++) ev_cut[k][e] = -1;
      // aborts: 1 at a per-output position, 2 while a header is offered
      ev_abort[e] = 0;
      if (SCENARIO == 3 && ev_lost_word[e] < 0 && e < events - 2 && $urandom % 3 != 0)
        ev_abort[e] = 1 + $urandom % 2;
      ev_abort_block[e] = $urandom % blocks_of(e);
      ev_abort_index[e] = $urandom % count_of(e, ev_abort_block[e]);
      ev_abort_next[e]  = ($urandom % 3 == 0);
      // Scenario 6: event 1 is aborted at an output, event 3 while a header
      // is offered, and event 4, which takes event 3's tag, at its first block
      if (SCENARIO == 6) begin
        ev_abort[e] = (e == 1 || e == 4) ? 1 : (e == 3) ? 2 : 0;
        ev_abort_next[e] = 1'b0;
        if (e == 4) ev_abort_block[e] = 0;
      end
      need = 0;
      for (int g = 0; g < ev_groups[e]; g++)
      for (int j = 0; j < LANES; j++)
      for (int b = 0; b < ev_beams[e]; b++) begin
        int last;
        last = (ev_outputs[e] < 64) ? ev_outputs[e] - 1 : 63;
        if (delay_of(e, g, j, b, last) / 16 + 5 > need) need = delay_of(e, g, j, b, last) / 16 + 5;
      end
      ev_hold[e] = rated ? need + 32 : need / 2 + $urandom % (need / 2 + 1);
      if (short_run) ev_hold[e] = ev_length[e];
    end
  end

  // Fires: one capture at a time, and a tag returns only once its event is done
  int fire_next = 0;
  int capture_event = -1;
  int expect_event = 0;
  int fb_event = 0;
  int ab_event = 0;
  int fc_event = 0;
  int ac_event = 0;
  int gap_until = 20;

  function automatic bit finished(int e);
    if (expect_event > e) return 1'b1;
    return ev_dropped[e] && fb_event > e && ab_event > e && fc_event > e && ac_event > e &&
        ev_streamed[e] >= 0 && cycle > ev_streamed[e] + 50;
  endfunction

  // An event that takes a dropped event's tag fires as soon as the streams
  // have stopped sending the dropped event and its capture end is reported
  function automatic bit reuse_due(int e);
    int d;
    d = ev_reuse[e];
    return d >= 0 && ev_drop_at[d] >= 0 && cycle >= ev_drop_at[d] + REUSE_GAP &&
        fb_event > d && ab_event > d && fc_event > d && ac_event > d;
  endfunction

  // Earlier events on the same tag are done, or dropped for this one
  function automatic bit tag_free(int e);
    if (ev_reuse[e] >= 0) return reuse_due(e);
    for (int k = 0; k < e; k++) begin
      if (ev_tag[k] == ev_tag[e] && !finished(k)) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cap_valid <= 1'b0;
    cap_end <= 1'b0;
    if (rst_n && fire_next < events && (cycle >= gap_until || reuse_due(
            fire_next
        )) && (capture_event < 0 || ended_of(
            capture_event, cycle
        )) && tag_free(
            fire_next
        )) begin
      ev_fire[fire_next] <= cycle;
      tag_event[ev_tag[fire_next]] <= fire_next;
      capture_event <= fire_next;
      cap_valid <= 1'b1;
      cap_start <= 1'b1;
      cap_tag <= 2'(ev_tag[fire_next]);
      fire_next <= fire_next + 1;
      gap_until <= cycle + (short_run ? 20 : 50 + $urandom % 300);
    end
    for (int e = 0; e < events; e++) begin
      if (ev_fire[e] >= 0 && ev_end_at[e] < 0 && cycle == ev_fire[e] + ev_length[e] * ev_cps[e])
      begin
        cap_end <= 1'b1;
        cap_report_tag <= 2'(ev_tag[e]);
        cap_end_samples <= ev_length[e];
      end
      if (ev_end_at[e] >= 0 && cycle == ev_end_at[e]) begin
        cap_end <= 1'b1;
        cap_report_tag <= 2'(ev_tag[e]);
        cap_end_samples <= landed_of(e, cycle);
      end
    end
  end

  // Inputs that depend on the cycle count settle at the falling edge
  always @(negedge clk) begin
    landed_samples = (capture_event >= 0) ? landed_of(capture_event, cycle) : 0;
    landed_tag = (capture_event >= 0) ? 2'(ev_tag[capture_event]) : 2'd0;
  end

  // Payloads are built here and driven with nonblocking assignments, so the
  // design samples the old beat at the same edge
  logic [        33:0] fb_context_n;
  logic [20*PAIRS-1:0] fb_first_delay_n;
  logic [        15:0] fb_hold_sample_n;
  logic [        33:0] ab_context_n;
  logic [   PAIRS-1:0] ab_active_n;
  logic [20*PAIRS-1:0] fc_delay_n;
  logic                fc_last_n;
  logic [16*PAIRS-1:0] ac_weight_n;
  logic [   PAIRS-1:0] ac_zero_n;
  logic [16*UNITS-1:0] ac_tx_weight_n;
  logic                ac_last_n;

  // Focus and apod headers
  int                  fb_block = 0;
  int                  ab_block = 0;

  task automatic fill_fb(int e, int b);
    int n;
    n = 64 * tile_of(e, b);
    fb_context_n = context_of(e, b);
    fb_hold_sample_n = ev_hold[e];
    for (int j = 0; j < LANES; j++)
      for (int u = 0; u < UNITS; u++) begin
        fb_first_delay_n[(j*UNITS+u)*20+:20] =
            delay_of(e, group_of(e, b), j, pass_of(e, b) * UNITS + u, n);
      end
  endtask

  task automatic fill_ab(int e, int b);
    ab_context_n = context_of(e, b);
    for (int j = 0; j < LANES; j++)
      for (int u = 0; u < UNITS; u++) ab_active_n[j*UNITS+u] = active_of(e, b, j, u);
  endtask

  function automatic bit fired(int e);
    return e < events && ev_fire[e] >= 0;
  endfunction

  // Stream k has stopped sending event e after its drop
  function automatic bit gone(int k, int e);
    return e < events && ev_cut[k][e] >= 0 && cycle >= ev_cut[k][e];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fb_valid <= 1'b0;
      ab_valid <= 1'b0;
    end else begin
      if (fb_valid && fb_ready) begin
        fb_block = fb_block + 1;
        if (fb_block == blocks_of(fb_event)) begin
          fb_block = 0;
          fb_event = fb_event + 1;
        end
        fb_valid <= 1'b0;
      end else if (fb_valid && gone(0, fb_event)) begin
        fb_valid <= 1'b0;
      end
      while (gone(
          0, fb_event
      )) begin
        fb_block = 0;
        fb_event = fb_event + 1;
      end
      if (!fb_valid && fired(fb_event) && (!gaps || $urandom % 4 == 0)) begin
        fill_fb(fb_event, fb_block);
        fb_context <= fb_context_n;
        fb_first_delay <= fb_first_delay_n;
        fb_hold_sample <= fb_hold_sample_n;
        fb_valid <= 1'b1;
      end
      if (ab_valid && ab_ready) begin
        ab_block = ab_block + 1;
        if (ab_block == blocks_of(ab_event)) begin
          ab_block = 0;
          ab_event = ab_event + 1;
        end
        ab_valid <= 1'b0;
      end else if (ab_valid && gone(1, ab_event)) begin
        ab_valid <= 1'b0;
      end
      while (gone(
          1, ab_event
      )) begin
        ab_block = 0;
        ab_event = ab_event + 1;
      end
      if (!ab_valid && fired(ab_event) && (!gaps || $urandom % 4 == 0)) begin
        fill_ab(ab_event, ab_block);
        ab_context <= ab_context_n;
        ab_active  <= ab_active_n;
        ab_valid   <= 1'b1;
      end
    end
  end

  // Per-output streams, at full rate unless gaps are on
  int fc_block = 0;
  int fc_index = 0;
  int ac_block = 0;
  int ac_index = 0;
  bit fc_withdraw;
  bit ac_withdraw;

  task automatic fill_fc(int e, int b, int i);
    int n;
    n = 64 * tile_of(e, b) + i;
    fc_last_n = (i == count_of(e, b) - 1);
    for (int j = 0; j < LANES; j++)
      for (int u = 0; u < UNITS; u++) begin
        fc_delay_n[(j*UNITS+u)*20+:20] =
            delay_of(e, group_of(e, b), j, pass_of(e, b) * UNITS + u, n);
      end
  endtask

  task automatic fill_ac(int e, int b, int i);
    int n;
    n = 64 * tile_of(e, b) + i;
    ac_last_n = (i == count_of(e, b) - 1);
    for (int j = 0; j < LANES; j++)
      for (int u = 0; u < UNITS; u++) begin
        int unsigned h;
        bit act;
        h = mix(e + 200, n, j, pass_of(e, b) * UNITS + u + 64 * group_of(e, b));
        act = active_of(e, b, j, u);
        ac_weight_n[(j*UNITS+u)*16+:16] = h[15:0];
        ac_zero_n[j*UNITS+u] = !act || (h[31:29] == 0);
      end
    for (int u = 0; u < UNITS; u++) begin
      ac_tx_weight_n[u*16+:16] = tx_weight_of(e, b, u, n);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      fc_valid <= 1'b0;
      ac_valid <= 1'b0;
    end else begin
      if (fc_valid && fc_ready) begin
        fc_index = fc_index + 1;
        if (fc_index == count_of(fc_event, fc_block)) begin
          fc_index = 0;
          fc_block = fc_block + 1;
          if (fc_block == blocks_of(fc_event)) begin
            if (ev_streamed[fc_event] < cycle) ev_streamed[fc_event] = cycle;
            fc_block = 0;
            fc_event = fc_event + 1;
          end
        end
      end
      fc_withdraw = fc_valid && !fc_ready && gone(2, fc_event);
      while (gone(
          2, fc_event
      )) begin
        if (ev_streamed[fc_event] < cycle) ev_streamed[fc_event] = cycle;
        fc_index = 0;
        fc_block = 0;
        fc_event = fc_event + 1;
      end
      if (!fc_valid || fc_ready || fc_withdraw) begin
        if (fired(fc_event) && (!gaps || $urandom % 3 != 0)) begin
          fill_fc(fc_event, fc_block, fc_index);
          fc_delay <= fc_delay_n;
          fc_last  <= fc_last_n;
          fc_tag   <= 2'(ev_tag[fc_event]);
          fc_valid <= 1'b1;
        end else begin
          fc_valid <= 1'b0;
        end
      end
      if (ac_valid && ac_ready) begin
        ac_index = ac_index + 1;
        if (ac_index == count_of(ac_event, ac_block)) begin
          ac_index = 0;
          ac_block = ac_block + 1;
          if (ac_block == blocks_of(ac_event)) begin
            if (ev_streamed[ac_event] < cycle) ev_streamed[ac_event] = cycle;
            ac_block = 0;
            ac_event = ac_event + 1;
          end
        end
      end
      ac_withdraw = ac_valid && !ac_ready && gone(3, ac_event);
      while (gone(
          3, ac_event
      )) begin
        if (ev_streamed[ac_event] < cycle) ev_streamed[ac_event] = cycle;
        ac_index = 0;
        ac_block = 0;
        ac_event = ac_event + 1;
      end
      if (!ac_valid || ac_ready || ac_withdraw) begin
        if (fired(ac_event) && (!gaps || $urandom % 3 != 0)) begin
          fill_ac(ac_event, ac_block, ac_index);
          ac_weight    <= ac_weight_n;
          ac_zero      <= ac_zero_n;
          ac_tx_weight <= ac_tx_weight_n;
          ac_last      <= ac_last_n;
          ac_tag       <= 2'(ev_tag[ac_event]);
          ac_valid     <= 1'b1;
        end else begin
          ac_valid <= 1'b0;
        end
      end
    end
  end

  // Channel memory: a word is accepted once it can be answered, never while
  // the bank is writing, and answered a fixed latency later
  logic [LANES-1:0] bank_busy;
  logic [LANES-1:0] pipe_valid[LATENCY];
  logic [64*LANES-1:0] pipe_data[LATENCY];
  logic [2*LANES-1:0] pipe_status[LATENCY];

  function automatic bit lost_word(int e, int word);
    return ev_lost_word[e] >= 0 && word >= ev_lost_word[e];
  endfunction

  function automatic bit answerable(int e, int g, int word);
    int phase;
    phase = (3 - g) & 3;
    if (word < 0 || ended_of(e, cycle) || lost_word(e, word)) return 1'b1;
    return landed_of(e, cycle) >= 4 * word + 4 - phase;
  endfunction

  // Paced memory: as in the channel memory, a request is looked up in the
  // cycle after it appears and accepted only in a cycle without a write that
  // does not follow a write to its group. The stream brings the groups of a
  // sample time in order, one beat each, and a group writes in the sample
  // times congruent to it modulo 4, so a quarter of the cycles write.
  logic [LANES-1:0] lookup_valid;

  // The tracker also looks up the next word of the same window at an
  // acceptance, so that word can be accepted in the following cycle
  logic [LANES-1:0] ahead_valid;
  logic [1:0] ahead_tag[LANES];
  int ahead_group[LANES];
  int ahead_word[LANES];

  function automatic int write_group_at(int t);
    int g;
    if (t < 0) return -1;
    g = (t % ev_cps[0]) * ev_groups[0] / ev_cps[0];
    return (g % 4 == (t / ev_cps[0]) % 4) ? g : -1;
  endfunction

  always @(negedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      int e;
      int g;
      e = tag_event[rq_tag[j*2+:2]];
      g = rq_group[j*GROUP_W+:GROUP_W];
      rq_ready[j] = !bank_busy[j] && e >= 0 && answerable(e, g, $signed(rq_word[j*16+:16]));
      if (paced) begin
        rq_ready[j] = rq_ready[j] && rq_valid[j] && lookup_valid[j] && write_group_at(cycle) < 0 &&
            write_group_at(cycle - 1) != g;
      end
      if (short_run) begin
        rq_ready[j] = rq_ready[j] && rq_valid[j] && (lookup_valid[j] || (ahead_valid[j] &&
            ahead_tag[j] == rq_tag[j*2+:2] && ahead_group[j] == g &&
            ahead_word[j] == $signed(rq_word[j*16+:16])));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= '0;
      ahead_valid  <= '0;
    end else begin
      lookup_valid <= rq_valid & ~rq_ready;
      ahead_valid  <= rq_valid & rq_ready;
    end
    for (int j = 0; j < LANES; j++) begin
      ahead_tag[j]   <= rq_tag[j*2+:2];
      ahead_group[j] <= rq_group[j*GROUP_W+:GROUP_W];
      ahead_word[j]  <= $signed(rq_word[j*16+:16]) + 1;
    end
  end

  always @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      if (paced) begin
        bank_busy[j] <= 1'b0;
      end else if (SCENARIO == 1) begin
        bank_busy[j] <= ((cycle + 1) % ev_cps[0]) < (ev_groups[0] + 3) / 4;
      end else begin
        bank_busy[j] <= (stalls && ($urandom % 4 == 0)) || (cycle + 1 < stall_until);
      end
    end
    for (int k = LATENCY - 1; k > 0; k--) begin
      pipe_valid[k]  <= pipe_valid[k-1];
      pipe_data[k]   <= pipe_data[k-1];
      pipe_status[k] <= pipe_status[k-1];
    end
    for (int j = 0; j < LANES; j++) begin
      pipe_valid[0][j] <= rst_n && rq_valid[j] && rq_ready[j];
      pipe_data[0][j*64+:64] <= 64'd0;
      pipe_status[0][j*2+:2] <= 2'd0;
      if (rq_valid[j] && rq_ready[j]) begin
        int e;
        int g;
        int word;
        int phase;
        e = tag_event[rq_tag[j*2+:2]];
        g = rq_group[j*GROUP_W+:GROUP_W];
        word = $signed(rq_word[j*16+:16]);
        phase = (3 - g) & 3;
        if (lost_word(e, word)) begin
          pipe_status[0][j*2+:2] <= 2'd2;
        end else if (word < 0 || 4 * word - phase >= ev_length[e]) begin
          pipe_status[0][j*2+:2] <= 2'd1;
        end else begin
          for (int q = 0; q < 4; q++) begin
            pipe_data[0][j*64+q*16+:16] <= sample_of(e, g, j, 4 * word + q - phase);
          end
        end
      end
    end
  end

  assign rs_valid  = pipe_valid[LATENCY-1];
  assign rs_data   = pipe_data[LATENCY-1];
  assign rs_status = pipe_status[LATENCY-1];

  // Accumulators: two buffers per unit, freed a while after the last group of
  // their pass or after a drop of their event
  int buffer_state [UNITS][2];
  int buffer_tag   [UNITS][2];
  int buffer_free_at [UNITS][2];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UNITS; u++) begin
        for (int k = 0; k < 2; k++) buffer_state[u][k] = 0;
      end
      acc_free <= '1;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        bit any_free;
        for (int k = 0; k < 2; k++) begin
          if (buffer_state[u][k] == 2 && buffer_free_at[u][k] == cycle) buffer_state[u][k] = 0;
          if (drop_valid && buffer_state[u][k] == 1 && buffer_tag[u][k] == drop_tag) begin
            buffer_state[u][k]   = 2;
            buffer_free_at[u][k] = cycle + 10;
          end
        end
        if (ln_valid && ln_context[26+u] && ln_context[23] && ln_index == 0) begin
          int pick;
          pick = (buffer_state[u][0] == 0) ? 0 : (buffer_state[u][1] == 0) ? 1 : -1;
          if (pick < 0) begin
            $error("unit %0d started a pass with no free buffer", u);
            errors++;
          end else begin
            buffer_state[u][pick] = 1;
            buffer_tag[u][pick]   = ln_context[1:0];
          end
        end
        if (ln_valid && ln_context[26+u] && ln_context[24] && ln_last) begin
          for (int k = 0; k < 2; k++) begin
            if (buffer_state[u][k] == 1 && buffer_tag[u][k] == ln_context[1:0]) begin
              buffer_state[u][k] = 2;
              buffer_free_at[u][k] = cycle + (short_run ? 10 + ln_context[22:16] :
                  20 + $urandom % (rated ? 200 : 400));
              break;
            end
          end
        end
        any_free = (buffer_state[u][0] == 0) || (buffer_state[u][1] == 0);
        acc_free[u] <= any_free;
      end
    end
  end

  // Reference model of every beat
  int expect_block = 0;
  int expect_index = 0;
  int first_beat = -1;
  int last_beat = -1;
  int busy = 0;
  int flags_seen = 0;
  int blocks_seen = 0;
  int start_waits = 0;
  int block_waits = 0;
  int ev_first_beat[EVENTS_MAX];
  int ev_last_beat[EVENTS_MAX];
  int ev_beats[EVENTS_MAX];

  initial begin
    for (int e = 0; e < EVENTS_MAX; e++) begin
      ev_first_beat[e] = -1;
      ev_last_beat[e]  = -1;
      ev_beats[e]      = 0;
    end
  end

  // Port cycles that a block's window takes in one lane: its words from the
  // first base to 31 samples past the last one, each accepted in the cycle
  // after the one before, and one lookup cycle ahead of the first
  function automatic int port_cycles(int e, int b, int j);
    int g;
    int phase;
    int base;
    int first_word;
    int last_word;
    bit any;
    g = group_of(e, b);
    phase = (3 - g) & 3;
    base = 1 << 30;
    any = 1'b0;
    for (int u = 0; u < UNITS; u++) begin
      if (active_of(e, b, j, u)) begin
        int d;
        d   = delay_of(e, g, j, pass_of(e, b) * UNITS + u, 64 * tile_of(e, b)) / 16 - 3;
        any = 1'b1;
        if (d < base) base = d;
      end
    end
    if (!any) return 0;
    first_word = (base + phase) >>> 2;
    last_word  = (base + count_of(e, b) + 30 + phase) >>> 2;
    return last_word - first_word + 2;
  endfunction

  task automatic advance_expect();
    expect_index++;
    if (expect_index == count_of(expect_event, expect_block)) begin
      expect_index = 0;
      expect_block++;
      if (expect_block == blocks_of(expect_event)) begin
        expect_block = 0;
        expect_event++;
      end
    end
  endtask

  task automatic check_beat();
    int e;
    int b;
    int n;
    int g;
    e = expect_event;
    while (e < events && ev_dropped[e] && !(ln_context == context_of(
        e, expect_block
    ) && ln_index == expect_index)) begin
      expect_event++;
      expect_block = 0;
      expect_index = 0;
      e = expect_event;
    end
    if (e >= events) begin
      $error("beat after the last event");
      errors++;
      return;
    end
    b = expect_block;
    if (ln_context !== context_of(
            e, b
        ) || ln_index != expect_index || ln_last != (expect_index == count_of(
            e, b
        ) - 1)) begin
      $error("beat out of order: context %h index %0d, expected event %0d block %0d index %0d",
             ln_context, ln_index, e, b, expect_index);
      errors++;
      advance_expect();
      return;
    end
    if (b == 0) begin
      if (expect_index == 0 && landed_of(
              e, cycle - 4
          ) < ev_hold[e] && !ended_of(
              e, cycle - 4
          )) begin
        $error("event %0d started before its hold", e);
        errors++;
      end
    end
    n = 64 * tile_of(e, b) + expect_index;
    g = group_of(e, b);
    for (int j = 0; j < LANES; j++) begin
      int base;
      bit any;
      base = 1 << 30;
      any  = 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        if (active_of(e, b, j, u)) begin
          int d;
          d   = delay_of(e, g, j, pass_of(e, b) * UNITS + u, n) / 16 - 3;
          any = 1'b1;
          if (d < base) base = d;
        end
      end
      if (any) begin
        for (int k = 0; k < 32; k++) begin
          logic [15:0] want;
          bit late;
          want = sample_of(e, g, j, base + k);
          late = (base + k >= ev_length[e]);
          if (ln_window[(j*32+k)*16+:16] !== want || ln_late[j*32+k] !== late) begin
            $error(
                "event %0d block %0d index %0d lane %0d sample %0d: %h late %b, expected %h late %b",
                e, b, expect_index, j, k, ln_window[(j*32+k)*16+:16], ln_late[j*32+k], want, late);
            errors++;
            break;
          end
        end
      end
      for (int u = 0; u < UNITS; u++) begin
        int p;
        int d;
        int offset;
        bit act;
        bit over;
        logic [15:0] weight;
        bit zero;
        int unsigned h;
        p = j * UNITS + u;
        d = delay_of(e, g, j, pass_of(e, b) * UNITS + u, n);
        act = active_of(e, b, j, u);
        offset = d / 16 - 3 - base;
        over = act && offset > 24;
        h = mix(e + 200, n, j, pass_of(e, b) * UNITS + u + 64 * g);
        weight = h[15:0];
        zero = !act || (h[31:29] == 0);
        if (ln_zero[p] !== zero || ln_over[p] !== over || ln_phase[p*4+:4] !== d[3:0] ||
            ln_weight[p*16+:16] !== weight ||
            (act && !over && ln_offset[p*5+:5] !== offset[4:0])) begin
          $error(
              "event %0d block %0d index %0d pair %0d: offset %0d over %b zero %b phase %0d, expected %0d %b %b %0d",
              e, b, expect_index, p, ln_offset[p*5+:5], ln_over[p], ln_zero[p], ln_phase[p*4+:4],
              offset, over, zero, d[3:0]);
          errors++;
        end
      end
    end
    for (int u = 0; u < UNITS; u++) begin
      logic [15:0] tx_weight;
      tx_weight = tx_weight_of(e, b, u, n);
      if (ln_tx_weight[u*16+:16] !== tx_weight) begin
        $error("event %0d block %0d index %0d unit %0d: transmit weight %0d, expected %0d", e, b,
               expect_index, u, ln_tx_weight[u*16+:16], tx_weight);
        errors++;
      end
    end
    checked++;
    advance_expect();
  endtask

  // A drop is sent for every overrun flag and for every abort when it is due.
  // In scenario 3 the generators stop the dropped event in the cycle after
  // drop_valid, or now and then a few cycles later.
  task automatic note_drop(int e);
    ev_dropped[e] = 1'b1;
    ev_drop_at[e] = cycle;
    if (SCENARIO == 3) begin
      for (int k = 0; k < 4; k++) begin
        ev_cut[k][e] = cycle + 1 + (($urandom % 5 == 0) ? 1 + $urandom % 8 : 0);
      end
    end
    // Scenario 6: the generators withdraw at once, the drop ends a running
    // capture, and the refill ports stall so that requests stay held
    if (SCENARIO == 6) begin
      for (int k = 0; k < 4; k++) ev_cut[k][e] = cycle + 1;
      if (!ended_of(e, cycle + 1)) ev_end_at[e] = cycle + 1;
      stall_until = cycle + 1 + REUSE_STALL;
    end
  endtask

  always @(posedge clk) begin
    drop_valid <= 1'b0;
    if (rst_n && ln_valid) begin
      int e;
      e = tag_event[ln_context[1:0]];
      if (e >= 0 && ev_drop_at[e] >= 0 && cycle > ev_drop_at[e] + 2) begin
        $error("beat of event %0d after its drop", e);
        errors++;
      end
      if (first_beat < 0) begin
        first_beat = cycle;
      end else if (ln_index == 0) begin
        blocks_seen++;
        start_waits += cycle - last_beat - 1;
      end else begin
        block_waits += cycle - last_beat - 1;
      end
      last_beat = cycle;
      busy++;
      if (e >= 0) begin
        if (ev_first_beat[e] < 0) ev_first_beat[e] = cycle;
        ev_last_beat[e] = cycle;
        ev_beats[e]++;
      end
      check_beat();
    end
    if (rst_n && flag_valid_window) begin
      int e;
      e = tag_event[flag_tag_window];
      flags_seen++;
      if (flag_bits_window != 11'd1 << 3 || e < 0 || ev_lost_word[e] < 0 || ev_dropped[e]) begin
        $error("unexpected flag %h for tag %0d", flag_bits_window, flag_tag_window);
        errors++;
      end
      note_drop(e);
      drop_valid <= 1'b1;
      drop_tag   <= flag_tag_window;
    end else if (rst_n) begin
      for (int e = 0; e < events; e++) begin
        if (ev_abort_due[e] >= 0 && cycle >= ev_abort_due[e] && !ev_dropped[e]) begin
          note_drop(e);
          drop_valid <= 1'b1;
          drop_tag   <= 2'(ev_tag[e]);
          break;
        end
      end
    end
  end

  // Abort times: at a per-output position of the focus stream, or within a
  // few cycles of a header offer so that the drop can meet the header scan
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < events; e++) begin
        if (ev_abort[e] != 0 && ev_abort_due[e] < 0 && fired(e)) begin
          bit hit;
          hit = 1'b0;
          if (ev_abort[e] == 1) begin
            hit = fc_event > e || (fc_event == e && (fc_block > ev_abort_block[e] ||
                (fc_block == ev_abort_block[e] && fc_index >= ev_abort_index[e])));
          end else begin
            hit = fb_event > e || (fb_event == e && fb_block >= ev_abort_block[e] && fb_valid);
          end
          if (hit) begin
            ev_abort_due[e] = cycle + ((ev_abort[e] == 1) ? $urandom % 30 : $urandom % (UNITS + 3));
            if (ev_abort_next[e] && fired(e + 1) && ev_lost_word[e+1] < 0 && e + 1 < events - 1)
              ev_abort_due[e+1] = ev_abort_due[e] + 2;
          end
        end
      end
    end
  end

  // An overwritten word must be flagged when some beat shows one of its
  // samples. A lost word that no beat reaches may still be fetched, because
  // the windows fetch whole words.
  function automatic bit lost_word_needed(int e);
    for (int b = 0; b < blocks_of(e); b++) begin
      int g;
      int n;
      g = group_of(e, b);
      n = 64 * tile_of(e, b) + count_of(e, b) - 1;
      for (int j = 0; j < LANES; j++) begin
        int top;
        bit any;
        top = -(1 << 30);
        any = 1'b0;
        for (int u = 0; u < UNITS; u++) begin
          if (active_of(e, b, j, u)) begin
            int d;
            d = delay_of(e, g, j, pass_of(e, b) * UNITS + u, n) / 16 - 3;
            if (!any || d < top) top = d;
            any = 1'b1;
          end
        end
        if (any && ((top + 31 + ((3 - g) & 3)) >>> 2) >= ev_lost_word[e]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    int lost;
    int lost_needed;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (expect_event < events && cycle < TIMEOUT) @(posedge clk);
    repeat (20) @(posedge clk);
    lost = 0;
    lost_needed = 0;
    for (int e = 0; e < events; e++) begin
      if (ev_lost_word[e] >= 0) lost++;
      if (ev_lost_word[e] >= 0 && lost_word_needed(e)) lost_needed++;
    end
    if (expect_event < events) begin
      $error("timed out at event %0d block %0d index %0d (streams at %0d %0d %0d %0d, fired %0d)",
             expect_event, expect_block, expect_index, fb_event, ab_event, fc_event, ac_event,
             fire_next);
      $display(
          "p0 %b %0d p1 %b %0d w_id %0d next_id %0d prep_id %0d hdr %0d r1 %b r2 %b c %b c_id %0d c_index %0d go %b dropped %b p0_complete %b hold_met %b",
          dut.p0_live_reg, dut.p0_id_reg, dut.p1_live_reg, dut.p1_id_reg, dut.w_id_reg,
          dut.next_id_reg, dut.prep_id_reg, dut.u_header.hdr_state_reg, dut.r1_valid_reg, dut.r2_valid_reg,
          dut.c_valid_reg, dut.c_id_reg, dut.c_index_reg, dut.go_reg, dut.dropped_reg,
          dut.p0_complete_reg, dut.slot_hold_met_reg);
      errors++;
    end
    if (flags_seen < lost_needed || flags_seen > lost) begin
      $error("%0d overrun flags, expected %0d to %0d", flags_seen, lost_needed, lost);
      errors++;
    end
    if (rated) begin
      real ratio;
      ratio = real'(busy) / real'(last_beat - first_beat + 1);
      $display("utilization %0d of %0d cycles, %f", busy, last_beat - first_beat + 1, ratio);
      $display("waits: %0d at %0d block starts, %0d inside blocks", start_waits, blocks_seen,
               block_waits);
      if (ratio < 0.98) begin
        $error("utilization below 98%%");
        errors++;
      end
    end
    if (short_run) begin
      for (int e = 0; e < events; e++) begin
        int idle;
        int block_port;
        int lane_port;
        int overlap;
        int allowed;
        idle = ev_last_beat[e] - ev_first_beat[e] + 1 - ev_beats[e];
        block_port = 0;
        lane_port = 0;
        overlap = 0;
        for (int b = 1; b < blocks_of(e); b++) begin
          int most;
          most = 0;
          for (int j = 0; j < LANES; j++) begin
            if (port_cycles(e, b, j) > most) most = port_cycles(e, b, j);
          end
          block_port += most;
          overlap += count_of(e, b - 1);
        end
        for (int j = 0; j < LANES; j++) begin
          int sum;
          sum = 0;
          for (int b = 1; b < blocks_of(e); b++) sum += port_cycles(e, b, j);
          if (sum > lane_port) lane_port = sum;
        end
        allowed = ((block_port > overlap) ? block_port - overlap : 0) + SHORT_MARGIN;
        $display(
            "short event %0d: %0d blocks of %0d outputs, %0d idle cycles, port %0d by block, %0d by lane, beats %0d, allowed %0d",
            e, blocks_of(e), ev_outputs[e], idle, block_port, lane_port, overlap, allowed);
        if (ev_first_beat[e] < 0 || idle > allowed) begin
          $error("event %0d of short blocks waited %0d cycles, more than %0d", e, idle, allowed);
          errors++;
        end
      end
    end
    $display("%0d beats checked, %0d errors", checked, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
