// Block planner of the focusing generator. It has two event contexts. The
// next event's context takes an event, loads its beams and elements, and runs
// the first-tile hold pass (the pair delays at both ends of tile 0 for every
// pass and group) in the pool cycles that the current event leaves idle. The
// current event's context walks the blocks tile, then pass, then group. For
// every block it loads the beams and elements it needs and issues anchor
// rounds to the square-root pool, as long as the anchor store has room. Every
// block first evaluates all pairs at 0, 32 and 64. Near pairs then get their
// dense anchors in further rounds, each unit at its own pair's position, with
// a new beam term wherever a unit's position changes. The anchor codes of a
// tile come from the evaluations at its first output: the hold pass for tile
// 0, and a block's round at 64 for the next tile. The next event becomes the
// current one as soon as the current event's last round is issued and its own
// hold pass is out.
`include "dwd_defs.vh"

module dwd_block_planner #(
    parameter integer LANES  = 16,
    parameter integer UNITS  = 8,
    parameter integer SLOT_W = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] dropped,

    // Event intake
    input  wire                evt_valid,
    output wire                evt_ready,
    input  wire [         1:0] evt_tag,
    output wire [         1:0] hdr_tag,
    input  wire [       `DWD_HDR_W-1:0] hdr_words,
    output reg                 beam_req,
    output reg  [         1:0] beam_tag,
    output reg  [         4:0] beam_index,
    input  wire [       159:0] beam_words,
    output reg                 elem_read,
    output reg                 elem_word,
    output reg  [         3:0] elem_group,
    output reg                 elem_bank,
    input  wire [20*LANES-1:0] elem_data,

    // Pool
    output wire        [        25:0] scale,
    output wire        [       191:0] event_constants,
    output wire                       results_enable,
    output wire                       issue_valid,
    output wire        [         1:0] issue_kind,
    output wire        [         1:0] issue_tag,
    output wire        [         3:0] issue_lane,
    output wire        [  SLOT_W-1:0] issue_slot,
    output wire                       issue_hold,
    output wire                       issue_last,
    output wire                       issue_decide,
    output wire        [17*UNITS-1:0] issue_m,
    output wire        [   UNITS-1:0] issue_present,
    output wire        [21*UNITS-1:0] issue_dx,
    output wire        [21*UNITS-1:0] issue_dz,
    output wire        [16*UNITS-1:0] issue_ds,
    output wire        [16*UNITS-1:0] issue_dc,
    output wire        [16*UNITS-1:0] issue_ks,
    output wire        [16*UNITS-1:0] issue_kc,
    output wire        [         1:0] issue_pass,
    output wire        [ 2*UNITS-1:0] issue_code,
    output wire        [        31:0] issue_start_x,
    output wire        [        31:0] issue_start_z,
    input  wire                       probe_valid,
    input  wire        [         1:0] probe_tag,
    input  wire                       probe_second,
    input  wire        [         1:0] probe_pass,
    input  wire        [52*UNITS-1:0] probe_values,
    input  wire                       hold_done,
    input  wire        [         1:0] hold_done_tag,
    input  wire signed [        20:0] hold_done_samples,
    input  wire        [         4:0] slot_release,
    input  wire                       near_valid,
    input  wire        [         1:0] near_tag,
    input  wire        [         3:0] near_lane,
    input  wire        [ 7*UNITS-1:0] near_codes,

    // Blocks to the steppers
    output wire                     blk_valid,
    input  wire                     blk_ready,
    output wire [             33:0] blk_context,
    output wire [              4:0] blk_last_round,
    output wire [7*LANES*UNITS-1:0] blk_codes,
    output wire [             63:0] hold_values,

    // Tags that either context holds
    output reg [3:0] context_tags
);

  `include "dwd_build.vh"
  `include "dwd_focus_anchors.vh"

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_BLOCK = 3'd1;
  localparam [2:0] S_BEAMS = 3'd2;
  localparam [2:0] S_ROUND = 3'd4;
  localparam [2:0] S_RESET_DRAIN = 3'd5;

  localparam [2:0] N_IDLE = 3'd0;
  localparam [2:0] N_SOURCE = 3'd1;
  localparam [2:0] N_BEAMS = 3'd2;
  localparam [2:0] N_ELEMS = 3'd3;
  localparam [2:0] N_ROUND = 3'd4;
  localparam [2:0] N_READY = 3'd5;
  localparam [2:0] N_PROBE = 3'd6;
  localparam [2:0] N_OFFSETS = 3'd7;

  localparam integer STORE_ROUNDS = 1 << SLOT_W;
  localparam integer DRAIN_CYCLES = 160;
  localparam [3:0] LAST_LANE = LANES[3:0] - 4'd1;
  localparam [3:0] BEAMS_DONE = UNITS[3:0] + 4'd2;
  localparam integer PAIRS_ALL = LANES * UNITS;
  localparam [4:0] NORMAL_LAST = 5'd2;
  localparam [6:0] TILE_INDEX = 7'd64;

  reg [2:0] state_reg;
  reg [2:0] next_state_reg;

  // Header fields
  wire [31:0] hdr_control = hdr_words[32*`DWD_HDR_CONTROL+:32];
  wire [31:0] hdr_output = hdr_words[32*`DWD_HDR_OUTPUT+:32];

  // Fields of the current event
  reg [1:0] tag_reg;
  reg [5:0] beams_reg;
  reg [4:0] groups_reg;
  reg bank_reg;
  reg [15:0] n0_reg;
  reg [13:0] count_m1_reg;

  // Fields of the next event
  reg [1:0] next_tag_reg;
  reg [5:0] next_beams_reg;
  reg [4:0] next_groups_reg;
  reg next_bank_reg;
  reg [15:0] next_n0_reg;
  reg [13:0] next_count_m1_reg;

  // Walk of the current event
  reg [7:0] tile_reg;
  reg [1:0] pass_reg;
  reg [3:0] group_reg;
  reg [4:0] round_reg;
  reg [4:0] step_reg;
  reg [3:0] lane_reg;
  reg [LANES-1:0] lanes_left_reg;
  reg [3:0] load_reg;
  reg beams_loaded_reg;
  reg [1:0] loaded_pass_reg;
  reg elems_loaded_reg;
  reg [3:0] loaded_group_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [SLOT_W:0] outstanding_reg;
  reg [7:0] wait_reg;
  reg abandon_reg;

  // Hold pass of the next event
  reg [1:0] next_pass_reg;
  reg [3:0] next_group_reg;
  reg next_round_reg;
  reg next_step_reg;
  reg [3:0] next_lane_reg;
  reg [3:0] next_load_reg;
  reg next_start_pending_reg;
  reg hold_wait_reg;
  reg [1:0] virtual_step_reg;
  reg next_probing_reg;
  reg [3:0] probe_gap_reg;
  wire next_virtual_source;
  wire virtual_fields_ready;
  wire [3:0] virtual_searched;

  wire [5:0] beams_m1 = beams_reg - 6'd1;
  wire [2:0] passes_m1 = (UNITS == 8) ? {1'b0, beams_m1[4:3]} : {1'b0, beams_m1[3:2]};
  wire [7:0] tiles_m1 = count_m1_reg[13:6];
  wire last_group = (group_reg == groups_reg[3:0] - 4'd1);
  wire last_pass = ({1'b0, pass_reg} == passes_m1);
  wire last_tile = (tile_reg == tiles_m1);

  wire next_last_group = (next_group_reg == next_groups_reg[3:0] - 4'd1);
  wire next_last_pass = ({4'd0, next_pass_reg} == ((next_beams_reg - 6'd1) >> UNIT_W));
  wire next_last_lane = (next_lane_reg == LAST_LANE);

  // Anchor codes of the block's pairs, from its row
  wire [7*PAIRS_ALL-1:0] codes_reg;
  wire [5*LANES-1:0] lane_last_reg;
  wire [4:0] block_last_reg;
  wire near_loaded_reg;

  // Rounds 0 to 2 evaluate every lane at 0, 32 and 64. Round r after them
  // evaluates the lanes with a near pair of r - 1 anchors or more, each at
  // its anchor of rank r - 2. The lanes of the next round are registered
  // while this one runs, and a round takes them as it starts.
  wire following_dense = (round_reg >= NORMAL_LAST);
  reg [LANES-1:0] following_lanes;
  reg [LANES-1:0] following_lanes_reg;
  reg [7*UNITS-1:0] following_codes_reg;
  reg [LANES-1:0] round_lanes_reg;
  integer k;

  function [LANE_W-1:0] first_lane;
    input [LANES-1:0] lanes;
    integer index;
    begin
      first_lane = {LANE_W{1'b0}};
      for (index = LANES - 1; index >= 0; index = index - 1) begin
        if (lanes[index]) begin
          first_lane = index[LANE_W-1:0];
        end
      end
    end
  endfunction

  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      following_lanes[k] = !following_dense || (lane_last_reg[5*k+:5] > round_reg);
    end
  end
  wire [LANES-1:0] lane_pick = (step_reg == 5'd0) ? round_lanes_reg : lanes_left_reg;
  wire [LANES-1:0] lane_rest = lane_pick & (lane_pick - 1'b1);
  wire [LANE_W-1:0] rest_first = first_lane(lane_rest);
  wire [LANE_W-1:0] following_first = first_lane(following_lanes);
  reg [3:0] lane_first;

  always @* begin
    lane_first = 4'd0;
    lane_first[LANE_W-1:0] = first_lane(lane_pick);
  end

  wire [6:0] count = last_tile ? ({1'b0, count_m1_reg[5:0]} + 7'd1) : 7'd64;

  // A normal block of 32 outputs or fewer, always a line's last tile, needs
  // no anchor at 64
  wire short_block = (block_last_reg == NORMAL_LAST) && (count <= 7'd32);
  wire [4:0] block_rounds_m1 = short_block ? 5'd1 : block_last_reg;
  wire [4:0] rounds_m1 = block_rounds_m1;

  reg [7:0] present;
  reg [UNITS-1:0] next_present;
  integer u;

  always @* begin
    present = 8'd0;
    next_present = {UNITS{1'b0}};
    for (u = 0; u < UNITS; u = u + 1) begin
      present[u] = ({4'd0, pass_reg} * UNITS[5:0] + u[5:0] < beams_reg);
      next_present[u] = ({4'd0, next_pass_reg} * UNITS[5:0] + u[5:0] < next_beams_reg);
    end
  end

  // Positions of the round, one cycle ahead. A unit whose pair takes no part
  // in a dense round keeps the position of its beam term, so it never asks
  // for a new one. The target lane moves on only with a pair evaluation, to
  // the lane after it in the round or to the first lane of the next round.
  // Both are looked up from registers and the pair picks one, so the issue
  // takes registered positions. The terms of the rounds are registered from
  // round_reg, which has held for at least a cycle whenever a pair issues,
  // except in the rounds closed after a drop, whose positions are unused.
  reg [7*UNITS-1:0] after_codes_reg;
  reg no_lane_after_reg;
  reg dense_reg;
  reg [4:0] rank_reg;
  reg following_dense_reg;
  reg [4:0] following_rank_reg;
  reg [6:0] following_normal_reg;
  reg [7*UNITS-1:0] positions_reg;
  reg [UNITS-1:0] position_moved_reg;
  reg [7*UNITS-1:0] beam_positions_reg;
  reg [6:0] within_position;
  reg [6:0] across_position;
  reg [7*UNITS-1:0] ahead_positions;
  reg [UNITS-1:0] ahead_moved;

  // Anchor of a rank, or the beam term's position past a pair's last anchor
  // and for a far pair
  function [6:0] rank_position;
    input [6:0] code;
    input [4:0] rank;
    input [6:0] beam_position;
    begin
      rank_position = beam_position;
      if (code <= TILE_INDEX && anchor_count(code) > rank) begin
        rank_position = anchor_position(code, rank);
      end
    end
  endfunction

  always @* begin
    for (u = 0; u < UNITS; u = u + 1) begin
      within_position = {round_reg[1:0], 5'd0};
      if (dense_reg) begin
        within_position =
            rank_position(after_codes_reg[7*u+:7], rank_reg, beam_positions_reg[7*u+:7]);
      end
      across_position = following_normal_reg;
      if (following_dense_reg) begin
        across_position = rank_position(following_codes_reg[7*u+:7], following_rank_reg,
                                        beam_positions_reg[7*u+:7]);
      end
      if (no_lane_after_reg) begin
        ahead_positions[7*u+:7] = across_position;
        ahead_moved[u] = following_dense_reg && (across_position != beam_positions_reg[7*u+:7]);
      end else begin
        ahead_positions[7*u+:7] = within_position;
        ahead_moved[u] = dense_reg && (within_position != beam_positions_reg[7*u+:7]);
      end
    end
  end

  wire [6:0] next_hold_end = (next_count_m1_reg > 14'd63) ? 7'd63 : {1'b0, next_count_m1_reg[5:0]};
  wire [16:0] next_hold_m = {1'b0, next_n0_reg} + (next_round_reg ? {10'd0, next_hold_end} : 17'd0);
  wire [16:0] block_m = {1'b0, n0_reg} + {3'd0, tile_reg, 6'd0};

  wire round_credit = (outstanding_reg != STORE_ROUNDS[SLOT_W:0]);
  wire round_issue = (state_reg == S_ROUND) && ((step_reg != 5'd0) || round_credit);
  wire round_open = (state_reg == S_ROUND) && (step_reg == 5'd0) && round_credit;

  // A beam term opens every round and comes again before a lane whose units
  // moved. Pairs issue otherwise. From the cycle after the drop is seen, each
  // remaining round of the block is closed by one pair evaluation marked
  // last. Its results are discarded, but the steppers count the round.
  wire beam_issue = round_issue && !abandon_reg &&
      ((step_reg == 5'd0) || (position_moved_reg != {UNITS{1'b0}}));
  wire pair_issue = round_issue && !beam_issue;
  wire lane_step_last = pair_issue && (abandon_reg || (lanes_left_reg == {LANES{1'b0}}));
  wire need_beams = !beams_loaded_reg || (loaded_pass_reg != pass_reg);
  wire need_elems = !elems_loaded_reg || (loaded_group_reg != group_reg);

  // The next event takes the pool and the table ports only in cycles that the
  // current event leaves free. A hold round that the current event cuts into
  // issues its beam term again before it goes on, because the pool keeps one
  // beam term per unit.
  // One hold pass is in the pool at a time, because the units share one hold
  // maximum. An event can be taken while the previous pass is still in the
  // pool, and its own pass starts once that hold is out.
  wire next_stop = dropped[next_tag_reg] && (next_state_reg != N_IDLE);
  wire next_open = !round_issue && !next_stop && !hold_wait_reg;
  wire next_source_issue = (next_state_reg == N_SOURCE) && next_open;
  wire next_round_issue = (next_state_reg == N_ROUND) && next_open;
  // Model 3 first probes every beam of every pass twice. Each pass then
  // evaluates its two offsets, once its zone tiles are found, before its
  // first hold round. Probes of two passes are spaced so that each search
  // ends before the next one's results come back.
  localparam [3:0] PROBE_GAP = 4'd11;
  wire next_virtual_issue = next_open &&
      (((next_state_reg == N_PROBE) && virtual_fields_ready && (probe_gap_reg == 4'd0)) ||
       ((next_state_reg == N_OFFSETS) && virtual_searched[next_pass_reg]));
  wire next_issue = next_source_issue || next_round_issue || next_virtual_issue;
  wire virtual_pair_done = next_virtual_issue && virtual_step_reg[0];
  wire next_beam_issue = next_round_issue && !next_step_reg;
  wire next_pair_issue = next_round_issue && next_step_reg;
  wire next_final = next_pair_issue && next_last_lane && next_round_reg && next_last_group &&
      next_last_pass;
  wire beam_port = (state_reg == S_BEAMS) && (load_reg < UNITS[3:0]);
  // The elements of a block's group are read while its row is read, so they
  // are in place for the first pair of its first round
  wire elem_port = (state_reg == S_BLOCK) && need_elems && (load_reg < 4'd2);
  wire next_beam_req = (next_state_reg == N_BEAMS) && (next_load_reg < UNITS[3:0]) && !beam_port;
  wire next_elem_req = (next_state_reg == N_ELEMS) && (next_load_reg < 4'd2) && !elem_port;
  wire next_load_tail = ((next_state_reg == N_BEAMS) && (next_load_reg >= UNITS[3:0])) ||
      ((next_state_reg == N_ELEMS) && (next_load_reg >= 4'd2));

  wire event_active = (state_reg != S_IDLE) && (state_reg != S_RESET_DRAIN);
  wire next_busy = (next_state_reg != N_IDLE);
  wire promote = (state_reg == S_IDLE) && (next_state_reg == N_READY) && !next_stop;
  wire intake = evt_valid && evt_ready;

  assign evt_ready = rst_n && (next_state_reg == N_IDLE) && (state_reg != S_RESET_DRAIN);

  always @* begin
    context_tags = 4'd0;
    if (event_active) begin
      context_tags[tag_reg] = 1'b1;
    end
    if (next_busy) begin
      context_tags[next_tag_reg] = 1'b1;
    end
  end
  assign hdr_tag = evt_tag;
  assign results_enable = (state_reg != S_RESET_DRAIN);

  // A dropped event is handed no further block. The block already handed to
  // the steppers still gets all its rounds, closed one per cycle, because the
  // steppers count rounds and would wait for the missing ones.
  wire stop = dropped[tag_reg] || abandon_reg;

  assign blk_valid = (state_reg == S_BLOCK) && !stop && near_loaded_reg &&
      (!need_elems || load_reg == 4'd2);
  assign blk_last_round = block_rounds_m1;
  assign blk_codes = codes_reg;
  assign blk_context = {
    present,
    last_tile && last_pass && last_group,
    last_group,
    (group_reg == 4'd0),
    count,
    group_reg,
    pass_reg,
    tile_reg,
    tag_reg
  };

  // Walk of the current event
  always @(posedge clk) begin
    if (!rst_n) begin
      // Start with the drain wait, which clears the pool pipelines that
      // have no reset
      state_reg        <= S_RESET_DRAIN;
      beams_loaded_reg <= 1'b0;
      elems_loaded_reg <= 1'b0;
      slot_reg         <= {SLOT_W{1'b0}};
      outstanding_reg  <= {(SLOT_W + 1) {1'b0}};
      wait_reg         <= 8'd0;
      abandon_reg      <= 1'b0;
    end else begin
      outstanding_reg <= outstanding_reg + {{SLOT_W{1'b0}}, round_open} -
          {{(SLOT_W - 4) {1'b0}}, slot_release};
      if (round_open) begin
        slot_reg <= slot_reg + 1'b1;
      end
      if (dropped[tag_reg] && event_active) begin
        abandon_reg <= 1'b1;
      end
      case (state_reg)
        S_IDLE: begin
          abandon_reg <= 1'b0;
          if (promote) begin
            tile_reg         <= 8'd0;
            pass_reg         <= 2'd0;
            group_reg        <= 4'd0;
            beams_loaded_reg <= 1'b0;
            elems_loaded_reg <= 1'b0;
            load_reg         <= 4'd0;
            state_reg        <= S_BLOCK;
          end
        end
        S_BLOCK: begin
          if (stop) begin
            state_reg <= S_IDLE;
          end else if (blk_valid && blk_ready) begin
            elems_loaded_reg <= 1'b1;
            loaded_group_reg <= group_reg;
            load_reg         <= 4'd0;
            round_reg        <= 5'd0;
            step_reg         <= 5'd0;
            state_reg        <= need_beams ? S_BEAMS : S_ROUND;
          end else if (elem_port) begin
            load_reg <= load_reg + 4'd1;
          end
        end
        S_BEAMS: begin
          if (load_reg == BEAMS_DONE) begin
            beams_loaded_reg <= 1'b1;
            loaded_pass_reg  <= pass_reg;
            load_reg         <= 4'd0;
            round_reg        <= 5'd0;
            step_reg         <= 5'd0;
            state_reg        <= S_ROUND;
          end else begin
            load_reg <= load_reg + 4'd1;
          end
        end
        S_ROUND: begin
          if (lane_step_last) begin
            if (round_reg != rounds_m1) begin
              step_reg  <= 5'd0;
              round_reg <= round_reg + 5'd1;
            end else begin
              // Next block
              step_reg  <= 5'd0;
              round_reg <= 5'd0;
              load_reg  <= 4'd0;
              if (!last_group) begin
                group_reg <= group_reg + 4'd1;
              end else begin
                group_reg <= 4'd0;
                if (!last_pass) begin
                  pass_reg <= pass_reg + 2'd1;
                end else begin
                  pass_reg <= 2'd0;
                  tile_reg <= tile_reg + 8'd1;
                end
              end
              state_reg <= ((last_group && last_pass && last_tile) || stop) ? S_IDLE : S_BLOCK;
            end
          end else if (step_reg == 5'd0 && round_issue) begin
            lane_reg          <= lane_first;
            lanes_left_reg    <= lane_rest;
            after_codes_reg   <= codes_reg[7*UNITS*rest_first+:7*UNITS];
            no_lane_after_reg <= (lane_rest == {LANES{1'b0}});
            step_reg          <= 5'd1;
          end else if (pair_issue) begin
            lane_reg          <= lane_first;
            lanes_left_reg    <= lane_rest;
            after_codes_reg   <= codes_reg[7*UNITS*rest_first+:7*UNITS];
            no_lane_after_reg <= (lane_rest == {LANES{1'b0}});
          end
        end
        S_RESET_DRAIN: begin
          wait_reg <= wait_reg + 8'd1;
          if (wait_reg == DRAIN_CYCLES[7:0]) begin
            state_reg <= S_IDLE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // Hold pass of the next event. A drop leaves at once, and its hold results
  // still in the pool are cleared by the next event's first evaluation.
  always @(posedge clk) begin
    if (!rst_n) begin
      next_state_reg         <= N_IDLE;
      next_start_pending_reg <= 1'b0;
      hold_wait_reg          <= 1'b0;
      next_probing_reg       <= 1'b0;
      probe_gap_reg          <= 4'd0;
    end else begin
      if (intake) begin
        probe_gap_reg <= 4'd0;
      end else if (virtual_pair_done && next_state_reg == N_PROBE) begin
        probe_gap_reg <= PROBE_GAP;
      end else if (probe_gap_reg != 4'd0) begin
        probe_gap_reg <= probe_gap_reg - 4'd1;
      end
      if (next_final) begin
        hold_wait_reg <= 1'b1;
      end else if (hold_done) begin
        hold_wait_reg <= 1'b0;
      end
      if (next_issue) begin
        next_start_pending_reg <= 1'b0;
      end
      if (next_beam_req || next_elem_req || next_load_tail) begin
        next_load_reg <= next_load_reg + 4'd1;
      end
      if (next_virtual_issue) begin
        virtual_step_reg <= virtual_step_reg + 2'd1;
      end
      case (next_state_reg)
        N_IDLE: begin
          if (intake) begin
            next_pass_reg <= 2'd0;
            next_group_reg <= 4'd0;
            next_round_reg <= 1'b0;
            next_step_reg <= 1'b0;
            next_lane_reg <= 4'd0;
            next_load_reg <= 4'd0;
            next_start_pending_reg <= 1'b1;
            next_probing_reg <= (hdr_control[`DWD_CTL_TX_MODEL] == `DWD_TX_VIRTUAL);
            next_state_reg <= (hdr_control[`DWD_CTL_TX_MODEL] == `DWD_TX_DIVERGING) ?
                N_SOURCE : N_BEAMS;
          end
        end
        N_SOURCE: begin
          if (next_source_issue) begin
            next_state_reg <= N_BEAMS;
          end
        end
        N_BEAMS: begin
          if (next_load_reg == BEAMS_DONE) begin
            next_load_reg    <= 4'd0;
            virtual_step_reg <= next_probing_reg ? 2'd0 : 2'd2;
            if (!next_virtual_source) begin
              next_state_reg <= N_ELEMS;
            end else begin
              next_state_reg <= next_probing_reg ? N_PROBE : N_OFFSETS;
            end
          end
        end
        N_PROBE: begin
          // Probes of the next pass, or back to pass 0 for the offsets. A
          // single pass keeps its beams.
          if (virtual_pair_done && !next_last_pass) begin
            next_pass_reg  <= next_pass_reg + 2'd1;
            next_state_reg <= N_BEAMS;
          end else if (virtual_pair_done) begin
            next_probing_reg <= 1'b0;
            next_pass_reg    <= 2'd0;
            next_state_reg   <= (next_pass_reg == 2'd0) ? N_OFFSETS : N_BEAMS;
          end
        end
        N_OFFSETS: begin
          if (virtual_pair_done) begin
            next_state_reg <= N_ELEMS;
          end
        end
        N_ELEMS: begin
          if (next_load_reg == 4'd3) begin
            next_load_reg  <= 4'd0;
            next_round_reg <= 1'b0;
            next_step_reg  <= 1'b0;
            next_lane_reg  <= 4'd0;
            next_state_reg <= N_ROUND;
          end
        end
        N_ROUND: begin
          if (round_issue) begin
            next_step_reg <= 1'b0;
          end else if (next_beam_issue) begin
            next_step_reg <= 1'b1;
          end else if (next_pair_issue && !next_last_lane) begin
            next_lane_reg <= next_lane_reg + 4'd1;
          end else if (next_pair_issue) begin
            next_step_reg  <= 1'b0;
            next_lane_reg  <= 4'd0;
            next_round_reg <= !next_round_reg;
            if (next_round_reg) begin
              // Next (pass, group) of the hold pass
              if (!next_last_group) begin
                next_group_reg <= next_group_reg + 4'd1;
                next_state_reg <= N_ELEMS;
              end else if (!next_last_pass) begin
                next_group_reg <= 4'd0;
                next_pass_reg  <= next_pass_reg + 2'd1;
                next_state_reg <= N_BEAMS;
              end else begin
                next_state_reg <= N_READY;
              end
            end
          end
        end
        N_READY: begin
          if (promote) begin
            next_state_reg <= N_IDLE;
          end
        end
        default: next_state_reg <= N_IDLE;
      endcase
      if (next_stop) begin
        next_state_reg <= N_IDLE;
      end
    end
  end

  // Fields of the next event at intake, handed to the current context when it
  // is promoted
  always @(posedge clk) begin
    if (intake) begin
      next_tag_reg      <= evt_tag;
      next_beams_reg    <= hdr_control[`DWD_CTL_BEAMS];
      next_groups_reg   <= hdr_control[`DWD_CTL_GROUPS];
      next_bank_reg     <= hdr_control[`DWD_CTL_BANK];
      next_n0_reg       <= hdr_output[`DWD_OUT_START];
      next_count_m1_reg <= hdr_output[`DWD_OUT_COUNT];
    end
    if (promote) begin
      tag_reg      <= next_tag_reg;
      beams_reg    <= next_beams_reg;
      groups_reg   <= next_groups_reg;
      bank_reg     <= next_bank_reg;
      n0_reg       <= next_n0_reg;
      count_m1_reg <= next_count_m1_reg;
    end
  end

  // Beam and element ports, the current event first. Data arrives one cycle
  // after each request.
  reg beam_next_reg;
  reg elem_next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beam_req  <= 1'b0;
      elem_read <= 1'b0;
    end else begin
      beam_req  <= beam_port || next_beam_req;
      elem_read <= elem_port || next_elem_req;
    end
    if (beam_port) begin
      beam_tag   <= tag_reg;
      beam_index <= ({3'd0, pass_reg} << UNIT_W) + {1'b0, load_reg};
    end else begin
      beam_tag   <= next_tag_reg;
      beam_index <= ({3'd0, next_pass_reg} << UNIT_W) + {1'b0, next_load_reg};
    end
    beam_next_reg <= !beam_port;
    if (elem_port) begin
      elem_word  <= load_reg[0];
      elem_group <= group_reg;
      elem_bank  <= bank_reg;
    end else begin
      elem_word  <= next_load_reg[0];
      elem_group <= next_group_reg;
      elem_bank  <= next_bank_reg;
    end
    elem_next_reg <= !elem_port;
  end

  // Pool issue, beam terms and element positions of both contexts
  dwd_planner_issue #(
      .LANES (LANES),
      .UNITS (UNITS),
      .SLOT_W(SLOT_W)
  ) u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .evt_tag               (evt_tag),
      .hdr_words             (hdr_words),
      .intake                (intake),
      .promote               (promote),
      .beam_req              (beam_req),
      .beam_next_reg         (beam_next_reg),
      .beam_index            (beam_index),
      .beam_words            (beam_words),
      .elem_read             (elem_read),
      .elem_next_reg         (elem_next_reg),
      .elem_word             (elem_word),
      .elem_data             (elem_data),
      .round_issue           (round_issue),
      .beam_issue            (beam_issue),
      .lane_step_last        (lane_step_last),
      .step_reg              (step_reg),
      .round_reg             (round_reg),
      .lane_reg              (lane_reg),
      .slot_reg              (slot_reg),
      .tag_reg               (tag_reg),
      .present               (present[UNITS-1:0]),
      .block_m               (block_m),
      .positions             (positions_reg),
      .next_issue            (next_issue),
      .next_source_issue     (next_source_issue),
      .next_beam_issue       (next_beam_issue),
      .next_pair_issue       (next_pair_issue),
      .next_last_lane        (next_last_lane),
      .next_final            (next_final),
      .next_start_pending_reg(next_start_pending_reg),
      .next_round_reg        (next_round_reg),
      .next_lane_reg         (next_lane_reg),
      .next_tag_reg          (next_tag_reg),
      .next_present          (next_present),
      .next_hold_m           (next_hold_m),
      .next_n0               (next_n0_reg),
      .next_pass_reg         (next_pass_reg),
      .pass_reg              (pass_reg),
      .tile_reg              (tile_reg),
      .next_virtual_issue    (next_virtual_issue),
      .virtual_step          (virtual_step_reg),
      .next_virtual_source   (next_virtual_source),
      .virtual_fields_ready  (virtual_fields_ready),
      .virtual_searched      (virtual_searched),
      .probe_valid           (probe_valid),
      .probe_tag             (probe_tag),
      .probe_second          (probe_second),
      .probe_pass            (probe_pass),
      .probe_values          (probe_values),
      .scale                 (scale),
      .event_constants       (event_constants),
      .issue_valid           (issue_valid),
      .issue_kind            (issue_kind),
      .issue_tag             (issue_tag),
      .issue_lane            (issue_lane),
      .issue_slot            (issue_slot),
      .issue_hold            (issue_hold),
      .issue_last            (issue_last),
      .issue_decide          (issue_decide),
      .issue_m               (issue_m),
      .issue_present         (issue_present),
      .issue_dx              (issue_dx),
      .issue_dz              (issue_dz),
      .issue_ds              (issue_ds),
      .issue_dc              (issue_dc),
      .issue_ks              (issue_ks),
      .issue_kc              (issue_kc),
      .issue_pass            (issue_pass),
      .issue_code            (issue_code),
      .issue_start_x         (issue_start_x),
      .issue_start_z         (issue_start_z),
      .hold_done             (hold_done),
      .hold_done_tag         (hold_done_tag),
      .hold_done_samples     (hold_done_samples),
      .hold_values           (hold_values)
  );

  // Lanes and positions of the round, and the position of the beam term each
  // pool unit holds for the current event. Every round starts with a beam
  // term, and outside the rounds the walk goes back to round 0 of a block.
  always @(posedge clk) begin
    if (!rst_n) begin
      following_lanes_reg  <= {LANES{1'b1}};
      following_codes_reg  <= {(7 * UNITS) {1'b0}};
      dense_reg            <= 1'b0;
      rank_reg             <= 5'd0;
      following_dense_reg  <= 1'b0;
      following_rank_reg   <= 5'd0;
      following_normal_reg <= 7'd0;
      round_lanes_reg      <= {LANES{1'b1}};
      positions_reg        <= {(7 * UNITS) {1'b0}};
      position_moved_reg   <= {UNITS{1'b0}};
    end else begin
      following_lanes_reg  <= following_lanes;
      following_codes_reg  <= codes_reg[7*UNITS*following_first+:7*UNITS];
      dense_reg            <= (round_reg > NORMAL_LAST);
      rank_reg             <= round_reg - 5'd2;
      following_dense_reg  <= following_dense;
      following_rank_reg   <= round_reg - 5'd1;
      following_normal_reg <= {round_reg[1:0] + 2'd1, 5'd0};
      if (state_reg != S_ROUND) begin
        round_lanes_reg    <= {LANES{1'b1}};
        positions_reg      <= {(7 * UNITS) {1'b0}};
        position_moved_reg <= {UNITS{1'b0}};
      end else if (pair_issue) begin
        positions_reg      <= ahead_positions;
        position_moved_reg <= ahead_moved;
        if (lane_step_last) begin
          round_lanes_reg <= following_lanes_reg;
        end
      end else if (beam_issue) begin
        position_moved_reg <= {UNITS{1'b0}};
      end
    end
    if (beam_issue) begin
      beam_positions_reg <= positions_reg;
    end
  end

  // Anchor rows of the blocks
  dwd_planner_rows #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .near_valid     (near_valid),
      .near_tag       (near_tag),
      .near_lane      (near_lane),
      .near_codes     (near_codes),
      .tag_reg        (tag_reg),
      .next_tag_reg   (next_tag_reg),
      .event_active   (event_active),
      .next_busy      (next_busy),
      .intake         (intake),
      .promote        (promote),
      .block_state    (state_reg == S_BLOCK),
      .blk_valid      (blk_valid),
      .blk_ready      (blk_ready),
      .codes_reg      (codes_reg),
      .lane_last_reg  (lane_last_reg),
      .block_last_reg (block_last_reg),
      .near_loaded_reg(near_loaded_reg)
  );

endmodule
