// Packing stage of the channel ingest. Trimmed samples of a group are held
// until the fourth completes a 64-bit word, which is written to every lane's
// bank at once. Words left open by a missing beat or by the capture close wait
// in a two-entry queue per group and go out in the next free write cycle, so
// every group writes its words in sequence without gaps.

`include "dwd_defs.vh"

module dwd_ingest_pack #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // trimmed turn
    input wire                                 t4_turn,
    input wire [((LANES == 16) ? 4 : 3) - 1:0] t4_group,
    input wire [                          1:0] t4_position,
    input wire                                 t4_first,
    input wire [               `DWD_TAG_W-1:0] t4_tag,
    input wire [                          4:0] t4_groups,
    input wire [      `DWD_SAMPLE_W*LANES-1:0] t4_value,
    input wire                                 t4_sample_close,
    input wire [                          1:0] t4_close_phase,
    input wire [                          4:0] t4_expect,
    input wire                                 t4_close,
    input wire                                 t4_close_some,
    input wire [                          1:0] t4_close_last,

    // words to the channel memory
    output reg                                 wr_valid,
    output reg [((LANES == 16) ? 4 : 3) - 1:0] wr_group,
    output reg [                          8:0] wr_slot,
    output reg [               `DWD_TAG_W-1:0] wr_tag,
    output reg [                 64*LANES-1:0] wr_data,

    // queue state for the capture reports
    output reg                   pack_overflow,
    output reg [`DWD_EVENTS-1:0] owner_busy
);

  `include "dwd_build.vh"

  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer EVENTS = `DWD_EVENTS;
  localparam integer SAMPLE_W = `DWD_SAMPLE_W;

  // kinds of pending words
  localparam [1:0] KIND_HOLD = 2'd0;
  localparam [1:0] KIND_DEFER = 2'd1;
  localparam [1:0] KIND_ZERO = 2'd2;

  integer g;
  genvar lane;

  // packing: holding registers and pending words per group
  reg [SAMPLE_W*LANES-1:0] hold0_reg[0:GROUPS_MAX-1];
  reg [SAMPLE_W*LANES-1:0] hold1_reg[0:GROUPS_MAX-1];
  reg [SAMPLE_W*LANES-1:0] hold2_reg[0:GROUPS_MAX-1];
  reg [3*GROUPS_MAX-1:0] held_reg;
  reg [2*GROUPS_MAX-1:0] pending_reg;
  reg [2*GROUPS_MAX-1:0] kind0_reg;
  reg [2*GROUPS_MAX-1:0] kind1_reg;
  reg [2*GROUPS_MAX-1:0] owner0_reg;
  reg [2*GROUPS_MAX-1:0] owner1_reg;
  reg [9*GROUPS_MAX-1:0] slot_reg;

  reg [3*GROUPS_MAX-1:0] held_next;
  reg [2*GROUPS_MAX-1:0] pending_next;
  reg [2*GROUPS_MAX-1:0] kind0_next;
  reg [2*GROUPS_MAX-1:0] kind1_next;
  reg [2*GROUPS_MAX-1:0] owner0_next;
  reg [2*GROUPS_MAX-1:0] owner1_next;

  wire [1:0] turn_pending_count = pending_reg[2*t4_group+:2];
  wire turn_completes = t4_turn && (t4_position == 2'd3);
  wire turn_with_pending = t4_turn && (turn_pending_count != 2'd0);
  wire own_emit = turn_completes && (turn_pending_count == 2'd0);
  wire turn_emit = turn_with_pending || own_emit;

  reg drain_any;
  reg [GROUP_W-1:0] drain_group;

  always @* begin
    drain_any   = 1'b0;
    drain_group = {GROUP_W{1'b0}};
    for (g = GROUPS_MAX - 1; g >= 0; g = g - 1) begin
      if (pending_reg[2*g+:2] != 2'd0) begin
        drain_any   = 1'b1;
        drain_group = g[GROUP_W-1:0];
      end
    end
  end

  wire drain_emit = !turn_emit && drain_any;
  wire emit = turn_emit || drain_emit;
  wire [GROUP_W-1:0] emit_group = turn_emit ? t4_group : drain_group;
  wire head_emit = turn_with_pending || drain_emit;
  wire [1:0] head_kind = kind0_reg[2*emit_group+:2];
  wire [TAG_W-1:0] head_owner = owner0_reg[2*emit_group+:2];
  wire [2:0] emit_held = held_reg[3*emit_group+:3];

  // word assembly
  wire [SAMPLE_W*LANES-1:0] emit_hold0 = hold0_reg[emit_group];
  wire [SAMPLE_W*LANES-1:0] emit_hold1 = hold1_reg[emit_group];
  wire [SAMPLE_W*LANES-1:0] emit_hold2 = hold2_reg[emit_group];
  wire [64*LANES-1:0] emit_data;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_word
      wire [15:0] sample0 = emit_held[0] ? emit_hold0[16*lane+:16] : 16'd0;
      wire [15:0] sample1 = emit_held[1] ? emit_hold1[16*lane+:16] : 16'd0;
      wire [15:0] sample2 = emit_held[2] ? emit_hold2[16*lane+:16] : 16'd0;
      wire [15:0] sample3 = t4_value[16*lane+:16];
      assign emit_data[64*lane+:64] =
          own_emit ? {sample3, sample2, sample1, sample0} :
          (head_kind == KIND_HOLD) ? {16'd0, sample2, sample1, sample0} :
          (head_kind == KIND_DEFER) ? {emit_hold0[16*lane+:16], 48'd0} : 64'd0;
    end
  endgenerate

  // queue and holding state per group
  wire [2:0] turn_onehot = (t4_position == 2'd0) ? 3'b001 :
      ((t4_position == 2'd1) ? 3'b010 : 3'b100);
  reg turn_store;
  reg turn_defer;

  always @* begin : pack_next
    reg       pop;
    reg [1:0] count;
    reg [1:0] kind_a0;
    reg [1:0] kind_a1;
    reg [1:0] owner_a0;
    reg [1:0] owner_a1;
    reg       hold_busy;
    reg       missed;
    reg       open_word;
    reg       push;
    reg [1:0] push_kind;
    reg [1:0] push_owner;
    reg [1:0] distance;

    held_next     = held_reg;
    pending_next  = pending_reg;
    kind0_next    = kind0_reg;
    kind1_next    = kind1_reg;
    owner0_next   = owner0_reg;
    owner1_next   = owner1_reg;
    pack_overflow = 1'b0;
    turn_store    = 1'b0;
    turn_defer    = 1'b0;

    for (g = 0; g < GROUPS_MAX; g = g + 1) begin
      pop      = head_emit && (emit_group == g[GROUP_W-1:0]);
      count    = pending_reg[2*g+:2];
      kind_a0  = kind0_reg[2*g+:2];
      kind_a1  = kind1_reg[2*g+:2];
      owner_a0 = owner0_reg[2*g+:2];
      owner_a1 = owner1_reg[2*g+:2];
      if (pop) begin
        if (kind_a0 != KIND_ZERO) begin
          held_next[3*g+:3] = 3'b000;
        end
        kind_a0  = kind_a1;
        owner_a0 = owner_a1;
        count    = count - 2'd1;
      end
      if (own_emit && (t4_group == g[GROUP_W-1:0])) begin
        held_next[3*g+:3] = 3'b000;
      end
      hold_busy = ((count != 2'd0) && (kind_a0 != KIND_ZERO)) ||
          ((count == 2'd2) && (kind_a1 != KIND_ZERO));

      push = 1'b0;
      push_kind = KIND_ZERO;
      push_owner = t4_tag;

      // turn of this group
      if (t4_turn && (t4_group == g[GROUP_W-1:0])) begin
        if (t4_position != 2'd3) begin
          if (hold_busy) begin
            pack_overflow = 1'b1;
          end else begin
            turn_store = 1'b1;
            held_next[3*g+:3] = held_next[3*g+:3] | turn_onehot;
          end
        end else if (turn_with_pending) begin
          // The first word of a capture may finish while the last word of the
          // previous one still waits. It is kept in hold0 and written later.
          if (t4_first && !hold_busy && (count != 2'd2)) begin
            turn_defer = 1'b1;
            push       = 1'b1;
            push_kind  = KIND_DEFER;
          end else begin
            pack_overflow = 1'b1;
          end
        end
      end

      // words left open by a missing beat or by the capture close
      distance = t4_close_last - g[1:0];
      missed = t4_sample_close && (g >= t4_expect) && (g < t4_groups) && (g[1:0] == t4_close_phase);
      open_word = t4_close && t4_close_some && (g < t4_groups) && (distance != 2'd0);
      if (missed || open_word) begin
        push      = 1'b1;
        push_kind = hold_busy ? KIND_ZERO : KIND_HOLD;
      end

      if (push) begin
        if (count == 2'd0) begin
          kind_a0  = push_kind;
          owner_a0 = push_owner;
          count    = 2'd1;
        end else if (count == 2'd1) begin
          kind_a1  = push_kind;
          owner_a1 = push_owner;
          count    = 2'd2;
        end else begin
          pack_overflow = 1'b1;
        end
      end

      pending_next[2*g+:2] = count;
      kind0_next[2*g+:2]   = kind_a0;
      kind1_next[2*g+:2]   = kind_a1;
      owner0_next[2*g+:2]  = owner_a0;
      owner1_next[2*g+:2]  = owner_a1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg    <= {3 * GROUPS_MAX{1'b0}};
      pending_reg <= {2 * GROUPS_MAX{1'b0}};
      kind0_reg   <= {2 * GROUPS_MAX{1'b0}};
      kind1_reg   <= {2 * GROUPS_MAX{1'b0}};
      owner0_reg  <= {2 * GROUPS_MAX{1'b0}};
      owner1_reg  <= {2 * GROUPS_MAX{1'b0}};
      slot_reg    <= {9 * GROUPS_MAX{1'b0}};
    end else begin
      held_reg    <= held_next;
      pending_reg <= pending_next;
      kind0_reg   <= kind0_next;
      kind1_reg   <= kind1_next;
      owner0_reg  <= owner0_next;
      owner1_reg  <= owner1_next;
      if (emit) begin
        slot_reg[9*emit_group+:9] <= slot_reg[9*emit_group+:9] + 9'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (turn_store) begin
      case (t4_position)
        2'd0: hold0_reg[t4_group] <= t4_value;
        2'd1: hold1_reg[t4_group] <= t4_value;
        default: hold2_reg[t4_group] <= t4_value;
      endcase
    end
    if (turn_defer) begin
      hold0_reg[t4_group] <= t4_value;
    end
  end

  // write port
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_group <= {GROUP_W{1'b0}};
      wr_slot  <= 9'd0;
      wr_tag   <= {TAG_W{1'b0}};
      wr_data  <= {64 * LANES{1'b0}};
    end else begin
      wr_valid <= emit;
      if (emit) begin
        wr_group <= emit_group;
        wr_slot  <= slot_reg[9*emit_group+:9];
        wr_tag   <= own_emit ? t4_tag : head_owner;
        wr_data  <= emit_data;
      end
    end
  end

  // events with a word still pending
  always @* begin
    owner_busy = {EVENTS{1'b0}};
    for (g = 0; g < GROUPS_MAX; g = g + 1) begin
      if (pending_reg[2*g+:2] != 2'd0) begin
        owner_busy[owner0_reg[2*g+:2]] = 1'b1;
      end
      if (pending_reg[2*g+:2] == 2'd2) begin
        owner_busy[owner1_reg[2*g+:2]] = 1'b1;
      end
    end
  end

endmodule
