// Near-span store of one beam unit. A few extension queues, each lent by the
// span scheduler to one pair of the unit, take the spans of a near pair that
// do not fit its own span queue, and hand them on in order as that queue
// drains, one refill per cycle. A span goes to the extension whenever the
// extension already holds spans of the pair or the pair's queue is full, so
// the pair's spans stay in order. Entries carry their tag and a sticky dead
// mark like the span queues.
module dwd_near_store #(
    parameter integer LANES  = 16,
    parameter integer SLOTS  = 4,
    parameter integer EXT    = 8,
    parameter integer DIFF_W = 274
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] dropped,

    // The unit's conversion result and the fill of its pairs' queues
    input  wire              result_valid,
    input  wire [       3:0] result_lane,
    input  wire [DIFF_W-1:0] result_diffs,
    input  wire [       6:0] result_end,
    input  wire [       1:0] result_tag,
    input  wire              result_dead,
    input  wire [ LANES-1:0] queue_full,
    output wire              result_local,

    // Extensions lent by the scheduler
    input  wire [  SLOTS-1:0] lent,
    input  wire [4*SLOTS-1:0] owner,
    output wire [  SLOTS-1:0] empty,

    // Refill of a pair's queue from its extension
    output wire              refill_valid,
    output wire [       3:0] refill_lane,
    output wire [DIFF_W-1:0] refill_diffs,
    output wire [       6:0] refill_end,
    output wire [       1:0] refill_tag,
    output wire              refill_dead,

    output reg [3:0] busy
);

  localparam integer ENTRY_W = DIFF_W + 7 + 2;
  localparam integer PTR_W = (EXT > 4) ? 3 : 2;
  localparam integer LANE_W = (LANES == 16) ? 4 : 3;

  reg [ENTRY_W-1:0] entry_reg[0:SLOTS-1][0:EXT-1];
  reg [EXT-1:0] dead_reg[0:SLOTS-1];
  reg [PTR_W-1:0] read_reg[0:SLOTS-1];
  reg [PTR_W-1:0] write_reg[0:SLOTS-1];
  reg [PTR_W:0] count_reg[0:SLOTS-1];

  // Extension of the result's pair, and whether the result goes there
  reg [SLOTS-1:0] slot_empty;
  reg [SLOTS-1:0] extension_room;
  reg [SLOTS-1:0] result_store;
  wire result_full = queue_full[result_lane[LANE_W-1:0]];
  integer s;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_empty[s] = (count_reg[s] == {(PTR_W + 1) {1'b0}});
      extension_room[s] = (count_reg[s] != EXT[PTR_W:0]);
      result_store[s] = result_valid && lent[s] && (owner[4*s+:4] == result_lane) &&
          (result_full || !slot_empty[s]);
    end
  end

  assign result_local = result_valid && (result_store == {SLOTS{1'b0}});
  assign empty = slot_empty;

  // One refill a cycle, the lowest extension whose pair's queue has room
  reg [SLOTS-1:0] refill_want;
  reg [SLOTS-1:0] refill_pick;
  reg found;

  always @* begin
    found = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      refill_want[s] = lent[s] && !slot_empty[s] && !queue_full[owner[4*s+:LANE_W]];
      refill_pick[s] = refill_want[s] && !found;
      if (refill_want[s]) begin
        found = 1'b1;
      end
    end
  end

  reg [ENTRY_W-1:0] refill_entry;
  reg refill_entry_dead;
  reg [3:0] refill_owner;

  always @* begin
    refill_entry = {ENTRY_W{1'b0}};
    refill_entry_dead = 1'b0;
    refill_owner = 4'd0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (refill_pick[s]) begin
        refill_entry = entry_reg[s][read_reg[s]];
        refill_entry_dead = dead_reg[s][read_reg[s]] || dropped[entry_reg[s][read_reg[s]][1:0]];
        refill_owner = owner[4*s+:4];
      end
    end
  end

  assign refill_valid = found;
  assign refill_lane = refill_owner;
  assign {refill_diffs, refill_end, refill_tag} = refill_entry;
  assign refill_dead = refill_entry_dead;

  // Extension queues
  integer x;

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!rst_n) begin
        read_reg[s]  <= {PTR_W{1'b0}};
        write_reg[s] <= {PTR_W{1'b0}};
        count_reg[s] <= {(PTR_W + 1) {1'b0}};
        dead_reg[s]  <= {EXT{1'b0}};
      end else begin
        for (x = 0; x < EXT; x = x + 1) begin
          dead_reg[s][x] <= dead_reg[s][x] || dropped[entry_reg[s][x][1:0]];
        end
        if (result_store[s]) begin
          dead_reg[s][write_reg[s]] <= result_dead;
          write_reg[s] <= write_reg[s] + 1'b1;
        end
        if (refill_pick[s]) begin
          read_reg[s] <= read_reg[s] + 1'b1;
        end
        count_reg[s] <= count_reg[s] + {{PTR_W{1'b0}}, result_store[s]} -
            {{PTR_W{1'b0}}, refill_pick[s]};
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (result_store[s]) begin
        entry_reg[s][write_reg[s]] <= {result_diffs, result_end, result_tag};
      end
    end
  end

  // Tags with live spans here
  integer t;

  always @* begin
    for (t = 0; t < 4; t = t + 1) begin
      busy[t] = 1'b0;
      for (s = 0; s < SLOTS; s = s + 1) begin
        for (x = 0; x < EXT; x = x + 1) begin
          if ({1'b0, x[PTR_W-1:0] - read_reg[s]} < count_reg[s] && !dead_reg[s][x] &&
              !dropped[entry_reg[s][x][1:0]] && (entry_reg[s][x][1:0] == t[1:0])) begin
            busy[t] = 1'b1;
          end
        end
      end
    end
  end

endmodule
