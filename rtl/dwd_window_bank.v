// Shared sample windows of the L lanes and the single advance decision of the
// engine. Block headers from focus and apod start the prefetch of the next two
// blocks' windows while the current block runs, and per-output delays and
// weights pass three stages (base, step, offsets) ahead of the decision. The
// engine advances one output when its delays and weights are there, every
// active lane holds base..base+31, and at a block start the accumulators and
// the first-block hold allow it.

`include "dwd_defs.vh"

module dwd_window_bank #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // Focus block headers
    input  wire                                fb_valid,
    output wire                                fb_ready,
    input  wire [                        33:0] fb_context,
    // Only the integer part of the first delays sets the window base
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`DWD_DELAY_W*LANES*UNITS-1:0] fb_first_delay,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                        15:0] fb_hold_sample,

    // Apod block headers, of whose context only the checker compares more
    // than the tag
    input  wire                   ab_valid,
    output wire                   ab_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [           33:0] ab_context,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [LANES*UNITS-1:0] ab_active,

    // Focus per output
    input  wire                                fc_valid,
    output wire                                fc_ready,
    input  wire [`DWD_DELAY_W*LANES*UNITS-1:0] fc_delay,
    input  wire                                fc_last,
    input  wire [              `DWD_TAG_W-1:0] fc_tag,

    // Apod per output, whose last flag only the checker compares
    input  wire                                 ac_valid,
    output wire                                 ac_ready,
    input  wire [`DWD_WEIGHT_W*LANES*UNITS-1:0] ac_weight,
    input  wire [              LANES*UNITS-1:0] ac_zero,
    input  wire [      `DWD_WEIGHT_W*UNITS-1:0] ac_tx_weight,
    // verilator lint_off UNUSEDSIGNAL
    input  wire                                 ac_last,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [               `DWD_TAG_W-1:0] ac_tag,

    // Refill ports, one per lane
    output wire [                    LANES-1:0] rq_valid,
    input  wire [                    LANES-1:0] rq_ready,
    output wire [         `DWD_TAG_W*LANES-1:0] rq_tag,
    output wire [`DWD_GROUP_W(LANES)*LANES-1:0] rq_group,
    output wire [                 16*LANES-1:0] rq_word,
    input  wire [                    LANES-1:0] rs_valid,
    input  wire [        `DWD_WORD_W*LANES-1:0] rs_data,
    input  wire [                  2*LANES-1:0] rs_status,

    // Capture progress
    input wire [          15:0] landed_samples,
    input wire [`DWD_TAG_W-1:0] landed_tag,
    input wire                  cap_valid,
    input wire                  cap_start,
    input wire [`DWD_TAG_W-1:0] cap_tag,
    input wire                  cap_end,
    input wire [`DWD_TAG_W-1:0] cap_report_tag,
    input wire [          15:0] cap_end_samples,

    input wire [UNITS-1:0] acc_free,

    // Beat to the beam units
    output wire                                               ln_valid,
    output wire [                                       33:0] ln_context,
    output wire [                                        5:0] ln_index,
    output wire                                               ln_last,
    output wire [LANES*`DWD_WINDOW_SAMPLES*`DWD_SAMPLE_W-1:0] ln_window,
    output wire [              LANES*`DWD_WINDOW_SAMPLES-1:0] ln_late,
    output wire [                          5*LANES*UNITS-1:0] ln_offset,
    output wire [                            LANES*UNITS-1:0] ln_over,
    output wire [                          4*LANES*UNITS-1:0] ln_phase,
    output wire [              `DWD_WEIGHT_W*LANES*UNITS-1:0] ln_weight,
    output wire [                            LANES*UNITS-1:0] ln_zero,
    output wire [                    `DWD_WEIGHT_W*UNITS-1:0] ln_tx_weight,

    input wire                  drop_valid,
    input wire [`DWD_TAG_W-1:0] drop_tag,

    output wire                       flag_valid_window,
    output wire [     `DWD_TAG_W-1:0] flag_tag_window,
    output wire [`DWD_ST_FLAGS_W-1:0] flag_bits_window
);

  `include "dwd_build.vh"

  // Block context fields
  localparam integer CTX_W = 34;
  localparam integer CTX_TAG = 0;
  localparam integer CTX_TILE = 2;
  localparam integer CTX_PASS = 10;
  localparam integer CTX_GROUP = 12;
  localparam integer CTX_COUNT = 16;
  localparam integer CTX_FIRST_GROUP = 23;
  localparam integer CTX_BEAM_MASK = 26;

  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer DELAY_W = `DWD_DELAY_W;
  localparam integer FRAC_W = `DWD_DELAY_FRAC_W;
  localparam integer INT_W = `DWD_DELAY_INT_W;
  localparam integer WEIGHT_W = `DWD_WEIGHT_W;
  localparam integer TX_WEIGHT_W = `DWD_WEIGHT_W * UNITS;
  localparam integer WINDOW_W = `DWD_WINDOW_SAMPLES * `DWD_SAMPLE_W;
  localparam integer WINDOW = `DWD_WINDOW_SAMPLES;
  localparam integer WORD_W = `DWD_WORD_W;

  // The accumulators show a claim one cycle after its beat, and acc_free is
  // registered here, so a block start keeps the next one off for three
  // decisions
  localparam [1:0] ACC_HOLDOFF = 2'd3;

  // Block ids count modulo 8 and pick one of four slots. The active block
  // and the two prefetch blocks hold three slots, and the wider id keeps a
  // late answer to a released window from matching a new block.
  localparam integer ID_W = 3;
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;

  // Registered inputs
  reg  [           15:0] landed_samples_reg;
  reg  [      TAG_W-1:0] landed_tag_reg;
  reg  [      UNITS-1:0] acc_free_reg;

  // Event state per tag
  reg  [            3:0] dropped_reg;
  reg  [            3:0] ended_reg;
  reg  [       4*16-1:0] end_samples_reg;
  reg  [            3:0] overrun_pending_reg;
  reg                    flag_valid_reg;
  reg  [      TAG_W-1:0] flag_tag_reg;

  // Id of the next block
  reg  [       ID_W-1:0] next_id_reg;

  // Four block slots, by the low bits of the block id
  reg  [SLOTS*CTX_W-1:0] slot_context_reg;
  reg  [SLOTS*PAIRS-1:0] slot_active_reg;
  reg  [SLOTS*LANES-1:0] slot_lanes_reg;
  reg  [   SLOTS*16-1:0] slot_hold_reg;
  reg  [      SLOTS-1:0] slot_hold_met_reg;

  // Windows
  reg                    p0_live_reg;
  reg  [       ID_W-1:0] p0_id_reg;
  reg                    p0_complete_reg;
  reg                    p1_live_reg;
  reg  [       ID_W-1:0] p1_id_reg;
  reg                    w_live_reg;
  reg                    w_retired_reg;
  reg  [       ID_W-1:0] w_id_reg;
  reg  [            6:0] w_reach_reg;

  // Front stages
  reg  [       ID_W-1:0] prep_id_reg;
  reg  [            5:0] prep_index_reg;
  reg                    r1_valid_reg;
  reg  [       ID_W-1:0] r1_id_reg;
  reg  [            5:0] r1_index_reg;
  reg                    r1_last_reg;
  reg                    r2_valid_reg;
  reg  [       ID_W-1:0] r2_id_reg;
  reg  [            5:0] r2_index_reg;
  reg                    r2_last_reg;
  reg                    r3_valid_reg;
  reg  [       ID_W-1:0] r3_id_reg;
  reg  [            5:0] r3_index_reg;
  reg                    r3_last_reg;
  reg                    c_valid_reg;
  reg  [       ID_W-1:0] c_id_reg;
  reg  [            5:0] c_index_reg;
  reg                    c_last_reg;

  // Decision, one copy per lane for the window shift
  reg                    go_reg;
  reg  [      LANES-1:0] go_lane_reg;
  reg  [            1:0] holdoff_reg;

  // Beat control
  reg                    ln_valid_reg;
  reg  [      CTX_W-1:0] ln_context_reg;
  reg  [            5:0] ln_index_reg;
  reg                    ln_last_reg;

  // Transmit weight of each beam unit's output, beside the lane weights
  reg  [TX_WEIGHT_W-1:0] c_tx_weight_reg;
  reg  [TX_WEIGHT_W-1:0] ln_tx_weight_reg;

  // Lane outputs
  wire [      LANES-1:0] r3_step;
  wire [      LANES-1:0] c_step;
  wire [INT_W*LANES-1:0] c_min;
  wire [    3*LANES-1:0] w_level;
  wire [    2*LANES-1:0] p_level;
  wire [      LANES-1:0] p_full_next;
  wire [      LANES-1:0] overrun;
  wire [TAG_W*LANES-1:0] overrun_tag;


  always @(posedge clk) begin
    if (!rst_n) begin
      landed_samples_reg <= 16'd0;
      landed_tag_reg     <= {TAG_W{1'b0}};
      acc_free_reg       <= {UNITS{1'b0}};
    end else begin
      // The tracker zeroes the count of a tag one cycle after its fire, and
      // this register covers that cycle.
      if (cap_valid && cap_start && (cap_tag == landed_tag)) begin
        landed_samples_reg <= 16'd0;
      end else begin
        landed_samples_reg <= landed_samples;
      end
      landed_tag_reg <= landed_tag;
      acc_free_reg   <= acc_free;
    end
  end

  // Slot fields
  wire [CTX_W-1:0] c_context = slot_context_reg[c_id_reg[SLOT_W-1:0]*CTX_W+:CTX_W];

  // The front stage's tag is kept in a register of its own, because the late
  // test of every lane starts from it and has no time for the slot select
  reg [TAG_W-1:0] c_tag_reg;
  wire [TAG_W-1:0] c_tag = c_tag_reg;

  wire [SLOT_W-1:0] p0_slot = p0_id_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] p1_slot = p1_id_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] w_slot = w_id_reg[SLOT_W-1:0];
  wire [LANES-1:0] p0_lanes = slot_lanes_reg[p0_slot*LANES+:LANES];
  wire [LANES-1:0] p1_lanes = slot_lanes_reg[p1_slot*LANES+:LANES];
  wire [LANES-1:0] w_lanes = slot_lanes_reg[w_slot*LANES+:LANES];
  wire [TAG_W-1:0] p0_tag = slot_context_reg[p0_slot*CTX_W+CTX_TAG+:TAG_W];
  wire [TAG_W-1:0] p1_tag = slot_context_reg[p1_slot*CTX_W+CTX_TAG+:TAG_W];
  wire [TAG_W-1:0] w_tag = slot_context_reg[w_slot*CTX_W+CTX_TAG+:TAG_W];
  wire [GROUP_W-1:0] p0_group = slot_context_reg[p0_slot*CTX_W+CTX_GROUP+:GROUP_W];
  wire [GROUP_W-1:0] p1_group = slot_context_reg[p1_slot*CTX_W+CTX_GROUP+:GROUP_W];
  wire [GROUP_W-1:0] w_group = slot_context_reg[w_slot*CTX_W+CTX_GROUP+:GROUP_W];
  wire [6:0] p0_count = slot_context_reg[p0_slot*CTX_W+CTX_COUNT+:7];
  wire [6:0] p1_count = slot_context_reg[p1_slot*CTX_W+CTX_COUNT+:7];

  // Dropped work on the input streams is taken and thrown away
  wire [TAG_W-1:0] fb_tag = fb_context[CTX_TAG+:TAG_W];
  wire [TAG_W-1:0] ab_tag = ab_context[CTX_TAG+:TAG_W];
  wire fb_discard = fb_valid && dropped_reg[fb_tag];
  wire ab_discard = ab_valid && dropped_reg[ab_tag];
  wire fc_discard = fc_valid && dropped_reg[fc_tag];
  wire ac_discard = ac_valid && dropped_reg[ac_tag];

  // Header intake: the header is taken once a prefetch window is free. A
  // generator may withdraw a header after a drop, so the scan restarts
  // whenever the pair it started on is no longer offered.
  wire hdr_offer = fb_valid && ab_valid && !dropped_reg[fb_tag] && !dropped_reg[ab_tag];
  wire hdr_take;
  wire hdr_done;
  wire swap_now;
  wire [CTX_W-1:0] hdr_context = fb_context;
  wire hdr_first_block = (hdr_context[CTX_TILE+:8] == 8'd0) &&
      (hdr_context[CTX_PASS+:2] == 2'd0) && (hdr_context[CTX_GROUP+:4] == 4'd0);
  wire [1:0] hdr_phase = ~hdr_context[CTX_GROUP+:2];
  wire [17*LANES-1:0] hdr_start;
  wire [LANES-1:0] hdr_lanes;

  dwd_window_header #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_header (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer      (hdr_offer),
      .take       (hdr_take),
      .done       (hdr_done),
      .phase      (hdr_phase),
      .first_delay(fb_first_delay),
      .active     (ab_active),
      .start      (hdr_start),
      .lanes      (hdr_lanes)
  );

  // Dropped blocks in the prefetch windows give their ids back when no live
  // block follows them. A dropped first window with a live second one leaves
  // its id unused, so a header waits while its slot would be that of an
  // active block still running. A retired block's slot is free, which matters
  // when a block is dropped as it starts and its id is given back.
  wire p0_dead = p0_live_reg && dropped_reg[p0_tag];
  wire p1_dead = p1_live_reg && dropped_reg[p1_tag];
  wire p_shift = swap_now || p0_dead;
  wire p1_gone = !p1_live_reg || p1_dead;
  wire give_back_p0 = p0_dead && p1_gone;
  wire give_back_p1 = !p0_dead && p1_dead;
  wire give_back = give_back_p0 || give_back_p1;
  wire [ID_W-1:0] give_back_id = give_back_p0 ? p0_id_reg : p1_id_reg;
  wire [SLOT_W-1:0] next_slot = next_id_reg[SLOT_W-1:0];
  wire slot_clash = w_live_reg && !w_retired_reg && (next_slot == w_slot);

  // A header can load the window that a block start frees in the same cycle.
  // Drops wait a cycle, so the ids they give back are settled first.
  wire p0_stays = p_shift ? !p1_gone : p0_live_reg;
  wire p1_stays = !p_shift && p1_live_reg;
  wire take_p0 = !p0_stays;

  assign hdr_take = hdr_done && hdr_offer && !p1_stays && !p0_dead && !p1_dead && !slot_clash;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_id_reg <= {ID_W{1'b0}};
    end else if (give_back) begin
      next_id_reg <= give_back_id;
    end else if (hdr_take) begin
      next_id_reg <= next_id_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (hdr_take) begin
      slot_context_reg[next_slot*CTX_W+:CTX_W] <= hdr_context;
      slot_active_reg[next_slot*PAIRS+:PAIRS]  <= ab_active;
      slot_lanes_reg[next_slot*LANES+:LANES]   <= hdr_lanes;
      slot_hold_reg[next_slot*16+:16]          <= fb_hold_sample;
    end
  end

  // First-block hold, sticky once met
  reg [SLOTS-1:0] hold_now;
  reg [TAG_W-1:0] hold_tag;

  always @(*) begin : hold_test
    integer t;

    for (t = 0; t < SLOTS; t = t + 1) begin
      hold_tag = slot_context_reg[t*CTX_W+CTX_TAG+:TAG_W];
      hold_now[t] = ended_reg[hold_tag] ||
          ((landed_tag_reg == hold_tag) && (landed_samples_reg >= slot_hold_reg[t*16+:16]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_hold_met_reg <= {SLOTS{1'b0}};
    end else begin
      slot_hold_met_reg <= slot_hold_met_reg | hold_now;
      if (hdr_take) slot_hold_met_reg[next_slot] <= !hdr_first_block;
    end
  end

  // Beats of a dropped block vanish from the front stages
  wire [TAG_W-1:0] r1_tag = slot_context_reg[r1_id_reg[SLOT_W-1:0]*CTX_W+CTX_TAG+:TAG_W];
  wire [TAG_W-1:0] r2_tag = slot_context_reg[r2_id_reg[SLOT_W-1:0]*CTX_W+CTX_TAG+:TAG_W];
  wire [TAG_W-1:0] r3_tag = slot_context_reg[r3_id_reg[SLOT_W-1:0]*CTX_W+CTX_TAG+:TAG_W];
  wire r1_live = r1_valid_reg && !dropped_reg[r1_tag];
  wire r2_live = r2_valid_reg && !dropped_reg[r2_tag];
  wire r3_live = r3_valid_reg && !dropped_reg[r3_tag];
  wire c_live = c_valid_reg && !dropped_reg[c_tag];

  // Front stages move when the stage ahead empties, and apod beats join at
  // the last one. Beats go to the block of their own tag at the prep stage.
  wire [TAG_W-1:0] prep_tag = slot_context_reg[prep_id_reg[SLOT_W-1:0]*CTX_W+CTX_TAG+:TAG_W];
  wire prep_open = prep_id_reg != next_id_reg;
  wire prep_dead = prep_open && dropped_reg[prep_tag];
  wire ac_pairs = ac_valid && !dropped_reg[ac_tag] && (ac_tag == r3_tag);
  wire c_take = go_reg || !c_live;
  wire r3_move = r3_live && ac_pairs && c_take;
  wire r3_take = !r3_live || r3_move;
  wire r2_move = r2_live && r3_take;
  wire r2_take = !r2_live || r2_move;
  wire r1_move = r1_live && r2_take;
  wire r1_take = !r1_live || r1_move;
  wire fc_move = fc_valid && r1_take && prep_open && !prep_dead && !dropped_reg[fc_tag] &&
      (fc_tag == prep_tag);
  wire c_first = (c_index_reg == 6'd0);

  // The prep stage skips a dropped block, and goes back to the released id
  // when it had reached a released block
  reg [ID_W-1:0] prep_id_next;
  reg prep_restart;

  always @(*) begin
    if (give_back && (prep_dead || !prep_open)) begin
      prep_id_next = give_back_id;
      prep_restart = 1'b1;
    end else if (prep_dead) begin
      prep_id_next = prep_id_reg + 1'b1;
      prep_restart = 1'b1;
    end else begin
      prep_id_next = prep_id_reg + {{(ID_W - 1) {1'b0}}, fc_move && fc_last};
      prep_restart = fc_move && fc_last;
    end
  end

  // The activity mask of the block at the front is kept in its own register,
  // because selecting it from the slots in front of the minimum tree misses
  // the clock
  reg [PAIRS-1:0] prep_active_reg;

  always @(posedge clk) begin
    if (hdr_take && (next_slot == prep_id_next[SLOT_W-1:0])) begin
      prep_active_reg <= ab_active;
    end else begin
      prep_active_reg <= slot_active_reg[prep_id_next[SLOT_W-1:0]*PAIRS+:PAIRS];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_id_reg    <= {ID_W{1'b0}};
      prep_index_reg <= 6'd0;
      r1_valid_reg   <= 1'b0;
      r2_valid_reg   <= 1'b0;
      r3_valid_reg   <= 1'b0;
      c_valid_reg    <= 1'b0;
    end else begin
      prep_id_reg <= prep_id_next;
      if (prep_restart) prep_index_reg <= 6'd0;
      else if (fc_move) prep_index_reg <= prep_index_reg + 6'd1;
      if (r1_take) r1_valid_reg <= fc_move;
      if (r2_take) r2_valid_reg <= r1_move;
      if (r3_take) r3_valid_reg <= r2_move;
      if (c_take) c_valid_reg <= r3_move;
    end
  end

  always @(posedge clk) begin
    if (fc_move) begin
      r1_id_reg    <= prep_id_reg;
      r1_index_reg <= prep_index_reg;
      r1_last_reg  <= fc_last;
    end
    if (r1_move) begin
      r2_id_reg    <= r1_id_reg;
      r2_index_reg <= r1_index_reg;
      r2_last_reg  <= r1_last_reg;
    end
    if (r2_move) begin
      r3_id_reg    <= r2_id_reg;
      r3_index_reg <= r2_index_reg;
      r3_last_reg  <= r2_last_reg;
    end
    if (r3_move) begin
      c_id_reg    <= r3_id_reg;
      c_index_reg <= r3_index_reg;
      c_last_reg  <= r3_last_reg;
    end
  end

  // Front stage tag, written as the slot context it mirrors
  wire [SLOT_W-1:0] c_slot_next = r3_move ? r3_id_reg[SLOT_W-1:0] : c_id_reg[SLOT_W-1:0];

  always @(posedge clk) begin
    if (hdr_take && (next_slot == c_slot_next)) begin
      c_tag_reg <= hdr_context[CTX_TAG+:TAG_W];
    end else begin
      c_tag_reg <= slot_context_reg[c_slot_next*CTX_W+CTX_TAG+:TAG_W];
    end
  end

  // Advance decision for the output that stands at the last front stage in
  // the next cycle
  wire             x_from_r3 = c_take;
  wire             x_valid = x_from_r3 ? (r3_live && ac_pairs) : c_live;
  wire [ ID_W-1:0] x_id = x_from_r3 ? r3_id_reg : c_id_reg;
  wire             x_first = x_from_r3 ? (r3_index_reg == 6'd0) : c_first;
  wire [LANES-1:0] x_step = x_from_r3 ? r3_step : c_step;
  wire [CTX_W-1:0] x_context = slot_context_reg[x_id[SLOT_W-1:0]*CTX_W+:CTX_W];
  wire [LANES-1:0] x_lanes = slot_lanes_reg[x_id[SLOT_W-1:0]*LANES+:LANES];
  wire             x_claims = x_first && x_context[CTX_FIRST_GROUP];
  assign swap_now = go_reg && c_first;

  reg [LANES-1:0] lane_ok;
  reg [      1:0] need;

  always @(*) begin : cover_test
    integer j;

    for (j = 0; j < LANES; j = j + 1) begin
      need = {1'b0, go_reg && !c_first && c_step[j]} + {1'b0, x_step[j]};
      if (swap_now) lane_ok[j] = x_step[j] ? p_level[j*2+1] : p_level[j*2];
      else lane_ok[j] = w_level[j*3+{30'd0, need}];
      lane_ok[j] = lane_ok[j] || !x_lanes[j];
    end
  end

  wire cover_ok = x_first ? (p0_complete_reg && p0_live_reg && (p0_id_reg == x_id)) : &lane_ok;
  wire acc_ok = !x_claims || ((holdoff_reg == 2'd0) &&
                              (&(acc_free_reg | ~x_context[CTX_BEAM_MASK+:UNITS])));
  wire hold_ok = !x_first || slot_hold_met_reg[x_id[SLOT_W-1:0]];
  wire go_next = x_valid && cover_ok && acc_ok && hold_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      go_reg      <= 1'b0;
      go_lane_reg <= {LANES{1'b0}};
      holdoff_reg <= 2'd0;
    end else begin
      go_reg      <= go_next;
      go_lane_reg <= {LANES{go_next}};
      if (go_next && x_claims) holdoff_reg <= ACC_HOLDOFF;
      else if (holdoff_reg != 2'd0) holdoff_reg <= holdoff_reg - 2'd1;
    end
  end

  // Outputs the active block has left from the front stage on, so at most as
  // many window steps. The output that goes in this cycle is taken off, so
  // the reach is exact a cycle later and the active window fetches no word
  // past it that the prefetch window left out.
  always @(posedge clk) begin
    w_reach_reg <= c_context[CTX_COUNT+:7] - {1'b0, c_index_reg} - {6'd0, go_reg};
  end

  // Window ownership: the first prefetch window becomes the active one at the
  // first output of its block, and the second one moves up. A dropped block
  // gives up its window at once.
  always @(posedge clk) begin
    if (!rst_n) begin
      p0_live_reg     <= 1'b0;
      p0_id_reg       <= {ID_W{1'b0}};
      p0_complete_reg <= 1'b0;
      p1_live_reg     <= 1'b0;
      p1_id_reg       <= {ID_W{1'b0}};
      w_live_reg      <= 1'b0;
      w_retired_reg   <= 1'b0;
      w_id_reg        <= {ID_W{1'b0}};
    end else begin
      p0_complete_reg <= p0_live_reg && !p_shift && (&(p_full_next | ~p0_lanes));
      if (p_shift) begin
        p0_live_reg <= !p1_gone;
        p0_id_reg   <= p1_id_reg;
        p1_live_reg <= 1'b0;
      end else if (p1_dead) begin
        p1_live_reg <= 1'b0;
      end
      if (swap_now) begin
        w_live_reg    <= 1'b1;
        w_id_reg      <= c_id_reg;
        w_retired_reg <= c_last_reg || dropped_reg[c_tag];
      end else if ((go_reg && c_last_reg) || dropped_reg[w_tag]) begin
        w_retired_reg <= 1'b1;
      end
      if (hdr_take && take_p0) begin
        p0_live_reg <= 1'b1;
        p0_id_reg   <= next_id_reg;
      end
      if (hdr_take && !take_p0) begin
        p1_live_reg <= 1'b1;
        p1_id_reg   <= next_id_reg;
      end
    end
  end

  // Beat control. The dropped mark of a tag is registered, so a beat that
  // goes in the cycle of its drop is stopped here too. The beam units clear
  // their stages only in that cycle and would take it afterwards.
  wire c_drop_now = drop_valid && (drop_tag == c_tag);

  always @(posedge clk) begin
    if (!rst_n) begin
      ln_valid_reg <= 1'b0;
    end else begin
      ln_valid_reg <= go_reg && !dropped_reg[c_tag] && !c_drop_now;
    end
  end

  always @(posedge clk) begin
    if (r3_move) begin
      c_tx_weight_reg <= ac_tx_weight;
    end
    if (go_reg) begin
      ln_context_reg   <= c_context;
      ln_index_reg     <= c_index_reg;
      ln_last_reg      <= c_last_reg;
      ln_tx_weight_reg <= c_tx_weight_reg;
    end
  end

  // Event state: a fire clears its tag, the capture end gives the last
  // sample, and an overwritten word or a drop discards the rest of the event
  reg [3:0] overrun_hit;
  reg [3:0] overrun_new;
  reg [TAG_W-1:0] flag_pick;

  always @(*) begin : overrun_collect
    integer j;
    integer t;

    overrun_hit = 4'd0;
    for (j = 0; j < LANES; j = j + 1) begin
      if (overrun[j]) overrun_hit[overrun_tag[j*TAG_W+:TAG_W]] = 1'b1;
    end
    overrun_new = overrun_hit & ~dropped_reg;
    flag_pick   = 2'd3;
    for (t = 3; t >= 0; t = t - 1) begin
      if (overrun_pending_reg[t]) flag_pick = t[1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_reg         <= 4'd0;
      ended_reg           <= 4'd0;
      end_samples_reg     <= {4 * 16{1'b0}};
      overrun_pending_reg <= 4'd0;
      flag_valid_reg      <= 1'b0;
      flag_tag_reg        <= {TAG_W{1'b0}};
    end else begin
      flag_valid_reg <= |overrun_pending_reg;
      if (|overrun_pending_reg) begin
        flag_tag_reg <= flag_pick;
      end
      overrun_pending_reg <= (overrun_pending_reg & ~(4'd1 << flag_pick)) | overrun_new;
      dropped_reg <= dropped_reg | overrun_new;
      if (drop_valid) dropped_reg[drop_tag] <= 1'b1;
      if (cap_end) begin
        ended_reg[cap_report_tag] <= 1'b1;
        end_samples_reg[cap_report_tag*16+:16] <= cap_end_samples;
      end
      if (cap_valid && cap_start) begin
        dropped_reg[cap_tag] <= 1'b0;
        ended_reg[cap_tag]   <= 1'b0;
      end
    end
  end

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire w_fetch = w_live_reg && !w_retired_reg && w_lanes[lane] && !dropped_reg[w_tag];
      wire p0_fetch = p0_live_reg && p0_lanes[lane] && !dropped_reg[p0_tag];
      wire p1_fetch = p1_live_reg && p1_lanes[lane] && !dropped_reg[p1_tag];

      dwd_window_prep #(
          .UNITS(UNITS)
      ) u_prep (
          .clk      (clk),
          .r1_load  (fc_move),
          .in_delay (fc_delay[lane*UNITS*DELAY_W+:UNITS*DELAY_W]),
          .in_active(prep_active_reg[lane*UNITS+:UNITS]),
          .r2_load  (r1_move),
          .r3_load  (r2_move),
          .r2_first (r2_index_reg == 6'd0),
          .c_load   (r3_move),
          .ac_weight(ac_weight[lane*UNITS*WEIGHT_W+:UNITS*WEIGHT_W]),
          .ac_zero  (ac_zero[lane*UNITS+:UNITS]),
          .ln_load  (go_lane_reg[lane]),
          .r3_step  (r3_step[lane]),
          .c_step   (c_step[lane]),
          .c_min    (c_min[lane*INT_W+:INT_W]),
          .ln_offset(ln_offset[lane*UNITS*5+:UNITS*5]),
          .ln_over  (ln_over[lane*UNITS+:UNITS]),
          .ln_phase (ln_phase[lane*UNITS*FRAC_W+:UNITS*FRAC_W]),
          .ln_weight(ln_weight[lane*UNITS*WEIGHT_W+:UNITS*WEIGHT_W]),
          .ln_zero  (ln_zero[lane*UNITS+:UNITS])
      );

      dwd_window_lane #(
          .LANES(LANES)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .go            (go_lane_reg[lane]),
          .first         (c_first),
          .step          (c_step[lane]),
          .c_min         (c_min[lane*INT_W+:INT_W]),
          .end_known     (ended_reg[c_tag]),
          .end_samples   (end_samples_reg[c_tag*16+:16]),
          .w_live        (w_live_reg && !w_retired_reg),
          .w_fetch       (w_fetch),
          .w_id          (w_id_reg),
          .w_tag         (w_tag),
          .w_group       (w_group),
          .w_reach       (w_reach_reg),
          .p_start       (hdr_start[lane*17+:17]),
          .p_shift       (p_shift),
          .p0_load       (hdr_take && take_p0),
          .p0_live       (p0_live_reg),
          .p0_fetch      (p0_fetch),
          .p0_id         (p0_id_reg),
          .p0_tag        (p0_tag),
          .p0_group      (p0_group),
          .p0_count      (p0_count),
          .p1_load       (hdr_take && !take_p0),
          .p1_live       (p1_live_reg),
          .p1_fetch      (p1_fetch),
          .p1_id         (p1_id_reg),
          .p1_tag        (p1_tag),
          .p1_group      (p1_group),
          .p1_count      (p1_count),
          .landed_samples(landed_samples_reg),
          .landed_tag    (landed_tag_reg),
          .ended         (ended_reg),
          .drop_valid    (drop_valid),
          .drop_tag      (drop_tag),
          .rq_valid      (rq_valid[lane]),
          .rq_ready      (rq_ready[lane]),
          .rq_tag        (rq_tag[lane*TAG_W+:TAG_W]),
          .rq_group      (rq_group[lane*GROUP_W+:GROUP_W]),
          .rq_word       (rq_word[lane*16+:16]),
          .rs_valid      (rs_valid[lane]),
          .rs_data       (rs_data[lane*WORD_W+:WORD_W]),
          .rs_status     (rs_status[lane*2+:2]),
          .window        (ln_window[lane*WINDOW_W+:WINDOW_W]),
          .late          (ln_late[lane*WINDOW+:WINDOW]),
          .w_level       (w_level[lane*3+:3]),
          .p_level       (p_level[lane*2+:2]),
          .p_full_next   (p_full_next[lane]),
          .overrun       (overrun[lane]),
          .overrun_tag   (overrun_tag[lane*TAG_W+:TAG_W])
      );
    end
  endgenerate

  assign fb_ready          = hdr_take || fb_discard;
  assign ab_ready          = hdr_take || ab_discard;
  assign fc_ready          = fc_move || fc_discard;
  assign ac_ready          = r3_move || ac_discard;
  assign ln_valid          = ln_valid_reg;
  assign ln_context        = ln_context_reg;
  assign ln_index          = ln_index_reg;
  assign ln_last           = ln_last_reg;
  assign ln_tx_weight      = ln_tx_weight_reg;
  assign flag_valid_window = flag_valid_reg;
  assign flag_tag_window   = flag_tag_reg;
  assign flag_bits_window  = {{(`DWD_ST_FLAGS_W - 1) {1'b0}}, 1'b1} << `DWD_ST_OVERRUN;

endmodule
