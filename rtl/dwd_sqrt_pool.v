// Square-root pool of the focusing generator. Unit u evaluates the anchors of
// beam unit u: per round first the beam's transmit term, then one lane per
// cycle. Pair results are combined with the beam term and kept in an anchor
// store of 32 rounds (even and odd rounds in separate RAMs), from which a
// converter per unit builds the forward differences of a span, each unit
// for a lane and pair of rounds of its own. Every evaluation carries its
// event tag, so rounds of two events can share the pipelines. The
// evaluations at the first output of a tile report the anchor code of every
// pair for that tile, and the hold pass reports its largest pair delay after
// its last evaluation.
// Results of a dropped tag are discarded as they leave the pipelines, and a
// count of evaluations in flight per tag keeps the tag from being handed to a
// new event before they are out.
module dwd_sqrt_pool #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8,
    parameter integer SLOT_W = 4,
    parameter integer CONV_INFO_W = 13
) (
    input wire         clk,
    input wire         rst_n,
    input wire [ 25:0] scale,
    input wire [191:0] event_constants,
    input wire         results_enable,
    input wire [  3:0] dropped,

    // Issue, every unit in the same cycle
    input wire                issue_valid,
    input wire [         1:0] issue_kind,
    input wire [         1:0] issue_tag,
    input wire [         3:0] issue_lane,
    input wire [  SLOT_W-1:0] issue_slot,
    input wire                issue_hold,
    input wire                issue_last,
    input wire                issue_decide,
    input wire [17*UNITS-1:0] issue_m,
    input wire [   UNITS-1:0] issue_present,
    input wire [21*UNITS-1:0] issue_dx,
    input wire [21*UNITS-1:0] issue_dz,
    input wire [16*UNITS-1:0] issue_ds,
    input wire [16*UNITS-1:0] issue_dc,
    input wire [16*UNITS-1:0] issue_ks,
    input wire [16*UNITS-1:0] issue_kc,
    input wire [         1:0] issue_pass,
    input wire [ 2*UNITS-1:0] issue_code,
    input wire [        31:0] issue_start_x,
    input wire [        31:0] issue_start_z,

    // Results
    output reg         [         3:0] in_flight,
    output reg                        round_done,
    output reg                        hold_done,
    output reg         [         1:0] hold_done_tag,
    output wire signed [        20:0] hold_done_samples,
    output reg                        near_valid,
    output reg         [         1:0] near_tag,
    output reg         [         3:0] near_lane,
    output reg         [ 7*UNITS-1:0] near_codes,
    output reg                        probe_valid,
    output reg         [         1:0] probe_tag,
    output reg                        probe_second,
    output reg         [         1:0] probe_pass,
    output reg         [52*UNITS-1:0] probe_values,

    // Span conversion, every unit on its own lane
    input  wire [            UNITS-1:0] conv_valid,
    input  wire [     SLOT_W*UNITS-1:0] conv_start_slot,
    input  wire [     SLOT_W*UNITS-1:0] conv_end_slot,
    input  wire [          4*UNITS-1:0] conv_lane,
    input  wire [          3*UNITS-1:0] conv_shift,
    input  wire [CONV_INFO_W*UNITS-1:0] conv_info,
    output wire [            UNITS-1:0] conv_out_valid,
    output wire [CONV_INFO_W*UNITS-1:0] conv_out_info,
    output wire [        274*UNITS-1:0] conv_out_diffs
);

  `include "dwd_build.vh"

  localparam [1:0] KIND_PAIR = 2'd0;
  localparam [1:0] KIND_PLANE = 2'd1;
  localparam [1:0] KIND_DIVERGE = 2'd2;
  localparam [1:0] KIND_SOURCE = 2'd3;
  localparam integer INFO_W = 2 + 2 + 2 + 4 + SLOT_W + 1 + 1 + 1 + 1;
  localparam integer STORE_DEPTH = (1 << (SLOT_W - 1)) * LANES;
  localparam integer STORE_ADDR_W = SLOT_W - 1 + LANE_W;
  localparam integer ANCHOR_W = 104;

  // Transmit model 3 codes of a unit, beside the kind
  localparam [1:0] CODE_NONE = 2'd0;
  localparam [1:0] CODE_NEAR = 2'd1;
  localparam [1:0] CODE_ZONE = 2'd2;
  localparam [1:0] CODE_FAR = 2'd3;
  localparam [1:0] CODE_PROBE = 2'd1;
  localparam [1:0] CODE_OFFSET_NEAR = 2'd2;
  localparam [1:0] CODE_OFFSET_FAR = 2'd3;
  localparam integer OFFSET_W = 36;

  localparam [6:0] FAR_CODE = 7'h7F;
  localparam [6:0] TILE_INDEX = 7'd64;

  wire unit0_take;
  wire unit0_keep;
  wire [3:0] unit0_lane;
  wire unit0_last;
  wire unit0_decide;
  wire [1:0] unit0_code;
  wire [1:0] unit0_pass;
  wire [52*UNITS-1:0] unit_proj;
  wire unit0_final;
  wire [7*UNITS-1:0] unit_code;
  wire unit0_hold;
  wire [1:0] unit0_kind;
  wire [1:0] unit0_tag;
  wire [48*UNITS-1:0] hold_max;
  wire [UNITS-1:0] hold_seen;

  genvar u;
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : g_unit
      wire out_valid;
      wire [1:0] out_kind;
      wire [INFO_W-1:0] out_info;
      wire [33:0] out_root;
      wire signed [51:0] out_proj;
      wire out_cross_near;
      wire signed [25:0] out_slope;
      wire [26:0] out_curve;
      wire signed [26:0] out_tx_slope;

      wire [INFO_W-1:0] issue_info = {
        issue_tag,
        issue_pass,
        issue_code[2*u+:2],
        issue_lane,
        issue_slot,
        issue_hold,
        issue_present[u],
        issue_last,
        issue_decide
      };

      dwd_focus_eval #(
          .INFO_W(INFO_W)
      ) u_eval (
          .clk           (clk),
          .scale         (scale),
          .in_valid      (issue_valid),
          .in_kind       (issue_kind),
          .in_info       (issue_info),
          .in_dx         (issue_dx[21*u+:21]),
          .in_dz         (issue_dz[21*u+:21]),
          .in_m          (issue_m[17*u+:17]),
          .in_ds         (issue_ds[16*u+:16]),
          .in_dc         (issue_dc[16*u+:16]),
          .in_ks         (issue_ks[16*u+:16]),
          .in_kc         (issue_kc[16*u+:16]),
          .in_start_x    (issue_start_x),
          .in_start_z    (issue_start_z),
          .out_valid     (out_valid),
          .out_kind      (out_kind),
          .out_info      (out_info),
          .out_root      (out_root),
          .out_proj      (out_proj),
          .out_cross_near(out_cross_near),
          .out_slope     (out_slope),
          .out_curve     (out_curve),
          .out_tx_slope  (out_tx_slope)
      );

      wire [1:0] out_tag = out_info[INFO_W-1-:2];
      wire take = out_valid && results_enable;
      wire keep = take && !dropped[out_tag];
      wire [3:0] out_lane = out_info[SLOT_W+7:SLOT_W+4];
      wire [SLOT_W-1:0] out_slot = out_info[SLOT_W+3:4];
      wire out_hold = out_info[3];
      wire out_present = out_info[2];
      wire out_last = out_info[1];
      wire out_decide = out_info[0];
      wire [1:0] out_code = out_info[SLOT_W+9:SLOT_W+8];
      wire [1:0] out_pass = out_info[SLOT_W+11:SLOT_W+10];

      // Beam terms, and the diverging constant of every tag, because the next
      // event's hold pass runs between the current event's rounds
      reg [33:0] source_reg[0:3];
      reg signed [47:0] beam_value_reg;
      reg signed [26:0] beam_slope_reg;
      reg signed [28:0] beam_curve_reg;

      wire signed [34:0] source_offset = $signed(
          {1'b0, out_root}
      ) - $signed(
          {1'b0, source_reg[out_tag]}
      );

      // Offsets of transmit model 3, e = R - |w| at the first output of the
      // zone and of the far branch, per tag and pass. The offset
      // evaluations take the transmit direction as k, so g is w.
      reg signed [OFFSET_W-1:0] near_offset_reg[0:15];
      reg signed [OFFSET_W-1:0] far_offset_reg[0:15];
      wire [51:0] proj_negated = ~out_proj + 52'd1;
      wire [51:0] proj_magnitude = out_proj[51] ? proj_negated : out_proj;
      wire [OFFSET_W-1:0] offset_value = {2'b00, out_root} - proj_magnitude[15+OFFSET_W-1:15];
      wire signed [OFFSET_W-1:0] near_offset = near_offset_reg[{out_tag, out_pass}];
      wire signed [OFFSET_W-1:0] far_offset = far_offset_reg[{out_tag, out_pass}];
      wire signed [OFFSET_W:0] near_value = $signed(
          {near_offset[OFFSET_W-1], near_offset}
      ) - $signed(
          {3'b000, out_root}
      );
      wire signed [OFFSET_W:0] far_value = $signed(
          {3'b000, out_root}
      ) - $signed(
          {far_offset[OFFSET_W-1], far_offset}
      );

      always @(posedge clk) begin
        if (keep && out_kind == KIND_SOURCE && out_code == CODE_NONE) begin
          source_reg[out_tag] <= out_root;
        end
        if (keep && out_kind == KIND_SOURCE && out_code == CODE_OFFSET_NEAR) begin
          near_offset_reg[{out_tag, out_pass}] <= offset_value;
        end
        if (keep && out_kind == KIND_SOURCE && out_code == CODE_OFFSET_FAR) begin
          far_offset_reg[{out_tag, out_pass}] <= offset_value;
        end
        if (keep && (out_kind == KIND_PLANE ||
                     (out_kind == KIND_DIVERGE && out_code == CODE_ZONE))) begin
          beam_value_reg <= out_proj[51:4];
          beam_slope_reg <= out_tx_slope;
          beam_curve_reg <= 29'sd0;
        end
        if (keep && out_kind == KIND_DIVERGE && out_code == CODE_NONE) begin
          beam_value_reg <= {{2{source_offset[34]}}, source_offset, 11'd0};
          beam_slope_reg <= {out_slope[25], out_slope};
          beam_curve_reg <= $signed({2'b00, out_curve});
        end
        // Near branch of model 3, falling toward the focus
        if (keep && out_kind == KIND_DIVERGE && out_code == CODE_NEAR) begin
          beam_value_reg <= {near_value, 11'd0};
          beam_slope_reg <= -{out_slope[25], out_slope};
          beam_curve_reg <= -$signed({2'b00, out_curve});
        end
        if (keep && out_kind == KIND_DIVERGE && out_code == CODE_FAR) begin
          beam_value_reg <= {far_value, 11'd0};
          beam_slope_reg <= {out_slope[25], out_slope};
          beam_curve_reg <= $signed({2'b00, out_curve});
        end
      end

      assign unit_proj[52*u+:52] = out_proj;

      // Pair anchors
      wire signed [47:0] event_constant = event_constants[48*out_tag+:48];
      wire signed [47:0] pair_value = $signed(
          {3'b000, out_root, 11'd0}
      ) + beam_value_reg + event_constant;
      wire signed [26:0] pair_slope = {out_slope[25], out_slope} + beam_slope_reg;
      wire signed [28:0] pair_curve = $signed({2'b00, out_curve}) + beam_curve_reg;
      wire pair = keep && out_kind == KIND_PAIR;

      reg write_reg;
      reg [STORE_ADDR_W-1:0] write_addr_reg;
      reg write_parity_reg;
      reg [ANCHOR_W-1:0] write_data_reg;
      reg signed [47:0] hold_max_reg;
      reg hold_seen_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_reg <= 1'b0;
        end else begin
          write_reg <= pair && !out_hold;
        end
        write_addr_reg   <= {out_slot[SLOT_W-1:1], out_lane[LANE_W-1:0]};
        write_parity_reg <= out_slot[0];
        write_data_reg   <= {pair_value, pair_slope, pair_curve};
      end

      // The event's first evaluation (a beam or source term) restarts the
      // maximum, in order with the results of the event before
      wire hold_start = keep && out_hold && out_slot[0] && out_kind != KIND_PAIR;

      always @(posedge clk) begin
        if (!rst_n || hold_start) begin
          hold_seen_reg <= 1'b0;
          hold_max_reg  <= 48'sd0;
        end else if (pair && out_hold && out_present) begin
          hold_seen_reg <= 1'b1;
          if (!hold_seen_reg || pair_value > hold_max_reg) begin
            hold_max_reg <= pair_value;
          end
        end
      end

      assign hold_max[48*u+:48] = hold_max_reg;
      assign hold_seen[u] = hold_seen_reg;

      // Anchor code of the pair for the tile that starts at this output.
      // Behind the closest approach the pair is near within 16 samples of its
      // element; ahead of it, when it passes within 16 samples no more than 96
      // outputs on, and the centre is where it gets there.
      wire [52:0] ahead_full = {1'b0, ~out_proj} + 53'd1;
      wire [21:0] ahead = ahead_full[51:30];
      wire behind = !out_proj[51];
      wire behind_near = out_root[33:20] == 14'd0;
      wire ahead_near = (ahead < 22'd96) && out_cross_near;
      wire [6:0] centre = behind ? 7'd0 : (ahead[6] ? TILE_INDEX : ahead[6:0]);
      assign unit_code[7*u+:7] = (out_present && (behind ? behind_near : ahead_near)) ?
          centre : FAR_CODE;

      if (u == 0) begin : g_first
        assign unit0_take = take;
        assign unit0_keep = keep;
        assign unit0_lane = out_lane;
        assign unit0_hold = out_hold;
        assign unit0_kind = out_kind;
        assign unit0_tag = out_tag;
        assign unit0_last = out_last;
        assign unit0_decide = out_decide;
        assign unit0_final = out_slot[1];
        assign unit0_code = out_code;
        assign unit0_pass = out_pass;
      end

      // Anchor store, even and odd rounds
      wire [ANCHOR_W-1:0] even_data;
      wire [ANCHOR_W-1:0] odd_data;
      // The two rounds of a span always differ in parity
      wire [SLOT_W-1:0] start_slot = conv_start_slot[SLOT_W*u+:SLOT_W];
      wire [SLOT_W-1:0] end_slot = conv_end_slot[SLOT_W*u+:SLOT_W];
      wire [LANE_W-1:0] conv_unit_lane = conv_lane[4*u+:LANE_W];
      wire [STORE_ADDR_W-1:0] conv_even_addr = start_slot[0] ?
          {end_slot[SLOT_W-1:1], conv_unit_lane} : {start_slot[SLOT_W-1:1], conv_unit_lane};
      wire [STORE_ADDR_W-1:0] conv_odd_addr = start_slot[0] ?
          {start_slot[SLOT_W-1:1], conv_unit_lane} : {end_slot[SLOT_W-1:1], conv_unit_lane};
      reg conv_valid_reg;
      reg [CONV_INFO_W-1:0] conv_info_reg;
      reg [2:0] conv_shift_reg;
      reg conv_parity_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          conv_valid_reg <= 1'b0;
        end else begin
          conv_valid_reg <= conv_valid[u];
        end
        conv_info_reg   <= conv_info[CONV_INFO_W*u+:CONV_INFO_W];
        conv_shift_reg  <= conv_shift[3*u+:3];
        conv_parity_reg <= start_slot[0];
      end

      dwd_ram_1r1w #(
          .WIDTH (ANCHOR_W),
          .DEPTH (STORE_DEPTH),
          .ADDR_W(STORE_ADDR_W)
      ) u_store_even (
          .clk    (clk),
          .rd_en  (conv_valid[u]),
          .rd_addr(conv_even_addr),
          .rd_data(even_data),
          .wr_en  (write_reg && !write_parity_reg),
          .wr_addr(write_addr_reg),
          .wr_data(write_data_reg)
      );

      dwd_ram_1r1w #(
          .WIDTH (ANCHOR_W),
          .DEPTH (STORE_DEPTH),
          .ADDR_W(STORE_ADDR_W)
      ) u_store_odd (
          .clk    (clk),
          .rd_en  (conv_valid[u]),
          .rd_addr(conv_odd_addr),
          .rd_data(odd_data),
          .wr_en  (write_reg && write_parity_reg),
          .wr_addr(write_addr_reg),
          .wr_data(write_data_reg)
      );

      dwd_focus_convert #(
          .INFO_W(CONV_INFO_W)
      ) u_convert (
          .clk      (clk),
          .in_valid (conv_valid_reg),
          .in_info  (conv_info_reg),
          .in_shift (conv_shift_reg),
          .in_start (conv_parity_reg ? odd_data : even_data),
          .in_end   (conv_parity_reg ? even_data : odd_data),
          .out_valid(conv_out_valid[u]),
          .out_info (conv_out_info[CONV_INFO_W*u+:CONV_INFO_W]),
          .out_diffs(conv_out_diffs[274*u+:274])
      );
    end
  endgenerate

  // Unit 0 speaks for the round, every unit runs in step. Rounds of a dropped
  // tag count too, because the steppers number rounds in their issue order.
  always @(posedge clk) begin
    if (!rst_n) begin
      round_done <= 1'b0;
    end else begin
      round_done <= unit0_take && unit0_kind == KIND_PAIR && !unit0_hold && unit0_last;
    end
  end

  // Anchor codes of the next tile, one lane of every unit per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      near_valid <= 1'b0;
    end else begin
      near_valid <= unit0_keep && unit0_kind == KIND_PAIR && unit0_decide;
    end
    near_tag   <= unit0_tag;
    near_lane  <= unit0_lane;
    near_codes <= unit_code;
  end

  // Probes of transmit model 3 go back to the planner: w at the line's first
  // output, then the slope of w per output on the second (lane 1)
  always @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
    end else begin
      probe_valid <= unit0_keep && unit0_kind == KIND_SOURCE && unit0_code == CODE_PROBE;
    end
    probe_tag    <= unit0_tag;
    probe_second <= unit0_lane[0];
    probe_pass   <= unit0_pass;
    probe_values <= unit_proj;
  end

  // End of a hold pass: its last evaluation carries a mark. The units are
  // then reduced to one maximum over a few cycles, which is well before the
  // first block's second round completes and its first header can go.
  reg [UNIT_W:0] reduce_reg;
  reg signed [47:0] reduce_max_reg;
  reg reduce_seen_reg;
  wire hold_end = unit0_take && unit0_hold && unit0_kind == KIND_PAIR && unit0_final;
  wire [UNIT_W-1:0] reduce_unit = reduce_reg[UNIT_W-1:0];
  wire signed [47:0] unit_max = hold_max[48*reduce_unit+:48];

  always @(posedge clk) begin
    if (!rst_n) begin
      reduce_reg <= {(UNIT_W + 1) {1'b0}};
      hold_done  <= 1'b0;
    end else begin
      hold_done <= 1'b0;
      if (hold_end) begin
        reduce_reg <= UNITS[UNIT_W:0];
        reduce_seen_reg <= 1'b0;
        hold_done_tag <= unit0_tag;
      end else if (reduce_reg != {(UNIT_W + 1) {1'b0}}) begin
        reduce_reg <= reduce_reg - 1'b1;
        if (hold_seen[reduce_unit] && (!reduce_seen_reg || unit_max > reduce_max_reg)) begin
          reduce_max_reg <= unit_max;
        end
        reduce_seen_reg <= reduce_seen_reg || hold_seen[reduce_unit];
        if (reduce_reg == {{UNIT_W{1'b0}}, 1'b1}) begin
          hold_done <= 1'b1;
        end
      end
    end
  end

  // Whole samples of the largest delay, 27 fraction bits dropped
  assign hold_done_samples = reduce_seen_reg ? reduce_max_reg[47:27] : 21'sd0;

  // Evaluations in flight per tag, from the issue register to the result
  // registers behind the pipelines and the hold reduction
  reg [7:0] flight_count_reg[0:3];
  reg tail_valid_reg;
  reg [1:0] tail_tag_reg;
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_reg <= 1'b0;
      for (t = 0; t < 4; t = t + 1) begin
        flight_count_reg[t] <= 8'd0;
      end
    end else begin
      tail_valid_reg <= unit0_take;
      for (t = 0; t < 4; t = t + 1) begin
        flight_count_reg[t] <= flight_count_reg[t] +
            {7'd0, issue_valid && issue_tag == t[1:0]} -
            {7'd0, unit0_take && unit0_tag == t[1:0]};
      end
    end
    tail_tag_reg <= unit0_tag;
  end

  always @* begin
    for (t = 0; t < 4; t = t + 1) begin
      in_flight[t] = (flight_count_reg[t] != 8'd0) || (issue_valid && issue_tag == t[1:0]) ||
          (tail_valid_reg && tail_tag_reg == t[1:0]) ||
          ((reduce_reg != {(UNIT_W + 1) {1'b0}}) && hold_done_tag == t[1:0]);
    end
  end

endmodule
