// Window bank invariants, bound into dwd_window_bank

`include "dwd_defs.vh"

module dwd_window_bank_checker #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                      fb_valid,
    input logic                      fb_ready,
    input logic [              33:0] fb_context,
    input logic [20*LANES*UNITS-1:0] fb_first_delay,
    input logic [              15:0] fb_hold_sample,
    input logic                      ab_valid,
    input logic                      ab_ready,
    input logic [              33:0] ab_context,
    input logic [   LANES*UNITS-1:0] ab_active,
    input logic                      fc_valid,
    input logic                      fc_ready,
    input logic [20*LANES*UNITS-1:0] fc_delay,
    input logic                      fc_last,
    input logic [               1:0] fc_tag,
    input logic                      ac_valid,
    input logic                      ac_ready,
    input logic [16*LANES*UNITS-1:0] ac_weight,
    input logic [   LANES*UNITS-1:0] ac_zero,
    input logic [      16*UNITS-1:0] ac_tx_weight,
    input logic                      ac_last,
    input logic [               1:0] ac_tag,

    input logic [                    LANES-1:0] rq_valid,
    input logic [                    LANES-1:0] rq_ready,
    input logic [                  2*LANES-1:0] rq_tag,
    input logic [`DWD_GROUP_W(LANES)*LANES-1:0] rq_group,
    input logic [                 16*LANES-1:0] rq_word,
    input logic [                    LANES-1:0] rs_valid,
    input logic [                 64*LANES-1:0] rs_data,
    input logic [                  2*LANES-1:0] rs_status,

    input logic             cap_valid,
    input logic             cap_start,
    input logic [      1:0] cap_tag,
    input logic             cap_end,
    input logic [      1:0] cap_report_tag,
    input logic [     15:0] cap_end_samples,
    input logic [UNITS-1:0] acc_free,
    input logic             drop_valid,
    input logic [      1:0] drop_tag,

    input logic                   ln_valid,
    input logic [           33:0] ln_context,
    input logic [            5:0] ln_index,
    input logic                   ln_last,
    input logic [  512*LANES-1:0] ln_window,
    input logic [   32*LANES-1:0] ln_late,
    input logic [LANES*UNITS-1:0] ln_zero,
    input logic [   16*UNITS-1:0] ln_tx_weight,

    // Internal
    input logic                go_reg,
    input logic                hdr_take,
    input logic                c_first,
    input logic [         2:0] c_id_reg,
    input logic [         1:0] c_tag,
    input logic [   LANES-1:0] c_step,
    input logic [16*LANES-1:0] c_min,
    input logic [         2:0] next_id_reg,
    input logic                fc_move,
    input logic                r3_move,
    input logic                r3_last_reg,
    input logic [         2:0] r3_id_reg,
    input logic [         5:0] prep_index_reg,
    input logic [         2:0] prep_id_reg,
    input logic [    4*34-1:0] slot_context_reg,
    input logic [ 4*LANES-1:0] slot_lanes_reg,
    input logic                p0_live_reg,
    input logic [         1:0] p0_tag,
    input logic                p1_live_reg,
    input logic [         1:0] p1_tag,
    input logic                w_live_reg,
    input logic                w_retired_reg,
    input logic [         1:0] w_tag,
    input logic                r1_valid_reg,
    input logic [         1:0] r1_tag,
    input logic                r2_valid_reg,
    input logic [         1:0] r2_tag,
    input logic                r3_valid_reg,
    input logic [         1:0] r3_tag,
    input logic                c_valid_reg
);

  localparam integer GROUP_W = `DWD_GROUP_W(LANES);
  localparam integer PAIRS = LANES * UNITS;

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  // Tags named on drop_valid, from the next cycle until their next fire
  logic [3:0] dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= 4'd0;
    end else begin
      if (drop_valid) dropped[drop_tag] <= 1'b1;
      if (cap_valid && cap_start) dropped[cap_tag] <= 1'b0;
    end
  end

  // A generator may withdraw in the drop cycle itself
  wire [3:0] dropping = dropped | (drop_valid ? (4'b0001 << drop_tag) : 4'b0000);

  // Streams hold until taken, except that a beat of a dropped tag may go away
  fb_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      fb_valid && !fb_ready |=> (fb_valid && $stable(
      {fb_context, fb_first_delay, fb_hold_sample}
  )) || dropping[$past(
      fb_context[1:0]
  )]);

  ab_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      ab_valid && !ab_ready |=> (ab_valid && $stable(
      {ab_context, ab_active}
  )) || dropping[$past(
      ab_context[1:0]
  )]);

  fc_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      fc_valid && !fc_ready |=> (fc_valid && $stable(
      {fc_delay, fc_last, fc_tag}
  )) || dropping[$past(
      fc_tag
  )]);

  ac_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      ac_valid && !ac_ready |=> (ac_valid && $stable(
      {ac_weight, ac_zero, ac_tx_weight, ac_last, ac_tag}
  )) || dropping[$past(
      ac_tag
  )]);

  // Ready is raised only for a beat that is offered
  ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fb_ready || fb_valid) && (!ab_ready || ab_valid) && (!fc_ready || fc_valid) &&
      (!ac_ready || ac_valid));

  // Focus and apod walk the same blocks
  headers_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_take |-> fb_valid && fb_ready && ab_valid && ab_ready && (fb_context == ab_context));

  wire [33:0] prep_context = slot_context_reg[prep_id_reg[1:0]*34+:34];
  wire [33:0] r3_context = slot_context_reg[r3_id_reg[1:0]*34+:34];

  fc_last_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_move |-> fc_last == ({1'b0, prep_index_reg} == prep_context[22:16] - 7'd1));

  fc_tag_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) fc_move |-> fc_tag == prep_context[1:0]);

  ac_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n) r3_move |-> ac_last == r3_last_reg);

  ac_tag_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) r3_move |-> ac_tag == r3_context[1:0]);

  // The front stage's tag register mirrors its slot context
  c_tag_mirrors_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_tag == slot_context_reg[c_id_reg[1:0]*34+:2])
  else $error("front stage tag %0d differs from its slot context", c_tag);

  // Nothing of a dropped event goes out after the drop cycle, since the beam
  // units clear their stages of its tag only in that cycle
  no_beat_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ln_valid |-> !dropped[ln_context[1:0]]);

  // Work of a dropped tag is never taken as a block or a beat until its next
  // fire, and two cycles after the drop no window or front stage holds it
  dropped_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hdr_take && dropped[fb_context[1:0]]) && !(fc_move && dropped[fc_tag]) &&
      !(r3_move && dropped[ac_tag]));

  logic [1:0] purge_valid;
  logic [1:0] purge_tag_first;
  logic [1:0] purge_tag;

  always_ff @(posedge clk) begin
    purge_valid     <= {purge_valid[0], drop_valid && rst_n};
    purge_tag_first <= drop_tag;
    purge_tag       <= purge_tag_first;
  end

  dropped_purged :
  assert property (@(posedge clk) disable iff (!rst_n)
      purge_valid[1] && dropped[purge_tag] |->
      !(p0_live_reg && p0_tag == purge_tag) && !(p1_live_reg && p1_tag == purge_tag) &&
      !(w_live_reg && !w_retired_reg && w_tag == purge_tag) &&
      !(r1_valid_reg && r1_tag == purge_tag) && !(r2_valid_reg && r2_tag == purge_tag) &&
      !(r3_valid_reg && r3_tag == purge_tag) && !(c_valid_reg && c_tag == purge_tag))
  else $error("window_bank: work of dropped tag %0d left two cycles after the drop", purge_tag);

  ln_last_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ln_valid |-> ln_last == ({1'b0, ln_index} == ln_context[22:16] - 7'd1));

  // Requests hold until accepted
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_request
      rq_holds :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
          rq_valid[lane] && !rq_ready[lane] |=> rq_valid[lane] &&
          $stable(
          {rq_tag[lane*2+:2], rq_group[lane*GROUP_W+:GROUP_W], rq_word[lane*16+:16]}
      ));
    end
  endgenerate

  // A block start waits for a free buffer in every unit of the pass. The
  // decision sees acc_free registered, and the beat leaves two cycles later.
  // The check looks three cycles back, so it waits that long after a reset.
  logic [2:0] reset_recent;

  always_ff @(posedge clk) reset_recent <= {reset_recent[1:0], !rst_n};

  pass_starts_on_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(|reset_recent))
      ln_valid && ln_context[23] && (ln_index == 6'd0) |->
      &($past(
      acc_free, 3
  ) | ~ln_context[26+:UNITS]));

  // Block bases from the focus header, by block id
  logic [16*LANES-1:0] header_min[4];
  logic [LANES-1:0] header_lanes[4];

  always_ff @(posedge clk) begin
    if (hdr_take) begin
      for (int j = 0; j < LANES; j++) begin
        logic [15:0] least;
        logic any;
        least = 16'hFFFF;
        any   = 1'b0;
        for (int u = 0; u < UNITS; u++) begin
          if (ab_active[j*UNITS+u]) begin
            any = 1'b1;
            if (fb_first_delay[(j*UNITS+u)*20+4+:16] < least)
              least = fb_first_delay[(j*UNITS+u)*20+4+:16];
          end
        end
        header_min[next_id_reg[1:0]][j*16+:16] <= least;
        header_lanes[next_id_reg[1:0]][j] <= any;
      end
    end
  end

  // The base of every active lane starts at the header's base and moves by 0
  // or 1 per output
  logic [16*LANES-1:0] last_min;
  logic [16*LANES-1:0] beat_min;
  logic [         2:0] beat_id;

  always_ff @(posedge clk) begin
    if (rst_n && go_reg) begin
      for (int j = 0; j < LANES; j++) begin
        if (header_lanes[c_id_reg[1:0]][j]) begin
          if (c_first) begin
            assert (c_min[j*16+:16] == header_min[c_id_reg[1:0]][j*16+:16])
            else $error("window_bank: lane %0d first base differs from the block header", j);
          end else begin
            assert ((c_min[j*16+:16] - last_min[j*16+:16]) == {15'd0, c_step[j]})
            else
              $error(
                  "window_bank: lane %0d base moved from %0d to %0d",
                  j,
                  last_min[j*16+:16],
                  c_min[j*16+:16]
              );
          end
        end
      end
      last_min <= c_min;
      beat_min <= c_min;
      beat_id  <= c_id_reg;
    end
  end

  // Shadow of every answered word, by capture generation of the tag
  logic   [63:0] shadow_data  [longint];
  logic   [ 1:0] shadow_status[longint];
  longint        pending      [LANES]   [$];
  int            generation   [    4];
  logic   [ 3:0] ended;
  logic   [15:0] end_samples  [    4];

  function automatic longint word_key(int tag, int j, int group, int word);
    return {16'(generation[tag]), 2'(tag), 8'(j), 8'(group), 30'(word)};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 4; t++) generation[t] <= 0;
      ended <= 4'd0;
      for (int j = 0; j < LANES; j++) pending[j].delete();
    end else begin
      for (int j = 0; j < LANES; j++) begin
        if (rs_valid[j]) begin
          assert (pending[j].size() > 0)
          else $error("window_bank: lane %0d answer with no request", j);
          if (pending[j].size() > 0) begin
            longint key;
            key = pending[j].pop_front();
            shadow_data[key] = rs_data[j*64+:64];
            shadow_status[key] = rs_status[j*2+:2];
          end
        end
        if (rq_valid[j] && rq_ready[j]) begin
          pending[j].push_back(
              word_key(rq_tag[j*2+:2], j, rq_group[j*GROUP_W+:GROUP_W], $signed(rq_word[j*16+:16])
              ));
        end
      end
      if (cap_end) begin
        ended[cap_report_tag] <= 1'b1;
        end_samples[cap_report_tag] <= cap_end_samples;
      end
      if (cap_valid && cap_start) begin
        generation[cap_tag] <= generation[cap_tag] + 1;
        ended[cap_tag] <= 1'b0;
      end
    end
  end

  // Every active lane of a beat shows exactly samples base..base+31 as
  // answered, with the late marks of outside words and of the capture end
  always_ff @(posedge clk) begin
    if (rst_n && ln_valid) begin
      int tag;
      int group;
      int phase;
      tag   = ln_context[1:0];
      group = ln_context[12+:GROUP_W];
      phase = (3 - group) & 3;
      for (int j = 0; j < LANES; j++) begin
        if (header_lanes[beat_id[1:0]][j]) begin
          for (int k = 0; k < 32; k++) begin
            int sample;
            int word;
            int position;
            longint key;
            logic [15:0] value;
            logic late;
            sample   = int'(beat_min[j*16+:16]) - 3 + k;
            word     = (sample + phase) >>> 2;
            position = (sample + phase) & 3;
            key      = word_key(tag, j, group, word);
            if (!shadow_data.exists(key)) begin
              $error("window_bank: lane %0d sample %0d shown but never fetched", j, sample);
              break;
            end
            // A word answered overwritten ends its event in OVERRUN, whose lines
            // are undefined, and a beat already on its way may show stale data
            if (shadow_status[key] == `DWD_RD_OVERWRITTEN) continue;
            value = shadow_data[key][position*16+:16];
            late = ((shadow_status[key] == `DWD_RD_OUTSIDE) && (sample >= 0)) ||
                (ended[tag] && (sample >= int'(end_samples[tag])));
            assert (ln_window[(j*32+k)*16+:16] == value && ln_late[j*32+k] == late)
            else begin
              $error("window_bank: lane %0d sample %0d shows %h late %b, fetched %h late %b", j,
                     sample, ln_window[(j*32+k)*16+:16], ln_late[j*32+k], value, late);
              break;
            end
          end
        end
      end
    end
  end

  // Pairs that are not active are gated
  always_ff @(posedge clk) begin
    if (rst_n && ln_valid) begin
      for (int j = 0; j < LANES; j++) begin
        if (!header_lanes[beat_id[1:0]][j]) begin
          assert (&ln_zero[j*UNITS+:UNITS])
          else $error("window_bank: lane %0d has no active pair but is not gated", j);
        end
      end
    end
  end

  // Every group of a pass brings the transmit weights of its first group, as
  // the tile accumulator keeps only those
  logic [16*UNITS-1:0] first_tx_weight[0:63];
  logic [        63:0] first_seen;
  logic [        11:0] first_pass;
  wire  [        11:0] ln_pass;
  wire  [   UNITS-1:0] ln_units;

  assign ln_pass  = {ln_context[10+:2], ln_context[2+:8], ln_context[0+:2]};
  assign ln_units = ln_context[26+:UNITS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_seen <= '0;
    end else if (ln_valid && ln_context[23]) begin
      if (ln_index == 6'd0) first_seen <= 64'd1;
      else first_seen[ln_index] <= 1'b1;
      first_tx_weight[ln_index] <= ln_tx_weight;
      first_pass <= ln_pass;
    end else if (ln_valid && first_seen[ln_index] && (ln_pass == first_pass)) begin
      for (int u = 0; u < UNITS; u++) begin
        if (ln_units[u]) begin
          later_group_same_tx_weight :
          assert (ln_tx_weight[16*u+:16] == first_tx_weight[ln_index][16*u+:16])
          else
            $error(
                "window_bank: unit %0d index %0d of a later group has transmit weight %0d, its first group %0d",
                u,
                ln_index,
                ln_tx_weight[16*u+:16],
                first_tx_weight[ln_index][16*u+:16]
            );
        end
      end
    end
  end

endmodule

bind dwd_window_bank dwd_window_bank_checker #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_window_bank_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fb_valid        (fb_valid),
    .fb_ready        (fb_ready),
    .fb_context      (fb_context),
    .fb_first_delay  (fb_first_delay),
    .fb_hold_sample  (fb_hold_sample),
    .ab_valid        (ab_valid),
    .ab_ready        (ab_ready),
    .ab_context      (ab_context),
    .ab_active       (ab_active),
    .fc_valid        (fc_valid),
    .fc_ready        (fc_ready),
    .fc_delay        (fc_delay),
    .fc_last         (fc_last),
    .fc_tag          (fc_tag),
    .ac_valid        (ac_valid),
    .ac_ready        (ac_ready),
    .ac_weight       (ac_weight),
    .ac_zero         (ac_zero),
    .ac_tx_weight    (ac_tx_weight),
    .ac_last         (ac_last),
    .ac_tag          (ac_tag),
    .rq_valid        (rq_valid),
    .rq_ready        (rq_ready),
    .rq_tag          (rq_tag),
    .rq_group        (rq_group),
    .rq_word         (rq_word),
    .rs_valid        (rs_valid),
    .rs_data         (rs_data),
    .rs_status       (rs_status),
    .cap_valid       (cap_valid),
    .cap_start       (cap_start),
    .cap_tag         (cap_tag),
    .cap_end         (cap_end),
    .cap_report_tag  (cap_report_tag),
    .cap_end_samples (cap_end_samples),
    .acc_free        (acc_free),
    .drop_valid      (drop_valid),
    .drop_tag        (drop_tag),
    .ln_valid        (ln_valid),
    .ln_context      (ln_context),
    .ln_index        (ln_index),
    .ln_last         (ln_last),
    .ln_window       (ln_window),
    .ln_late         (ln_late),
    .ln_zero         (ln_zero),
    .ln_tx_weight    (ln_tx_weight),
    .go_reg          (go_reg),
    .hdr_take        (hdr_take),
    .c_first         (c_first),
    .c_id_reg        (c_id_reg),
    .c_tag           (c_tag),
    .c_step          (c_step),
    .c_min           (c_min),
    .next_id_reg     (next_id_reg),
    .fc_move         (fc_move),
    .r3_move         (r3_move),
    .r3_last_reg     (r3_last_reg),
    .r3_id_reg       (r3_id_reg),
    .prep_index_reg  (prep_index_reg),
    .prep_id_reg     (prep_id_reg),
    .slot_context_reg(slot_context_reg),
    .slot_lanes_reg  (slot_lanes_reg),
    .p0_live_reg     (p0_live_reg),
    .p0_tag          (p0_tag),
    .p1_live_reg     (p1_live_reg),
    .p1_tag          (p1_tag),
    .w_live_reg      (w_live_reg),
    .w_retired_reg   (w_retired_reg),
    .w_tag           (w_tag),
    .r1_valid_reg    (r1_valid_reg),
    .r1_tag          (r1_tag),
    .r2_valid_reg    (r2_valid_reg),
    .r2_tag          (r2_tag),
    .r3_valid_reg    (r3_valid_reg),
    .r3_tag          (r3_tag),
    .c_valid_reg     (c_valid_reg)
);
