// Engine utilization per event, bound into dwd_window_bank

module dwd_perf_monitor #(
    parameter integer MIN_UTILIZATION = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ln_valid,
    input logic [33:0] ln_context,
    input logic        ln_last,
    input logic        drop_valid,
    input logic [ 1:0] drop_tag,

    // Internal
    input logic go_next,
    input logic c_take,
    input logic r3_live,
    input logic ac_pairs,
    input logic x_valid,
    input logic x_first,
    input logic cover_ok,
    input logic acc_ok,
    input logic hold_ok
);

  localparam integer CAUSES = 7;
  localparam integer CAUSE_DELAYS = 0;
  localparam integer CAUSE_WEIGHTS = 1;
  localparam integer CAUSE_PREFETCH = 2;
  localparam integer CAUSE_REFILL = 3;
  localparam integer CAUSE_ACCUMULATOR = 4;
  localparam integer CAUSE_HOLD = 5;
  localparam integer CAUSE_DROPPED = 6;

  integer minimum;

  initial begin
    minimum = MIN_UTILIZATION;
    if ($value$plusargs("min_utilization=%d", minimum) && minimum > 0)
      $display("utilization: events below %0d%% fail", minimum);
  end

  // Why the decision held the engine
  integer cause_now;

  always_comb begin
    if (go_next) cause_now = -1;
    else if (!x_valid) cause_now = (c_take && r3_live && !ac_pairs) ? CAUSE_WEIGHTS : CAUSE_DELAYS;
    else if (!cover_ok) cause_now = x_first ? CAUSE_PREFETCH : CAUSE_REFILL;
    else if (!acc_ok) cause_now = CAUSE_ACCUMULATOR;
    else if (!hold_ok) cause_now = CAUSE_HOLD;
    else cause_now = CAUSE_DROPPED;
  end

  // The beat leaves two cycles after its decision
  integer cause_reg;
  integer cause_beat;

  always_ff @(posedge clk) begin
    cause_reg  <= cause_now;
    cause_beat <= (cause_reg < 0) ? CAUSE_DROPPED : cause_reg;
  end

  // Event window from the first beat to the last beat of the last block
  logic         open;
  logic   [1:0] open_tag;
  longint       span;
  longint       busy;
  longint       waits      [CAUSES];
  integer       event_seen;
  integer       events_below;

  function automatic string percent(longint part, longint whole);
    longint hundredths;
    hundredths = whole > 0 ? (part * 10000) / whole : 0;
    return $sformatf("%0d.%02d%%", hundredths / 100, hundredths % 100);
  endfunction

  function automatic string wait_list();
    return $sformatf(
        "waits: delays %0d, weights %0d, prefetch %0d, refill %0d, accumulator %0d, hold %0d, dropped %0d",
        waits[CAUSE_DELAYS],
        waits[CAUSE_WEIGHTS],
        waits[CAUSE_PREFETCH],
        waits[CAUSE_REFILL],
        waits[CAUSE_ACCUMULATOR],
        waits[CAUSE_HOLD],
        waits[CAUSE_DROPPED]
    );
  endfunction

  wire [1:0] beat_tag = ln_context[1:0];
  wire       beat_ends = ln_valid && ln_last && ln_context[25];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      event_seen <= 0;
      events_below <= 0;
    end else begin
      logic   now_open;
      longint now_span;
      longint now_busy;

      now_open = open;
      now_span = span;
      now_busy = busy;

      // A drop ends the window without a verdict
      if (now_open && drop_valid && drop_tag == open_tag) begin
        $display("utilization tag %0d: dropped after %0d of %0d cycles, %s", open_tag, now_busy,
                 now_span, wait_list());
        now_open = 1'b0;
      end

      // An event whose last beat never came was dropped before its drop was seen here
      if (ln_valid && now_open && beat_tag != open_tag) begin
        $display("utilization tag %0d: ended without its last beat after %0d of %0d cycles",
                 open_tag, now_busy, now_span);
        now_open = 1'b0;
      end

      if (ln_valid && !now_open) begin
        now_open = 1'b1;
        now_span = 0;
        now_busy = 0;
        for (int k = 0; k < CAUSES; k++) waits[k] = 0;
        open_tag   <= beat_tag;
        event_seen <= event_seen + 1;
      end

      if (now_open) begin
        now_span = now_span + 1;
        if (ln_valid) now_busy = now_busy + 1;
        else if (cause_beat >= 0) waits[cause_beat] = waits[cause_beat] + 1;
      end

      if (now_open && beat_ends) begin
        $display("utilization tag %0d: %0d of %0d cycles, %s (%s)", beat_tag, now_busy, now_span,
                 percent(now_busy, now_span), wait_list());
        if (now_busy * 100 < longint'(minimum) * now_span) begin
          $display("utilization tag %0d: %s is below %0d%%", beat_tag, percent(now_busy, now_span),
                   minimum);
          events_below <= events_below + 1;
        end
        now_open = 1'b0;
      end

      open <= now_open;
      span <= now_span;
      busy <= now_busy;
    end
  end

  // Fail at the end rather than at the first slow event, so every event is measured
  final begin
    if (events_below > 0) $error("utilization: %0d events below %0d%%", events_below, minimum);
  end

endmodule

bind dwd_window_bank dwd_perf_monitor u_perf_monitor (
    .clk       (clk),
    .rst_n     (rst_n),
    .ln_valid  (ln_valid),
    .ln_context(ln_context),
    .ln_last   (ln_last),
    .drop_valid(drop_valid),
    .drop_tag  (drop_tag),
    .go_next   (go_next),
    .c_take    (c_take),
    .r3_live   (r3_live),
    .ac_pairs  (ac_pairs),
    .x_valid   (x_valid),
    .x_first   (x_first),
    .cover_ok  (cover_ok),
    .acc_ok    (acc_ok),
    .hold_ok   (hold_ok)
);
