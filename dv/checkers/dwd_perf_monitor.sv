// Engine utilization per event and per block, bound into dwd_window_bank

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
    input logic        cap_valid,
    input logic        cap_start,
    input logic [ 1:0] cap_tag,
    input logic        cap_end,
    input logic        fb_valid,
    input logic [33:0] fb_context,
    input logic        ab_valid,
    input logic [33:0] ab_context,
    input logic        fc_valid,
    input logic [ 1:0] fc_tag,
    input logic        ac_valid,
    input logic [ 1:0] ac_tag,

    // Internal
    input logic go_next,
    input logic c_take,
    input logic r3_live,
    input logic ac_pairs,
    input logic x_valid,
    input logic x_first,
    input logic cover_ok,
    input logic acc_ok,
    input logic hold_ok,
    input logic hdr_take
);

  // Causes of an idle cycle, in the order the decision is read: the first
  // condition that held the engine takes the cycle
  localparam integer CAUSES = 6;
  localparam integer CAUSE_DELAYS = 0;
  localparam integer CAUSE_WEIGHTS = 1;
  localparam integer CAUSE_PREFETCH = 2;
  localparam integer CAUSE_REFILL = 3;
  localparam integer CAUSE_ACCUMULATOR = 4;
  localparam integer CAUSE_HOLD = 5;
  localparam integer CAUSE_NONE = -1;

  // Context fields of a beat
  localparam integer CTX_TILE = 2;
  localparam integer CTX_PASS = 10;
  localparam integer CTX_GROUP = 12;
  localparam integer CTX_COUNT = 16;
  localparam integer CTX_EVENT_LAST = 25;

  integer minimum;
  bit     blocks_shown;

  initial begin
    minimum = MIN_UTILIZATION;
    blocks_shown = 1'b0;
    if ($value$plusargs("min_utilization=%d", minimum) && minimum > 0) begin
      $display("utilization: events below %0d%% fail", minimum);
      blocks_shown = 1'b1;
    end
  end

  // Cause of the decision. A delay output that reached the last front stage
  // without its weights is a weights wait, any other empty decision a delays
  // wait.
  integer cause_now;

  always_comb begin
    if (go_next) cause_now = CAUSE_NONE;
    else if (!x_valid) cause_now = (c_take && r3_live && !ac_pairs) ? CAUSE_WEIGHTS : CAUSE_DELAYS;
    else if (!cover_ok) cause_now = x_first ? CAUSE_PREFETCH : CAUSE_REFILL;
    else if (!acc_ok) cause_now = CAUSE_ACCUMULATOR;
    else if (!hold_ok) cause_now = CAUSE_HOLD;
    else cause_now = CAUSE_NONE;
  end

  // The beat leaves two cycles after its decision, so an idle cycle whose
  // decision went is one that no cause explains
  integer cause_reg;
  integer cause_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause_reg  <= CAUSE_NONE;
      cause_beat <= CAUSE_NONE;
    end else begin
      cause_reg  <= cause_now;
      cause_beat <= cause_reg;
    end
  end

  function automatic string cause_list(longint delays, longint weights, longint prefetch,
                                       longint refill, longint accumulator, longint hold,
                                       longint unexplained);
    return $sformatf(
        "delays %0d, weights %0d, prefetch %0d, refill %0d, accumulator %0d, hold %0d, unexplained %0d",
        delays,
        weights,
        prefetch,
        refill,
        accumulator,
        hold,
        unexplained
    );
  endfunction

  function automatic string percent(longint part, longint whole);
    longint hundredths;
    hundredths = whole > 0 ? (part * 10000) / whole : 0;
    return $sformatf("%0d.%02d%%", hundredths / 100, hundredths % 100);
  endfunction

  // Event window from the first beat to the last beat of the last block.
  // Idle cycles are charged to the block of the beat that ends them.
  logic         open;
  logic   [1:0] open_tag;
  longint       span;
  longint       busy;
  longint       waits               [CAUSES];
  longint       unexplained;
  longint       pending             [CAUSES];
  longint       pending_unexplained;
  longint       block_waits         [CAUSES];
  longint       block_unexplained;
  longint       block_beats;
  longint       block_sum           [CAUSES];
  longint       block_sum_beats;
  integer       event_seen;
  integer       events_below;
  integer       events_unbalanced;

  // Headers taken, in block order, with the cycles when the focusing and
  // apodization headers were first offered and when the pair was taken
  localparam integer HEADERS = 4;

  longint       now_cycle;
  longint       focus_offer_at;
  longint       apod_offer_at;
  longint       header_focus_at                                               [HEADERS];
  longint       header_apod_at                                                [HEADERS];
  longint       header_taken_at                                               [HEADERS];
  integer       header_write;
  integer       header_read;
  longint       lead_focus;
  longint       lead_apod;
  longint       lead_taken;

  wire    [1:0] beat_tag = ln_context[1:0];
  wire          beat_ends = ln_valid && ln_last && ln_context[CTX_EVENT_LAST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_cycle <= 0;
      focus_offer_at = -1;
      apod_offer_at = -1;
      header_write = 0;
      header_read = 0;
      open <= 1'b0;
      event_seen <= 0;
      events_below <= 0;
      events_unbalanced <= 0;
    end else begin
      logic   now_open;
      longint now_span;
      longint now_busy;
      longint idle;
      longint explained;
      logic   blocks_differ;

      now_open = open;
      now_span = span;
      now_busy = busy;

      // Header record
      now_cycle <= now_cycle + 1;
      if (fb_valid && focus_offer_at < 0) focus_offer_at = now_cycle;
      if (ab_valid && apod_offer_at < 0) apod_offer_at = now_cycle;
      if (hdr_take) begin
        header_focus_at[header_write%HEADERS] = focus_offer_at;
        header_apod_at[header_write%HEADERS] = apod_offer_at;
        header_taken_at[header_write%HEADERS] = now_cycle;
        header_write = header_write + 1;
        focus_offer_at = -1;
        apod_offer_at = -1;
      end

      // A drop can leave headers that no beat follows
      if (drop_valid) begin
        header_read = header_write;
        focus_offer_at = -1;
        apod_offer_at = -1;
      end

      // A drop ends the window without a verdict
      if (now_open && drop_valid && drop_tag == open_tag) begin
        $display("utilization tag %0d: dropped after %0d of %0d cycles, waits: %s", open_tag,
                 now_busy, now_span, cause_list(waits[0], waits[1], waits[2], waits[3], waits[4],
                                                waits[5], unexplained));
        now_open = 1'b0;
      end

      // An event whose last beat never came was dropped before its drop was seen here
      if (ln_valid && now_open && beat_tag != open_tag) begin
        $display("utilization tag %0d: ended without its last beat after %0d of %0d cycles",
                 open_tag, now_busy, now_span);
        now_open = 1'b0;
      end

      // A beat that leaves in the cycle of its event's drop opens no window
      if (ln_valid && !now_open && !(drop_valid && drop_tag == beat_tag)) begin
        now_open = 1'b1;
        now_span = 0;
        now_busy = 0;
        for (int k = 0; k < CAUSES; k++) begin
          waits[k] = 0;
          pending[k] = 0;
          block_waits[k] = 0;
          block_sum[k] = 0;
        end
        unexplained = 0;
        pending_unexplained = 0;
        block_unexplained = 0;
        block_beats = 0;
        block_sum_beats = 0;
        open_tag   <= beat_tag;
        event_seen <= event_seen + 1;
      end

      if (now_open) begin
        now_span = now_span + 1;
        if (ln_valid) begin
          now_busy = now_busy + 1;
        end else if (cause_beat == CAUSE_NONE) begin
          unexplained = unexplained + 1;
          pending_unexplained = pending_unexplained + 1;
        end else begin
          waits[cause_beat]   = waits[cause_beat] + 1;
          pending[cause_beat] = pending[cause_beat] + 1;
        end
      end

      // Block lines
      if (now_open && ln_valid) begin
        for (int k = 0; k < CAUSES; k++) begin
          block_waits[k] = block_waits[k] + pending[k];
          pending[k] = 0;
        end
        block_unexplained = block_unexplained + pending_unexplained;
        pending_unexplained = 0;
        block_beats = block_beats + 1;
        if (block_beats == 1) begin
          if (header_read != header_write) begin
            lead_focus  = now_cycle - header_focus_at[header_read%HEADERS];
            lead_apod   = now_cycle - header_apod_at[header_read%HEADERS];
            lead_taken  = now_cycle - header_taken_at[header_read%HEADERS];
            header_read = header_read + 1;
          end else begin
            lead_focus = -1;
            lead_apod  = -1;
            lead_taken = -1;
          end
        end
        if (ln_last) begin
          if (blocks_shown)
            $display(
                "utilization tag %0d block tile %0d pass %0d group %0d: %0d outputs, %0d beats, header leads: focus %0d, apod %0d, taken %0d, waits: %s",
                beat_tag,
                ln_context[CTX_TILE+:8],
                ln_context[CTX_PASS+:2],
                ln_context[CTX_GROUP+:4],
                ln_context[CTX_COUNT+:7],
                block_beats,
                lead_focus,
                lead_apod,
                lead_taken,
                cause_list(
                    block_waits[0],
                    block_waits[1],
                    block_waits[2],
                    block_waits[3],
                    block_waits[4],
                    block_waits[5],
                    block_unexplained
                )
            );
          for (int k = 0; k < CAUSES; k++) begin
            block_sum[k]   = block_sum[k] + block_waits[k];
            block_waits[k] = 0;
          end
          block_sum_beats = block_sum_beats + block_beats;
          block_beats = 0;
          block_unexplained = 0;
        end
      end

      // Verdict, and the check that the causes and the blocks account for
      // every idle cycle
      if (now_open && beat_ends) begin
        idle = now_span - now_busy;
        explained = 0;
        blocks_differ = 1'b0;
        for (int k = 0; k < CAUSES; k++) begin
          explained = explained + waits[k];
          if (block_sum[k] != waits[k]) blocks_differ = 1'b1;
        end
        $display("utilization tag %0d: %0d of %0d cycles, %s (waits: %s)", beat_tag, now_busy,
                 now_span, percent(now_busy, now_span), cause_list(
                 waits[0], waits[1], waits[2], waits[3], waits[4], waits[5], unexplained));
        if (now_busy * 100 < longint'(minimum) * now_span) begin
          $display("utilization tag %0d: %s is below %0d%%", beat_tag, percent(now_busy, now_span),
                   minimum);
          events_below <= events_below + 1;
        end
        if (unexplained != 0 || explained != idle || block_sum_beats != now_busy || blocks_differ)
        begin
          $display(
              "utilization tag %0d: causes give %0d of %0d idle cycles, %0d unexplained, blocks give %0d of %0d beats",
              beat_tag, explained, idle, unexplained, block_sum_beats, now_busy);
          events_unbalanced <= events_unbalanced + 1;
        end
        now_open = 1'b0;
      end

      open <= now_open;
      span <= now_span;
      busy <= now_busy;
    end
  end

  // Where the waits of an event fall. A wait is charged to the tile of the
  // beat that ends it, and counted again by which generator had no beat
  // offered at the window bank's port in that cycle.
  localparam integer TILES_SHOWN = 4;

  longint tile_waits      [TILES_SHOWN+1];
  longint pending_waits;
  longint focus_missing;
  longint apod_missing;
  longint both_missing;

  // Timeline points of every tag, in cycles since reset
  longint now;
  longint fire_at         [            4];
  longint fire_after_end  [            4];
  longint capture_end_at;
  longint focus_header_at [            4];
  longint apod_header_at  [            4];
  longint taken_at        [            4];
  longint delays_at       [            4];
  longint weights_at      [            4];
  longint last_beat_at;
  integer last_beat_tag;
  longint gap_waits       [       CAUSES];
  longint gap_unexplained;
  logic   gap_open;

  function automatic string since(longint at, longint origin);
    return (at < 0 || origin < 0) ? "none" : $sformatf("%0d", at - origin);
  endfunction

  function automatic string tile_list();
    return $sformatf(
        "tile 0 %0d, tile 1 %0d, tile 2 %0d, tile 3 %0d, later %0d",
        tile_waits[0],
        tile_waits[1],
        tile_waits[2],
        tile_waits[3],
        tile_waits[TILES_SHOWN]
    );
  endfunction

  wire [1:0] fb_tag = fb_context[1:0];
  wire [1:0] ab_tag = ab_context[1:0];
  wire [7:0] beat_tile = ln_context[9:2];
  wire       window_starts = ln_valid && (!open || beat_tag != open_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      gap_open <= 1'b0;
      last_beat_at <= -1;
      last_beat_tag <= -1;
      capture_end_at <= -1;
      for (int t = 0; t < 4; t++) begin
        fire_at[t] <= -1;
        fire_after_end[t] <= -1;
        focus_header_at[t] <= -1;
        apod_header_at[t] <= -1;
        taken_at[t] <= -1;
        delays_at[t] <= -1;
        weights_at[t] <= -1;
      end
    end else begin
      now <= now + 1;

      // First offer of each stream after the fire of its tag
      if (cap_end) capture_end_at <= now;
      if (cap_valid && cap_start) begin
        fire_at[cap_tag] <= now;
        fire_after_end[cap_tag] <= capture_end_at < 0 ? -1 : now - capture_end_at;
        focus_header_at[cap_tag] <= -1;
        apod_header_at[cap_tag] <= -1;
        taken_at[cap_tag] <= -1;
        delays_at[cap_tag] <= -1;
        weights_at[cap_tag] <= -1;
      end else begin
        if (fb_valid && focus_header_at[fb_tag] < 0) focus_header_at[fb_tag] <= now;
        if (ab_valid && apod_header_at[ab_tag] < 0) apod_header_at[ab_tag] <= now;
        if (hdr_take && taken_at[fb_tag] < 0) taken_at[fb_tag] <= now;
        if (fc_valid && delays_at[fc_tag] < 0) delays_at[fc_tag] <= now;
        if (ac_valid && weights_at[ac_tag] < 0) weights_at[ac_tag] <= now;
      end

      // Inside an event window
      if (window_starts) begin
        for (int k = 0; k <= TILES_SHOWN; k++) tile_waits[k] = 0;
        pending_waits = 0;
        focus_missing = 0;
        apod_missing  = 0;
        both_missing  = 0;
      end
      if (open && !ln_valid) begin
        pending_waits = pending_waits + 1;
        if (!fc_valid && !ac_valid) both_missing = both_missing + 1;
        else if (!fc_valid) focus_missing = focus_missing + 1;
        else if (!ac_valid) apod_missing = apod_missing + 1;
      end
      if (ln_valid) begin
        tile_waits[(int'(beat_tile)<TILES_SHOWN)?int'(beat_tile) : TILES_SHOWN] += pending_waits;
        pending_waits = 0;
      end
      if ((open || window_starts) && beat_ends)
        $display(
            "utilization tag %0d detail: waits by tile: %s; waits with no beat offered: delays %0d, weights %0d, both %0d",
            beat_tag,
            tile_list(),
            focus_missing,
            apod_missing,
            both_missing
        );

      // Between the last beat of one event and the first beat of the next
      if (gap_open && !ln_valid) begin
        if (cause_beat == CAUSE_NONE) gap_unexplained = gap_unexplained + 1;
        else gap_waits[cause_beat] = gap_waits[cause_beat] + 1;
      end
      if (window_starts) begin
        $display(
            "utilization tag %0d timeline: fire %s cycles after the previous capture ended, then cycles to focus header %s, apod header %s, header taken %s, delays %s, weights %s, first beat %s",
            beat_tag, fire_after_end[beat_tag] < 0 ? "none" : $sformatf
            ("%0d", fire_after_end[beat_tag]), since(focus_header_at[beat_tag], fire_at[beat_tag]),
            since(apod_header_at[beat_tag], fire_at[beat_tag]), since(
            taken_at[beat_tag], fire_at[beat_tag]), since(delays_at[beat_tag], fire_at[beat_tag]),
            since(weights_at[beat_tag], fire_at[beat_tag]), since(now, fire_at[beat_tag]));
        if (last_beat_at >= 0)
          $display(
              "utilization gap tag %0d to %0d: %0d cycles, fire at %s cycles from the last beat (waits: %s)",
              last_beat_tag,
              beat_tag,
              now - last_beat_at - 1,
              since(
                  fire_at[beat_tag], last_beat_at
              ),
              cause_list(
                  gap_waits[0],
                  gap_waits[1],
                  gap_waits[2],
                  gap_waits[3],
                  gap_waits[4],
                  gap_waits[5],
                  gap_unexplained
              )
          );
        gap_open <= 1'b0;
      end
      if ((open || window_starts) && beat_ends) begin
        last_beat_at  <= now;
        last_beat_tag <= int'(beat_tag);
        gap_open      <= 1'b1;
        for (int k = 0; k < CAUSES; k++) gap_waits[k] = 0;
        gap_unexplained = 0;
      end
    end
  end

  // Fail at the end rather than at the first slow event, so every event is measured
  final begin
    if (events_below > 0) $error("utilization: %0d events below %0d%%", events_below, minimum);
    if (events_unbalanced > 0)
      $error(
          "utilization: %0d events whose idle cycles the causes do not account for",
          events_unbalanced
      );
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
    .cap_valid (cap_valid),
    .cap_start (cap_start),
    .cap_tag   (cap_tag),
    .cap_end   (cap_end),
    .fb_valid  (fb_valid),
    .fb_context(fb_context),
    .ab_valid  (ab_valid),
    .ab_context(ab_context),
    .fc_valid  (fc_valid),
    .fc_tag    (fc_tag),
    .ac_valid  (ac_valid),
    .ac_tag    (ac_tag),
    .go_next   (go_next),
    .c_take    (c_take),
    .r3_live   (r3_live),
    .ac_pairs  (ac_pairs),
    .x_valid   (x_valid),
    .x_first   (x_first),
    .cover_ok  (cover_ok),
    .acc_ok    (acc_ok),
    .hold_ok   (hold_ok),
    .hdr_take  (hdr_take)
);
