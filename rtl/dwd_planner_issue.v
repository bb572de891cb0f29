// Pool side of the block planner. It holds the transmit fields, event
// constants, beam terms and element positions of both event contexts, and
// registers each cycle's pool issue from whichever context issues. It also
// keeps the first-tile hold of every tag from the pool's hold results.
`include "dwd_defs.vh"

module dwd_planner_issue #(
    parameter integer LANES  = 16,
    parameter integer UNITS  = 8,
    parameter integer SLOT_W = 4
) (
    input wire clk,
    input wire rst_n,

    // Event intake
    input wire [  1:0] evt_tag,
    input wire [`DWD_HDR_W-1:0] hdr_words,
    input wire         intake,
    input wire         promote,

    // Beam and element reads
    input wire                beam_req,
    input wire                beam_next_reg,
    input wire [         4:0] beam_index,
    input wire [       159:0] beam_words,
    input wire                elem_read,
    input wire                elem_next_reg,
    input wire                elem_word,
    input wire [20*LANES-1:0] elem_data,

    // Current context
    input wire               round_issue,
    input wire               beam_issue,
    input wire               lane_step_last,
    input wire [        4:0] step_reg,
    input wire [        4:0] round_reg,
    input wire [        3:0] lane_reg,
    input wire [ SLOT_W-1:0] slot_reg,
    input wire [        1:0] tag_reg,
    input wire [  UNITS-1:0] present,
    input wire [       16:0] block_m,
    input wire [7*UNITS-1:0] positions,

    // Next context
    input wire             next_issue,
    input wire             next_source_issue,
    input wire             next_beam_issue,
    input wire             next_pair_issue,
    input wire             next_last_lane,
    input wire             next_final,
    input wire             next_start_pending_reg,
    input wire             next_round_reg,
    input wire [      3:0] next_lane_reg,
    input wire [      1:0] next_tag_reg,
    input wire [UNITS-1:0] next_present,
    input wire [     16:0] next_hold_m,
    input wire [     15:0] next_n0,
    input wire [      1:0] next_pass_reg,
    input wire [      1:0] pass_reg,
    input wire [      7:0] tile_reg,

    // Transmit model 3: probes and offsets of the next event
    input  wire                next_virtual_issue,
    input  wire [         1:0] virtual_step,
    output wire                next_virtual_source,
    output wire                virtual_fields_ready,
    output wire [         3:0] virtual_searched,
    input  wire                probe_valid,
    input  wire [         1:0] probe_tag,
    input  wire                probe_second,
    input  wire [         1:0] probe_pass,
    input  wire [52*UNITS-1:0] probe_values,

    // Pool
    output reg         [        25:0] scale,
    output wire        [       191:0] event_constants,
    output reg                        issue_valid,
    output reg         [         1:0] issue_kind,
    output reg         [         1:0] issue_tag,
    output reg         [         3:0] issue_lane,
    output reg         [  SLOT_W-1:0] issue_slot,
    output reg                        issue_hold,
    output reg                        issue_last,
    output reg                        issue_decide,
    output reg         [17*UNITS-1:0] issue_m,
    output reg         [   UNITS-1:0] issue_present,
    output reg         [21*UNITS-1:0] issue_dx,
    output reg         [21*UNITS-1:0] issue_dz,
    output reg         [16*UNITS-1:0] issue_ds,
    output reg         [16*UNITS-1:0] issue_dc,
    output reg         [16*UNITS-1:0] issue_ks,
    output reg         [16*UNITS-1:0] issue_kc,
    output reg         [         1:0] issue_pass,
    output reg         [ 2*UNITS-1:0] issue_code,
    output reg         [        31:0] issue_start_x,
    output reg         [        31:0] issue_start_z,
    input  wire                       hold_done,
    input  wire        [         1:0] hold_done_tag,
    input  wire signed [        20:0] hold_done_samples,
    output wire        [        63:0] hold_values
);

  `include "dwd_build.vh"

  localparam [1:0] KIND_PAIR = 2'd0;
  localparam [1:0] KIND_PLANE = 2'd1;
  localparam [1:0] KIND_DIVERGE = 2'd2;
  localparam [1:0] KIND_SOURCE = 2'd3;

  localparam [4:0] NORMAL_LAST = 5'd2;

  localparam [1:0] CODE_ZONE = 2'd2;
  localparam [1:0] CODE_PROBE = 2'd1;
  localparam [1:0] STEP_SLOPE = 2'd1;

  integer u;

  // Header fields
  wire [31:0] hdr_control = hdr_words[32*`DWD_HDR_CONTROL+:32];
  wire [31:0] hdr_capture = hdr_words[32*`DWD_HDR_CAPTURE+:32];
  wire [31:0] hdr_timing = hdr_words[32*`DWD_HDR_TIMING+:32];
  wire [31:0] hdr_scale = hdr_words[32*`DWD_HDR_SCALE+:32];
  wire [31:0] hdr_direction = hdr_words[32*`DWD_HDR_TX_DIRECTION+:32];
  wire [31:0] hdr_origin_x = hdr_words[32*`DWD_HDR_TX_ORIGIN_X+:32];
  wire [31:0] hdr_origin_z = hdr_words[32*`DWD_HDR_TX_ORIGIN_Z+:32];
  wire [31:0] hdr_source_x = hdr_words[32*`DWD_HDR_TX_SOURCE_X+:32];
  wire [31:0] hdr_source_z = hdr_words[32*`DWD_HDR_TX_SOURCE_Z+:32];
  wire [31:0] hdr_adjust = hdr_words[32*`DWD_HDR_DELAY_ADJUST+:32];

  wire signed [15:0] adjust = hdr_adjust[15:0];
  wire [47:0] adjust_term = {{9{adjust[15]}}, adjust, 23'd0};
  wire [47:0] offset_term = {5'd0, hdr_capture[`DWD_CAP_OFFSET], 27'd0};

  // Fields of the current event
  reg [1:0] model_reg;
  reg [25:0] scale_reg;
  reg signed [15:0] tx_sin_reg;
  reg signed [15:0] tx_cos_reg;
  reg signed [19:0] tx_x_reg;
  reg signed [19:0] tx_z_reg;
  reg signed [19:0] src_x_reg;
  reg signed [19:0] src_z_reg;

  // Fields of the next event
  reg [1:0] next_model_reg;
  reg [25:0] next_scale_reg;
  reg signed [15:0] next_tx_sin_reg;
  reg signed [15:0] next_tx_cos_reg;
  reg signed [19:0] next_tx_x_reg;
  reg signed [19:0] next_tx_z_reg;
  reg signed [19:0] next_src_x_reg;
  reg signed [19:0] next_src_z_reg;

  reg [15:0] hold_field_reg[0:3];
  reg signed [47:0] constant_reg[0:3];

  // Beams of the pass and elements of the group, for each context
  reg signed [19:0] origin_x_reg[0:UNITS-1];
  reg signed [19:0] origin_z_reg[0:UNITS-1];
  reg signed [15:0] dir_sin_reg[0:UNITS-1];
  reg signed [15:0] dir_cos_reg[0:UNITS-1];
  reg signed [19:0] element_x_reg[0:LANES-1];
  reg signed [19:0] element_z_reg[0:LANES-1];
  reg signed [19:0] next_origin_x_reg[0:UNITS-1];
  reg signed [19:0] next_origin_z_reg[0:UNITS-1];
  reg signed [15:0] next_dir_sin_reg[0:UNITS-1];
  reg signed [15:0] next_dir_cos_reg[0:UNITS-1];
  reg signed [19:0] next_element_x_reg[0:LANES-1];
  reg signed [19:0] next_element_z_reg[0:LANES-1];

  // Fields of the next event at intake, handed to the current context when it
  // is promoted
  always @(posedge clk) begin
    if (intake) begin
      next_model_reg  <= hdr_control[`DWD_CTL_TX_MODEL];
      next_scale_reg  <= hdr_scale[25:0];
      next_tx_sin_reg <= hdr_direction[15:0];
      next_tx_cos_reg <= hdr_direction[31:16];
      next_tx_x_reg   <= hdr_origin_x[19:0];
      next_tx_z_reg   <= hdr_origin_z[19:0];
      next_src_x_reg  <= hdr_source_x[19:0];
      next_src_z_reg  <= hdr_source_z[19:0];
    end
    if (promote) begin
      model_reg  <= next_model_reg;
      scale_reg  <= next_scale_reg;
      tx_sin_reg <= next_tx_sin_reg;
      tx_cos_reg <= next_tx_cos_reg;
      tx_x_reg   <= next_tx_x_reg;
      tx_z_reg   <= next_tx_z_reg;
      src_x_reg  <= next_src_x_reg;
      src_z_reg  <= next_src_z_reg;
    end
  end

  // Event constants by tag, because rounds of several events can be in the
  // pool
  // Model 3 adds the focal distance, known a few cycles after intake
  wire virtual_term_valid;
  wire [47:0] virtual_term;

  always @(posedge clk) begin
    if (intake) begin
      constant_reg[evt_tag]   <= adjust_term - offset_term;
      hold_field_reg[evt_tag] <= hdr_timing[`DWD_TIM_HOLD];
    end else if (virtual_term_valid) begin
      constant_reg[next_tag_reg] <= constant_reg[next_tag_reg] + virtual_term;
    end
  end

  // Transmit model 3 fields, tiles and branches
  wire virtual_source;
  wire signed [31:0] next_start_x;
  wire signed [31:0] next_start_z;
  wire signed [31:0] start_x;
  wire signed [31:0] start_z;
  wire [9*UNITS-1:0] next_near_tiles;
  wire [9*UNITS-1:0] next_far_tiles;
  wire [2*UNITS-1:0] next_branch;
  wire [2*UNITS-1:0] branch;

  dwd_planner_virtual #(
      .UNITS(UNITS)
  ) u_virtual (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake             (intake),
      .promote            (promote),
      .model              (hdr_control[`DWD_CTL_TX_MODEL]),
      .focus              (hdr_words[32*`DWD_HDR_FOCUS+:20]),
      .zone               (hdr_words[32*`DWD_HDR_ZONE+:20]),
      .scale              (hdr_scale[25:0]),
      .direction          (hdr_direction),
      .tiles_m1           (hdr_words[32*`DWD_HDR_OUTPUT+6+:8]),
      .probe_valid        (probe_valid),
      .probe_tag          (probe_tag),
      .probe_second       (probe_second),
      .probe_pass         (probe_pass),
      .probe_values       (probe_values),
      .next_tag           (next_tag_reg),
      .next_pass          (next_pass_reg),
      .tile               (tile_reg),
      .pass               (pass_reg),
      .next_virtual_source(next_virtual_source),
      .virtual_source     (virtual_source),
      .fields_ready       (virtual_fields_ready),
      .focus_term_valid   (virtual_term_valid),
      .focus_term         (virtual_term),
      .next_start_x       (next_start_x),
      .next_start_z       (next_start_z),
      .start_x            (start_x),
      .start_z            (start_z),
      .searched           (virtual_searched),
      .next_near_tiles    (next_near_tiles),
      .next_far_tiles     (next_far_tiles),
      .next_branch        (next_branch),
      .branch             (branch)
  );

  assign event_constants = {constant_reg[3], constant_reg[2], constant_reg[1], constant_reg[0]};

  // Beam and element terms of each context. Data arrives one cycle after
  // each request.
  reg beam_capture_reg;
  reg beam_capture_next_reg;
  reg [UNIT_W-1:0] beam_capture_unit_reg;
  reg elem_capture_reg;
  reg elem_capture_next_reg;
  reg elem_capture_word_reg;
  integer j;

  always @(posedge clk) begin
    beam_capture_reg      <= beam_req;
    beam_capture_next_reg <= beam_next_reg;
    beam_capture_unit_reg <= beam_index[UNIT_W-1:0];
    elem_capture_reg      <= elem_read;
    elem_capture_next_reg <= elem_next_reg;
    elem_capture_word_reg <= elem_word;
    if (beam_capture_reg && !beam_capture_next_reg) begin
      origin_x_reg[beam_capture_unit_reg] <= beam_words[19:0];
      origin_z_reg[beam_capture_unit_reg] <= beam_words[51:32];
      dir_sin_reg[beam_capture_unit_reg]  <= beam_words[79:64];
      dir_cos_reg[beam_capture_unit_reg]  <= beam_words[95:80];
    end
    if (beam_capture_reg && beam_capture_next_reg) begin
      next_origin_x_reg[beam_capture_unit_reg] <= beam_words[19:0];
      next_origin_z_reg[beam_capture_unit_reg] <= beam_words[51:32];
      next_dir_sin_reg[beam_capture_unit_reg]  <= beam_words[79:64];
      next_dir_cos_reg[beam_capture_unit_reg]  <= beam_words[95:80];
    end
    if (elem_capture_reg) begin
      for (j = 0; j < LANES; j = j + 1) begin
        case ({
          elem_capture_next_reg, elem_capture_word_reg
        })
          2'b00:   element_x_reg[j] <= elem_data[20*j+:20];
          2'b01:   element_z_reg[j] <= elem_data[20*j+:20];
          2'b10:   next_element_x_reg[j] <= elem_data[20*j+:20];
          default: next_element_z_reg[j] <= elem_data[20*j+:20];
        endcase
      end
    end
  end

  // Issue registers, from the context that issues
  wire [3:0] lane = next_issue ? next_lane_reg : lane_reg;
  wire diverging = next_issue ? (next_model_reg == `DWD_TX_DIVERGING) :
      (model_reg == `DWD_TX_DIVERGING);
  wire source_term = next_source_issue;
  wire beam_term = next_issue ? next_beam_issue : beam_issue;
  wire sel_virtual = next_issue ? next_virtual_source : virtual_source;
  wire [2*UNITS-1:0] sel_branch = next_issue ? next_branch : branch;
  wire signed [31:0] sel_start_x = next_issue ? next_start_x : start_x;
  wire signed [31:0] sel_start_z = next_issue ? next_start_z : start_z;
  wire probe_slope = next_virtual_issue && (virtual_step == STEP_SLOPE);
  wire signed [19:0] sel_tx_x = next_issue ? next_tx_x_reg : tx_x_reg;
  wire signed [19:0] sel_tx_z = next_issue ? next_tx_z_reg : tx_z_reg;
  wire signed [15:0] sel_tx_sin = next_issue ? next_tx_sin_reg : tx_sin_reg;
  wire signed [15:0] sel_tx_cos = next_issue ? next_tx_cos_reg : tx_cos_reg;
  wire signed [19:0] sel_src_x = next_issue ? next_src_x_reg : src_x_reg;
  wire signed [19:0] sel_src_z = next_issue ? next_src_z_reg : src_z_reg;
  wire signed [19:0] sel_element_x = next_issue ? next_element_x_reg[lane[LANE_W-1:0]] :
      element_x_reg[lane[LANE_W-1:0]];
  wire signed [19:0] sel_element_z = next_issue ? next_element_z_reg[lane[LANE_W-1:0]] :
      element_z_reg[lane[LANE_W-1:0]];
  reg signed [19:0] sel_origin_x[0:UNITS-1];
  reg signed [19:0] sel_origin_z[0:UNITS-1];
  reg signed [15:0] sel_dir_sin[0:UNITS-1];
  reg signed [15:0] sel_dir_cos[0:UNITS-1];

  always @* begin
    for (u = 0; u < UNITS; u = u + 1) begin
      sel_origin_x[u] = next_issue ? next_origin_x_reg[u] : origin_x_reg[u];
      sel_origin_z[u] = next_issue ? next_origin_z_reg[u] : origin_z_reg[u];
      sel_dir_sin[u]  = next_issue ? next_dir_sin_reg[u] : dir_sin_reg[u];
      sel_dir_cos[u]  = next_issue ? next_dir_cos_reg[u] : dir_cos_reg[u];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= round_issue || next_issue;
    end
    issue_lane <= next_virtual_issue ? {2'b00, virtual_step} : lane;
    issue_pass <= next_issue ? next_pass_reg : pass_reg;
    issue_last <= next_issue ? (next_pair_issue && next_last_lane) : lane_step_last;
    issue_tag  <= next_issue ? next_tag_reg : tag_reg;
    scale      <= next_issue ? next_scale_reg : scale_reg;

    // Hold evaluations mark the event's first one, which restarts the hold
    // maximum, and its last one, which ends the hold pass
    if (next_issue) begin
      issue_slot <= {{(SLOT_W - 2) {1'b0}}, next_final, next_start_pending_reg};
    end else if (step_reg == 5'd0) begin
      issue_slot <= slot_reg;
    end
    issue_hold <= next_issue;

    // The pairs at a tile's first output give the codes of that tile
    issue_decide <= next_issue ? !next_round_reg : (round_reg == NORMAL_LAST);
    issue_present <= next_issue ? next_present : present[UNITS-1:0];
    for (u = 0; u < UNITS; u = u + 1) begin
      if (source_term) begin
        issue_m[17*u+:17] <= 17'd0;
      end else if (next_virtual_issue) begin
        // The line's first output, one output for the slope, and the first
        // outputs of the zone and of the far branch
        case (virtual_step)
          2'd0: issue_m[17*u+:17] <= {1'b0, next_n0};
          2'd1: issue_m[17*u+:17] <= 17'd1;
          2'd2: issue_m[17*u+:17] <= {1'b0, next_n0} + {2'd0, next_near_tiles[9*u+:9], 6'd0};
          default: issue_m[17*u+:17] <= {1'b0, next_n0} + {2'd0, next_far_tiles[9*u+:9], 6'd0};
        endcase
      end else if (next_issue) begin
        issue_m[17*u+:17] <= next_hold_m;
      end else begin
        issue_m[17*u+:17] <= block_m + {10'd0, positions[7*u+:7]};
      end
    end
    if (source_term || next_virtual_issue) begin
      issue_kind <= KIND_SOURCE;
    end else if (beam_term) begin
      issue_kind <= (diverging || sel_virtual) ? KIND_DIVERGE : KIND_PLANE;
    end else begin
      issue_kind <= KIND_PAIR;
    end
    for (u = 0; u < UNITS; u = u + 1) begin
      if (next_virtual_issue) begin
        issue_code[2*u+:2] <= virtual_step[1] ? virtual_step : CODE_PROBE;
      end else if (beam_term) begin
        issue_code[2*u+:2] <= sel_branch[2*u+:2];
      end else begin
        issue_code[2*u+:2] <= 2'd0;
      end
    end

    // Model 3 starts its transmit evaluations from P - F
    if ((next_virtual_issue && !probe_slope) || (beam_term && sel_virtual)) begin
      issue_start_x <= sel_start_x;
      issue_start_z <= sel_start_z;
    end else begin
      issue_start_x <= 32'd0;
      issue_start_z <= 32'd0;
    end
    for (u = 0; u < UNITS; u = u + 1) begin
      if (next_virtual_issue) begin
        // Transmit direction as k, so that g is w
        issue_dx[21*u+:21] <= probe_slope ? 21'd0 :
            {sel_origin_x[u][19], sel_origin_x[u]} - {sel_tx_x[19], sel_tx_x};
        issue_dz[21*u+:21] <= probe_slope ? 21'd0 :
            {sel_origin_z[u][19], sel_origin_z[u]} - {sel_tx_z[19], sel_tx_z};
        issue_ds[16*u+:16] <= sel_dir_sin[u];
        issue_dc[16*u+:16] <= sel_dir_cos[u];
        issue_ks[16*u+:16] <= sel_tx_sin;
        issue_kc[16*u+:16] <= sel_tx_cos;
      end else if (source_term) begin
        issue_dx[21*u+:21] <= {sel_tx_x[19], sel_tx_x} - {sel_src_x[19], sel_src_x};
        issue_dz[21*u+:21] <= {sel_tx_z[19], sel_tx_z} - {sel_src_z[19], sel_src_z};
        issue_ds[16*u+:16] <= 16'd0;
        issue_dc[16*u+:16] <= 16'd0;
        issue_ks[16*u+:16] <= 16'd0;
        issue_kc[16*u+:16] <= 16'd0;
      end else begin
        issue_ds[16*u+:16] <= sel_dir_sin[u];
        issue_dc[16*u+:16] <= sel_dir_cos[u];
        if (beam_term) begin
          issue_dx[21*u+:21] <= {sel_origin_x[u][19], sel_origin_x[u]} -
              (diverging ? {sel_src_x[19], sel_src_x} : {sel_tx_x[19], sel_tx_x});
          issue_dz[21*u+:21] <= {sel_origin_z[u][19], sel_origin_z[u]} -
              (diverging ? {sel_src_z[19], sel_src_z} : {sel_tx_z[19], sel_tx_z});
          // Model 3 projects on the transmit axis inside the zone and
          // evaluates |P - F| on the other branches
          if (sel_virtual) begin
            issue_ks[16*u+:16] <= (sel_branch[2*u+:2] == CODE_ZONE) ? sel_tx_sin : sel_dir_sin[u];
            issue_kc[16*u+:16] <= (sel_branch[2*u+:2] == CODE_ZONE) ? sel_tx_cos : sel_dir_cos[u];
          end else begin
            issue_ks[16*u+:16] <= diverging ? sel_dir_sin[u] : sel_tx_sin;
            issue_kc[16*u+:16] <= diverging ? sel_dir_cos[u] : sel_tx_cos;
          end
        end else begin
          issue_dx[21*u+:21] <= {sel_origin_x[u][19], sel_origin_x[u]} -
              {sel_element_x[19], sel_element_x};
          issue_dz[21*u+:21] <= {sel_origin_z[u][19], sel_origin_z[u]} -
              {sel_element_z[19], sel_element_z};
          issue_ks[16*u+:16] <= sel_dir_sin[u];
          issue_kc[16*u+:16] <= sel_dir_cos[u];
        end
      end
    end
  end

  // First-tile hold of every tag from the largest pair delay of its hold pass
  reg [15:0] hold_value_reg[0:3];
  wire [20:0] need = (hold_done_samples[20] ? 21'd0 : hold_done_samples) + 21'd6;
  wire [15:0] field = hold_field_reg[hold_done_tag];
  wire [20:0] hold_wide = (need > {5'd0, field}) ? need : {5'd0, field};

  always @(posedge clk) begin
    if (hold_done) begin
      hold_value_reg[hold_done_tag] <= (hold_wide > 21'd65535) ? 16'hFFFF : hold_wide[15:0];
    end
  end

  assign hold_values = {hold_value_reg[3], hold_value_reg[2], hold_value_reg[1], hold_value_reg[0]};

endmodule
