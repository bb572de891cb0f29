// Row and pair walks of the apodization planner. The row walk issues one
// (unit, anchor) item per cycle into the beam pipeline for every row of
// blocks, into the free one of two beam sets. The pair walk then takes each
// block of the row as four pairs per cycle, lane by lane, and opens a plan
// slot of the stepper for it with its own copy of the event fields.

`include "dwd_defs.vh"

module dwd_apod_walk #(
    parameter integer LANES  = 16,
    parameter integer UNITS  = 8,
    parameter integer SLOT_W = 3
) (
    input wire clk,
    input wire rst_n,

    // Event under planning
    input  wire        header,
    input  wire        walk,
    input  wire        pair_enable,
    input  wire [ 1:0] tag,
    input  wire        bank,
    input  wire [ 5:0] beams,
    input  wire [ 3:0] groups,
    input  wire [13:0] output_last,
    input  wire [15:0] output_start,
    input  wire [25:0] scale,
    input  wire        accept_enable,
    input  wire [14:0] accept_cos,
    input  wire [15:0] accept_sin,
    output wire        walk_done,
    output wire        sets_taken,

    // Drop
    input wire       drop_valid,
    input wire [1:0] drop_tag,
    input wire       drop_here,

    // Beam pipeline and beam sets
    output wire                            beam_rd_en,
    output wire [  `DWD_BEAM_W(UNITS)-1:0] beam_rd_beam,
    output wire                            feed_valid,
    output wire [`DWD_UNIT_W(UNITS) + 4:0] feed_item,
    output wire [                    16:0] feed_radius,
    output wire                            feed_present,
    input  wire [                     1:0] set_ready,
    output wire [                     1:0] sets_clear,
    output wire                            release_valid,
    output wire                            release_set,

    // Stepper plan slots
    input  wire              fill_ready,
    input  wire [SLOT_W-1:0] fill_slot,
    output wire              fill_open,
    output wire [      33:0] fill_context,

    // Pair side
    output wire                                            pair_active,
    output wire [                                     1:0] pair_tag,
    output wire                                            pair_busy,
    output wire [`DWD_GROUP_W(LANES)+`DWD_LANE_W(LANES):0] element_addr,
    output wire                                            pair_bank,
    output wire [                                    25:0] pair_scale,
    output wire                                            pair_accept_enable,
    output wire [                                    14:0] pair_accept_cos,
    output wire [                                    15:0] pair_accept_sin,
    input  wire                                            out_valid,

    // Pairs into the pair pipelines
    output wire                          issue_valid,
    output wire [                   1:0] issue_tag,
    output wire                          issue_last,
    output wire                          issue_set,
    output wire [            SLOT_W-1:0] issue_slot,
    output wire [`DWD_LANE_W(LANES)-1:0] issue_lane,
    output wire                          issue_part
);

  `include "dwd_build.vh"

  localparam integer BEAM_W_P = (UNITS == 8) ? 5 : 4;
  localparam integer ITEM_W = UNIT_W + 5;
  localparam integer WAYS = 4;
  localparam integer PARTS = UNITS / WAYS;
  localparam [31:0] UNIT_LAST = UNITS - 1;
  localparam [31:0] PART_LAST = PARTS - 1;
  localparam [31:0] LANE_LAST = LANES - 1;
  localparam integer ROW_W = 28;

  // Walk progress
  wire pair_set_release;
  wire pair_drop;
  wire [1:0] sets_dropped;
  wire [1:0] sets_released;
  reg pair_set_reg;
  reg next_set_reg;

  // Row walk
  reg [7:0] tile_reg;
  reg [1:0] pass_reg;
  reg walk_done_reg;

  wire [7:0] last_tile = output_last[13:6];
  wire [5:0] last_beam = beams - 6'd1;
  wire [1:0] last_pass = last_beam[UNIT_W+:2];
  wire [3:0] last_group = groups - 4'd1;
  wire [6:0] block_count = (tile_reg == last_tile) ? ({1'b0, output_last[5:0]} + 7'd1) : 7'd64;
  wire row_last = (tile_reg == last_tile) && (pass_reg == last_pass);
  wire [16:0] block_radius = {1'b0, output_start} + {3'd0, tile_reg, 6'd0};

  reg [7:0] beam_mask;
  integer mask_unit;
  always @* begin
    beam_mask = 8'd0;
    for (mask_unit = 0; mask_unit < UNITS; mask_unit = mask_unit + 1) begin
      beam_mask[mask_unit] = ({4'd0, pass_reg} << UNIT_W) + mask_unit[5:0] < beams;
    end
  end

  // Block context without the group fields, which the pair side fills in
  // per block of the row
  wire [ROW_W-1:0] row_context = {beam_mask, row_last, block_count, pass_reg, tile_reg, tag};

  // Beam sets in use by the walk
  reg [1:0] set_busy_reg;
  reg [ROW_W-1:0] set_context_reg[0:1];
  reg [3:0] set_last_group_reg[0:1];

  // Beam phase: one (unit, anchor) item per cycle into the beam pipeline
  reg beam_active_reg;
  reg beam_set_reg;
  reg [UNIT_W-1:0] beam_unit_reg;
  reg [1:0] beam_anchor_reg;
  reg [16:0] beam_radius_reg;
  reg [1:0] beam_pass_reg;
  reg feed_valid_reg;
  reg [ITEM_W-1:0] feed_item_reg;
  reg [16:0] feed_radius_reg;
  reg feed_present_reg;

  wire beam_start = walk && !walk_done_reg && !beam_active_reg && !set_busy_reg[beam_set_reg];
  wire beam_issue = beam_active_reg;
  wire beam_item_last = (beam_unit_reg == UNIT_LAST[UNIT_W-1:0]) && (beam_anchor_reg == 2'd2);
  wire [5:0] beam_number = ({4'd0, beam_pass_reg} << UNIT_W) + {{(6 - UNIT_W) {1'b0}}, beam_unit_reg};

  assign beam_rd_en   = beam_issue;
  assign beam_rd_beam = beam_number[BEAM_W_P-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      beam_active_reg <= 1'b0;
      beam_set_reg <= 1'b0;
      beam_unit_reg <= {UNIT_W{1'b0}};
      beam_anchor_reg <= 2'd0;
      walk_done_reg <= 1'b0;
      tile_reg <= 8'd0;
      pass_reg <= 2'd0;
      set_busy_reg <= 2'b00;
      feed_valid_reg <= 1'b0;
    end else begin
      feed_valid_reg <= beam_issue && !drop_here;
      if (header) begin
        walk_done_reg <= 1'b0;
        tile_reg <= 8'd0;
        pass_reg <= 2'd0;
      end
      if (beam_start) begin
        beam_active_reg <= 1'b1;
        beam_unit_reg <= {UNIT_W{1'b0}};
        beam_anchor_reg <= 2'd0;
        beam_radius_reg <= block_radius;
        beam_pass_reg <= pass_reg;
        set_busy_reg[beam_set_reg] <= 1'b1;
        set_context_reg[beam_set_reg] <= row_context;
        set_last_group_reg[beam_set_reg] <= last_group;
        if (row_last) begin
          walk_done_reg <= 1'b1;
        end else if (pass_reg != last_pass) begin
          pass_reg <= pass_reg + 2'd1;
        end else begin
          pass_reg <= 2'd0;
          tile_reg <= tile_reg + 8'd1;
        end
      end
      if (beam_issue) begin
        if (beam_anchor_reg == 2'd2) begin
          beam_anchor_reg <= 2'd0;
          beam_unit_reg   <= beam_unit_reg + 1'b1;
        end else begin
          beam_anchor_reg <= beam_anchor_reg + 2'd1;
        end
        if (beam_item_last) begin
          beam_active_reg <= 1'b0;
          beam_set_reg <= !beam_set_reg;
        end
      end
      if (sets_released != 2'b00) begin
        set_busy_reg[pair_set_reg] <= 1'b0;
      end

      // A drop frees the sets of the dropped event, and the next event's
      // first row goes to the set that the pair side reads next
      if (drop_here) begin
        beam_active_reg <= 1'b0;
        set_busy_reg <= set_busy_reg & ~sets_dropped & ~sets_released;
        beam_set_reg <= next_set_reg;
      end
    end
  end

  always @(posedge clk) begin
    feed_item_reg <= {tag, beam_set_reg, beam_unit_reg, beam_anchor_reg};
    feed_radius_reg <= beam_radius_reg + {10'd0, beam_anchor_reg, 5'd0};
    feed_present_reg <= (beam_number < beams);
  end

  // Pair phase: four pairs per cycle, lane j with units 4k to 4k+3
  reg pair_active_reg;
  reg [SLOT_W-1:0] pair_slot_reg;
  reg [1:0] pair_tag_reg;
  reg pair_bank_reg;
  reg [25:0] pair_scale_reg;
  reg pair_accept_enable_reg;
  reg [14:0] pair_accept_cos_reg;
  reg [15:0] pair_accept_sin_reg;
  reg [LANE_W-1:0] pair_lane_reg;
  reg pair_part_reg;
  reg [3:0] pair_group_reg;
  reg pair_row_end_reg;
  reg [3:0] next_group_reg;
  reg issue_valid_reg;
  reg [1:0] issue_tag_reg;
  reg issue_last_reg;
  reg issue_set_reg;
  reg [SLOT_W-1:0] issue_slot_reg;
  reg [LANE_W-1:0] issue_lane_reg;
  reg issue_part_reg;
  reg [5:0] pipeline_count_reg;

  wire pair_item_last = (pair_lane_reg == LANE_LAST[LANE_W-1:0]) && (pair_part_reg == PART_LAST[0]);
  assign pair_set_release = pair_active_reg && pair_item_last && pair_row_end_reg;
  wire pair_next_set = next_set_reg;

  // Every block of a row reads the row's beam set, which is released after
  // the pair walk of the row's last group. The next block starts in the cycle
  // after the last item of this one. The first block of an event waits until
  // the previous event's pairs are out of the pipelines, because it brings new
  // event fields to the pair side.
  wire [ROW_W-1:0] row_next_context = set_context_reg[pair_next_set];
  wire next_group_last = next_group_reg == set_last_group_reg[pair_next_set];
  wire next_group_first = next_group_reg == 4'd0;
  assign fill_context = {
    row_next_context[27:20],
    row_next_context[19] && next_group_last,
    next_group_last,
    next_group_first,
    row_next_context[18:12],
    next_group_reg,
    row_next_context[11:0]
  };
  wire next_first = (fill_context[9:2] == 8'd0) && (fill_context[11:10] == 2'd0) && next_group_first;
  // A slot opened in the cycle of a drop would miss the stepper's own drop
  // and never close, which stalls every later block, so none is opened then
  wire pair_start = (!pair_active_reg || pair_item_last) && set_ready[pair_next_set]
      && fill_ready && pair_enable
      && !(next_first && pair_busy) && !drop_here;
  assign fill_open = pair_start;

  // A drop of the block under walk stops it at once. The items already issued
  // are discarded by tag where they leave the pair pipelines.
  assign pair_drop = drop_valid && pair_active_reg && (drop_tag == pair_tag_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_active_reg <= 1'b0;
      pair_set_reg <= 1'b0;
      next_set_reg <= 1'b0;
      next_group_reg <= 4'd0;
      issue_valid_reg <= 1'b0;
      issue_last_reg <= 1'b0;
    end else begin
      issue_valid_reg <= pair_active_reg && !pair_drop;
      issue_last_reg  <= pair_active_reg && pair_item_last;
      if (pair_active_reg) begin
        if (pair_part_reg == PART_LAST[0]) begin
          pair_part_reg <= 1'b0;
          pair_lane_reg <= pair_lane_reg + 1'b1;
        end else begin
          pair_part_reg <= 1'b1;
        end
        if (pair_item_last) begin
          pair_active_reg <= 1'b0;
        end
      end
      if (pair_start) begin
        pair_active_reg <= 1'b1;
        pair_set_reg <= pair_next_set;
        pair_slot_reg <= fill_slot;
        pair_lane_reg <= {LANE_W{1'b0}};
        pair_part_reg <= 1'b0;
        pair_group_reg <= next_group_reg;
        pair_row_end_reg <= next_group_last;
        if (next_group_last) begin
          next_set_reg   <= !next_set_reg;
          next_group_reg <= 4'd0;
        end else begin
          next_group_reg <= next_group_reg + 4'd1;
        end
      end
      if (pair_drop) begin
        pair_active_reg <= 1'b0;
      end
      if (drop_here) begin
        next_group_reg <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    issue_tag_reg  <= pair_tag_reg;
    issue_set_reg  <= pair_set_reg;
    issue_slot_reg <= pair_slot_reg;
    issue_lane_reg <= pair_lane_reg;
    issue_part_reg <= pair_part_reg;
  end

  // Items in the pair pipelines
  always @(posedge clk) begin
    if (!rst_n) begin
      pipeline_count_reg <= 6'd0;
    end else begin
      pipeline_count_reg <= pipeline_count_reg + {5'd0, issue_valid_reg} - {5'd0, out_valid};
    end
  end

  // The next event may start once every block of this one has begun its pair walk
  wire [1:0] walk_set = (pair_active_reg && pair_row_end_reg) ? (2'b01 << pair_set_reg) : 2'b00;
  assign sets_taken = !beam_active_reg && ((set_busy_reg & ~walk_set) == 2'b00);
  assign pair_busy  = pair_active_reg || issue_valid_reg || (pipeline_count_reg != 6'd0);

  // Every busy set belongs to the current event, except the one whose pair
  // walk still runs for the previous event
  wire pair_keeps_set = pair_active_reg && (pair_tag_reg != tag);
  assign sets_dropped  = set_busy_reg & ~(pair_keeps_set ? (2'b01 << pair_set_reg) : 2'b00);
  assign sets_released = (pair_set_release || pair_drop) ? (2'b01 << pair_set_reg) : 2'b00;

  // Event fields of the pair side, taken with every block
  always @(posedge clk) begin
    if (!rst_n) begin
      pair_tag_reg <= 2'd0;
    end else if (pair_start) begin
      pair_tag_reg <= fill_context[1:0];
    end
  end

  always @(posedge clk) begin
    if (pair_start) begin
      pair_bank_reg <= bank;
      pair_scale_reg <= scale;
      pair_accept_enable_reg <= accept_enable;
      pair_accept_cos_reg <= accept_cos;
      pair_accept_sin_reg <= accept_sin;
    end
  end

  // Outputs
  assign walk_done          = walk_done_reg;
  assign feed_valid         = feed_valid_reg;
  assign feed_item          = feed_item_reg;
  assign feed_radius        = feed_radius_reg;
  assign feed_present       = feed_present_reg;
  assign sets_clear         = drop_here ? sets_dropped : 2'b00;
  assign release_valid      = pair_set_release || pair_drop;
  assign release_set        = pair_set_reg;
  assign pair_active        = pair_active_reg;
  assign pair_tag           = pair_tag_reg;
  assign element_addr       = {pair_bank_reg, pair_group_reg[GROUP_W-1:0], pair_lane_reg};
  assign pair_bank          = pair_bank_reg;
  assign pair_scale         = pair_scale_reg;
  assign pair_accept_enable = pair_accept_enable_reg;
  assign pair_accept_cos    = pair_accept_cos_reg;
  assign pair_accept_sin    = pair_accept_sin_reg;
  assign issue_valid        = issue_valid_reg;
  assign issue_tag          = issue_tag_reg;
  assign issue_last         = issue_last_reg;
  assign issue_set          = issue_set_reg;
  assign issue_slot         = issue_slot_reg;
  assign issue_lane         = issue_lane_reg;
  assign issue_part         = issue_part_reg;

endmodule
