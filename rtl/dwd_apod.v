// Apodization generator. For each row of blocks of an event (one tile and
// pass, every group) a planner works out the beam terms at the three anchors,
// one beam and anchor per cycle, and then for each block of the row four
// (element, beam) pairs per cycle. The pairs' starting state goes into a plan
// slot of the stepper, which steps the weights once per output. Beam terms are
// double-buffered so that the next row's beams are computed while the current
// row's pairs stream, also across events: the pair side keeps its own copy of
// the event fields, so the next event's beam walk can start during the last
// pair walk of the current one. In transmit model 3 every beam also gets a
// transmit weight at the three anchors, stepped per output like the pair
// weights, and a beam without one leaves the block.

`include "dwd_defs.vh"

module dwd_apod #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Events
    input  wire                                 evt_valid,
    input  wire [                          1:0] evt_tag,
    input  wire                                 evt_ready_focus,
    output wire                                 evt_ready_apod,
    output wire [                          1:0] hdr_tag,
    input  wire [                        `DWD_HDR_W-1:0] hdr_data,
    output wire                                 beam_rd_en,
    output wire [                          1:0] beam_rd_tag,
    output wire [   ((UNITS == 8) ? 5 : 4)-1:0] beam_rd_beam,
    input  wire [                        159:0] beam_rd_data,
    // Table bus
    input  wire                                 tbl_valid,
    input  wire [                          2:0] tbl_table,
    input  wire                                 tbl_bank,
    input  wire [        `DWD_TABLE_ADDR_W-1:0] tbl_addr,
    input  wire                                 tbl_write,
    input  wire [                         31:0] tbl_wdata,
    output wire                                 tbl_ready_apod,
    output wire [                         31:0] tbl_rdata_apod,
    // Drop
    input  wire                                 drop_valid,
    input  wire [                          1:0] drop_tag,
    // Block headers and weights
    output wire                                 ab_valid,
    input  wire                                 ab_ready,
    output wire [                         33:0] ab_context,
    output wire [              LANES*UNITS-1:0] ab_active,
    output wire                                 ac_valid,
    input  wire                                 ac_ready,
    output wire [LANES*UNITS*`DWD_WEIGHT_W-1:0] ac_weight,
    output wire [              LANES*UNITS-1:0] ac_zero,
    output wire                                 ac_last,
    output wire [                          1:0] ac_tag,
    output wire [      UNITS*`DWD_WEIGHT_W-1:0] ac_tx_weight
);

  `include "dwd_build.vh"

  localparam integer ELEMENT_ADDR_W = CHANNEL_W + 1;
  localparam integer ITEM_W = UNIT_W + 5;
  localparam integer WAYS = 4;
  // Items issued up to a drop leave the beam pipeline within 19 cycles and the
  // pair pipelines within 13, so their tag is discarded for this long
  localparam [4:0] DISCARD_CYCLES = 5'd24;
  localparam [4:0] ROOT_BITS = 5'd16;
  localparam [4:0] ROOT_WALK_BIT = 5'd15;
  localparam integer INDEX_W_P = 8;
  localparam integer SLOT_W = 3;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer TAG_W_P = INDEX_W_P + SLOT_W + 3;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_HEADER = 3'd1;
  localparam [2:0] STATE_ROOT = 3'd2;
  localparam [2:0] STATE_WALK = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;

  // Event parameters
  reg [2:0] state_reg;
  reg [1:0] tag_reg;
  reg bank_reg;
  reg [5:0] beams_reg;
  reg [4:0] groups_reg;
  reg [13:0] last_output_reg;
  reg [15:0] start_reg;
  reg [25:0] scale_reg;
  reg [15:0] slope_reg;
  reg accept_enable_reg;
  reg [14:0] accept_cos_reg;
  reg [15:0] accept_sin_reg;
  reg [30:0] root_input_reg;
  reg [4:0] root_bit_reg;
  reg [29:0] min_half16_reg;
  reg tx_virtual_reg;
  reg [15:0] tx_sin_reg;
  reg [15:0] tx_cos_reg;
  reg [19:0] tx_origin_x_reg;
  reg [19:0] tx_origin_z_reg;
  reg [19:0] tx_focus_reg;
  reg [15:0] tx_slope_reg;
  reg [5:0] tx_lines_reg;
  reg [19:0] tx_focal_width_reg;
  reg [19:0] tx_line_spacing_reg;
  reg [19:0] tx_growth_reg;

  wire [31:0] hdr_control = hdr_data[`DWD_HDR_CONTROL*32+:32];
  wire [31:0] hdr_output = hdr_data[`DWD_HDR_OUTPUT*32+:32];
  wire [31:0] hdr_scale = hdr_data[`DWD_HDR_SCALE*32+:32];
  wire [31:0] hdr_aperture = hdr_data[`DWD_HDR_APERTURE*32+:32];
  wire [31:0] hdr_aperture_min = hdr_data[`DWD_HDR_APERTURE_MIN*32+:32];
  wire [15:0] cos_field = hdr_aperture[`DWD_AP_ACCEPT_COS];
  wire [14:0] cos_clamped = cos_field[15] ? 15'h7FFF : cos_field[14:0];

  // The next event is taken while the current one is planned and held here,
  // because the focusing generator takes events in the same transfer and must
  // not wait for this one to finish planning
  reg next_valid_reg;
  reg [1:0] next_tag_reg;

  // An event is taken only when nothing of its tag is left anywhere in the
  // unit, so a tag that comes back soon after a drop never meets its old work
  reg [3:0] tag_busy_reg;

  assign evt_ready_apod = !next_valid_reg && !tag_busy_reg[evt_tag]
      && !(drop_valid && (drop_tag == evt_tag));
  assign hdr_tag = tag_reg;

  wire event_taken = evt_valid && evt_ready_apod && evt_ready_focus;
  wire drop_here = drop_valid && (drop_tag == tag_reg) && (state_reg != STATE_IDLE);
  wire [3:0] drop_onehot = drop_valid ? (4'b0001 << drop_tag) : 4'b0000;

  // Tags whose items may still be in the beam and pair pipelines after a
  // drop. Items written in the drop cycle itself go to sets and slots that
  // the drop frees, and the next user writes every field again, so the write
  // gates use the register alone and keep drop_valid off their fanout.
  reg [3:0] discard_reg;
  reg [4:0] discard_count_reg[0:3];
  wire [3:0] discard = discard_reg | drop_onehot;
  integer discard_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_reg <= 4'd0;
      for (discard_tag = 0; discard_tag < 4; discard_tag = discard_tag + 1) begin
        discard_count_reg[discard_tag] <= 5'd0;
      end
    end else begin
      for (discard_tag = 0; discard_tag < 4; discard_tag = discard_tag + 1) begin
        if (drop_onehot[discard_tag]) begin
          discard_reg[discard_tag] <= 1'b1;
          discard_count_reg[discard_tag] <= DISCARD_CYCLES;
        end else if (discard_count_reg[discard_tag] != 5'd0) begin
          discard_count_reg[discard_tag] <= discard_count_reg[discard_tag] - 5'd1;
        end else begin
          discard_reg[discard_tag] <= 1'b0;
        end
      end
    end
  end

  wire next_dropped = drop_valid && next_valid_reg && (drop_tag == next_tag_reg);
  wire start_next = (state_reg == STATE_IDLE) && next_valid_reg && !next_dropped;
  wire start_taken = (state_reg == STATE_IDLE) && !next_valid_reg && event_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_valid_reg <= 1'b0;
      next_tag_reg   <= 2'd0;
    end else if (event_taken && !start_taken) begin
      next_valid_reg <= 1'b1;
      next_tag_reg   <= evt_tag;
    end else if (start_next || next_dropped) begin
      next_valid_reg <= 1'b0;
    end
  end

  // Minimum half-width in 2^-16 sample units
  wire signed [26:0] min_half12;

  dwd_apod_conv min_half_conv (
      .clk(clk),
      .enable(1'b1),
      .in_value({1'b0, hdr_aperture_min[19:0]}),
      .scale(hdr_scale[25:0]),
      .out_samples(min_half12)
  );

  // Planner progress, used by the event state
  wire walk_done;
  wire sets_taken;
  wire pair_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      tag_reg <= 2'd0;
      root_bit_reg <= 5'd0;
    end else begin
      if (root_bit_reg != 5'd0) begin
        root_bit_reg <= root_bit_reg - 5'd1;
      end
      case (state_reg)
        STATE_IDLE: begin
          if (start_next) begin
            tag_reg   <= next_tag_reg;
            state_reg <= STATE_HEADER;
          end else if (start_taken) begin
            tag_reg   <= evt_tag;
            state_reg <= STATE_HEADER;
          end
        end
        STATE_HEADER: begin
          root_bit_reg <= ROOT_BITS;
          state_reg <= STATE_ROOT;
        end
        // The beam walk needs only the minimum half-width, which leaves its
        // converter two cycles after the header, so the walk starts then and
        // the root of the acceptance sine finishes during the beam phase
        STATE_ROOT: begin
          if (root_bit_reg == ROOT_WALK_BIT) begin
            state_reg <= STATE_WALK;
          end
        end
        STATE_WALK: begin
          if (walk_done) begin
            state_reg <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (sets_taken) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
      if (drop_here) begin
        state_reg <= STATE_IDLE;
      end
    end
  end

  // Header fields, and the sine of the acceptance angle bit by bit
  wire [15:0] root_trial = accept_sin_reg | (16'd1 << (root_bit_reg - 5'd1));
  wire [31:0] root_square = root_trial * root_trial;

  always @(posedge clk) begin
    if (state_reg == STATE_HEADER) begin
      bank_reg <= hdr_control[`DWD_CTL_BANK];
      beams_reg <= hdr_control[`DWD_CTL_BEAMS];
      groups_reg <= hdr_control[`DWD_CTL_GROUPS];
      last_output_reg <= hdr_output[`DWD_OUT_COUNT];
      start_reg <= hdr_output[`DWD_OUT_START];
      scale_reg <= hdr_scale[25:0];
      slope_reg <= hdr_aperture[`DWD_AP_SLOPE];
      accept_enable_reg <= (cos_field != 16'd0);
      accept_cos_reg <= cos_clamped;
      accept_sin_reg <= 16'd0;
      root_input_reg <= 31'h40000000 - cos_clamped * cos_clamped;
      tx_virtual_reg <= hdr_control[`DWD_CTL_TX_MODEL] == `DWD_TX_VIRTUAL;
      tx_sin_reg <= hdr_data[`DWD_HDR_TX_DIRECTION*32+:16];
      tx_cos_reg <= hdr_data[`DWD_HDR_TX_DIRECTION*32+16+:16];
      tx_origin_x_reg <= hdr_data[`DWD_HDR_TX_ORIGIN_X*32+:20];
      tx_origin_z_reg <= hdr_data[`DWD_HDR_TX_ORIGIN_Z*32+:20];
      tx_focus_reg <= hdr_data[`DWD_HDR_FOCUS*32+:20];
      tx_slope_reg <= hdr_data[`DWD_HDR_TX_APERTURE*32+:16];
      tx_lines_reg <= hdr_data[`DWD_HDR_TX_APERTURE*32+16+:6];
      tx_focal_width_reg <= hdr_data[`DWD_HDR_FOCAL_WIDTH*32+:20];
      tx_line_spacing_reg <= hdr_data[`DWD_HDR_LINE_SPACING*32+:20];
      tx_growth_reg <= hdr_data[`DWD_HDR_SPACING_GROWTH*32+:20];
    end else if (root_bit_reg != 5'd0) begin
      if ({1'b0, root_square} <= {2'b0, root_input_reg}) begin
        accept_sin_reg <= root_trial;
      end
    end
    if (state_reg == STATE_ROOT && root_bit_reg == ROOT_WALK_BIT) begin
      min_half16_reg <= {min_half12[25:0], 4'd0};
    end
  end

  // Row and pair walks
  wire feed_valid;
  wire [ITEM_W-1:0] feed_item;
  wire [16:0] feed_radius;
  wire feed_present;
  wire [1:0] set_ready;
  wire [1:0] sets_clear;
  wire release_valid;
  wire release_set;
  wire stepper_fill_ready;
  wire [SLOT_W-1:0] stepper_fill_slot;
  wire fill_open;
  wire [33:0] fill_context;
  wire pair_active;
  wire [1:0] pair_tag;
  wire [ELEMENT_ADDR_W-1:0] element_addr;
  wire pair_bank;
  wire [25:0] pair_scale;
  wire pair_accept_enable;
  wire [14:0] pair_accept_cos;
  wire [15:0] pair_accept_sin;
  wire pair_out_valid;
  wire issue_valid;
  wire [1:0] issue_tag;
  wire issue_last;
  wire issue_set;
  wire [SLOT_W-1:0] issue_slot;
  wire [LANE_W-1:0] issue_lane;
  wire issue_part;

  assign beam_rd_tag = tag_reg;

  dwd_apod_walk #(
      .LANES (LANES),
      .UNITS (UNITS),
      .SLOT_W(SLOT_W)
  ) walks (
      .clk(clk),
      .rst_n(rst_n),
      .header(state_reg == STATE_HEADER),
      .walk(state_reg == STATE_WALK),
      .pair_enable((state_reg == STATE_WALK || state_reg == STATE_DRAIN) && (root_bit_reg == 5'd0)),
      .tag(tag_reg),
      .bank(bank_reg),
      .beams(beams_reg),
      .groups(groups_reg[3:0]),
      .output_last(last_output_reg),
      .output_start(start_reg),
      .scale(scale_reg),
      .accept_enable(accept_enable_reg),
      .accept_cos(accept_cos_reg),
      .accept_sin(accept_sin_reg),
      .walk_done(walk_done),
      .sets_taken(sets_taken),
      .drop_valid(drop_valid),
      .drop_tag(drop_tag),
      .drop_here(drop_here),
      .beam_rd_en(beam_rd_en),
      .beam_rd_beam(beam_rd_beam),
      .feed_valid(feed_valid),
      .feed_item(feed_item),
      .feed_radius(feed_radius),
      .feed_present(feed_present),
      .set_ready(set_ready),
      .sets_clear(sets_clear),
      .release_valid(release_valid),
      .release_set(release_set),
      .fill_ready(stepper_fill_ready),
      .fill_slot(stepper_fill_slot),
      .fill_open(fill_open),
      .fill_context(fill_context),
      .pair_active(pair_active),
      .pair_tag(pair_tag),
      .pair_busy(pair_busy),
      .element_addr(element_addr),
      .pair_bank(pair_bank),
      .pair_scale(pair_scale),
      .pair_accept_enable(pair_accept_enable),
      .pair_accept_cos(pair_accept_cos),
      .pair_accept_sin(pair_accept_sin),
      .out_valid(pair_out_valid),
      .issue_valid(issue_valid),
      .issue_tag(issue_tag),
      .issue_last(issue_last),
      .issue_set(issue_set),
      .issue_slot(issue_slot),
      .issue_lane(issue_lane),
      .issue_part(issue_part)
  );

  // Beam terms of the block, two sets
  wire [WAYS*UNIT_W-1:0] read_units;
  wire [WAYS-1:0] set_present;
  wire [WAYS*108-1:0] set_centre16;
  wire [WAYS*54-1:0] set_recip;
  wire [WAYS*18-1:0] set_exponent;
  wire [WAYS*27-1:0] set_low_first;
  wire [WAYS*27-1:0] set_high_first;
  wire [WAYS*27-1:0] set_low_last;
  wire [WAYS*27-1:0] set_high_last;
  wire [WAYS*144-1:0] set_sums;
  wire [WAYS*20-1:0] set_point_x;
  wire [WAYS*20-1:0] set_point_z;
  wire [WAYS*16-1:0] set_sin;
  wire [WAYS*16-1:0] set_cos;
  wire [WAYS*16-1:0] set_drift;
  wire [WAYS*48-1:0] set_tx_weight;
  wire [WAYS-1:0] set_tx_removed;
  wire tx_rd_en;
  wire [7:0] tx_rd_index;
  wire [15:0] tx_even;
  wire [15:0] tx_odd;

  dwd_apod_beam_sets #(
      .UNITS(UNITS),
      .WAYS (WAYS)
  ) beam_sets (
      .clk(clk),
      .rst_n(rst_n),
      .clear(sets_clear),
      .discard(discard_reg),
      .feed_valid(feed_valid),
      .feed_item(feed_item),
      .feed_radius(feed_radius),
      .feed_present(feed_present),
      .beam_rd_data(beam_rd_data),
      .scale(scale_reg),
      .min_half16(min_half16_reg),
      .slope(slope_reg),
      .tx_virtual(tx_virtual_reg),
      .tx_sin(tx_sin_reg),
      .tx_cos(tx_cos_reg),
      .tx_origin_x(tx_origin_x_reg),
      .tx_origin_z(tx_origin_z_reg),
      .tx_focus(tx_focus_reg),
      .tx_slope(tx_slope_reg),
      .tx_lines(tx_lines_reg),
      .tx_focal_width(tx_focal_width_reg),
      .tx_line_spacing(tx_line_spacing_reg),
      .tx_growth(tx_growth_reg),
      .tx_rd_en(tx_rd_en),
      .tx_rd_index(tx_rd_index),
      .tx_even(tx_even),
      .tx_odd(tx_odd),
      .set_ready(set_ready),
      .release_valid(release_valid),
      .release_set(release_set),
      .read_set(issue_set),
      .read_units(read_units),
      .read_present(set_present),
      .read_centre16(set_centre16),
      .read_recip(set_recip),
      .read_exponent(set_exponent),
      .read_low_first(set_low_first),
      .read_high_first(set_high_first),
      .read_low_last(set_low_last),
      .read_high_last(set_high_last),
      .read_sums(set_sums),
      .read_point_x(set_point_x),
      .read_point_z(set_point_z),
      .read_sin(set_sin),
      .read_cos(set_cos),
      .read_drift(set_drift),
      .read_tx_weight(set_tx_weight),
      .read_tx_removed(set_tx_removed)
  );

  // Element and window tables
  wire [19:0] element_x_data;
  wire [19:0] element_z_data;
  wire [19:0] element_a_data;
  wire [31:0] element_n_data;
  wire [WAYS*3*8-1:0] pipe_win_index;
  wire [WAYS*3*16-1:0] pipe_win_low;
  wire [WAYS*3*16-1:0] pipe_win_high;

  dwd_apod_tables #(
      .LANES(LANES),
      .UNITS(UNITS),
      .WAYS (WAYS)
  ) tables (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_valid(tbl_valid),
      .tbl_table(tbl_table),
      .tbl_bank(tbl_bank),
      .tbl_addr(tbl_addr),
      .tbl_write(tbl_write),
      .tbl_wdata(tbl_wdata),
      .tbl_ready_apod(tbl_ready_apod),
      .tbl_rdata_apod(tbl_rdata_apod),
      .element_rd_plan(pair_active),
      .element_rd_index(element_addr),
      .element_x(element_x_data),
      .element_z(element_z_data),
      .element_a(element_a_data),
      .element_normal(element_n_data),
      .window_bank(pair_bank),
      .window_index(pipe_win_index),
      .window_low(pipe_win_low),
      .window_high(pipe_win_high),
      .tx_rd_en(tx_rd_en),
      .tx_rd_bank(bank_reg),
      .tx_rd_index(tx_rd_index),
      .tx_even(tx_even),
      .tx_odd(tx_odd)
  );

  // Pair pipelines
  wire [WAYS-1:0] pipe_valid;
  wire [WAYS*TAG_W_P-1:0] pipe_index;
  wire [WAYS*16-1:0] pipe_weight0;
  wire [WAYS*17-1:0] pipe_step0;
  wire [WAYS*17-1:0] pipe_step1;
  wire [WAYS*7-1:0] pipe_accept_limit1;
  wire [WAYS*7-1:0] pipe_accept_limit2;
  wire [WAYS-1:0] pipe_accept_falling1;
  wire [WAYS-1:0] pipe_accept_falling2;
  wire [WAYS*26-1:0] pipe_aperture;
  wire [WAYS-1:0] pipe_active;
  wire [WAYS*SLOT_W-1:0] pipe_slot;
  wire [WAYS-1:0] pipe_last;
  wire [WAYS*INDEX_W_P-1:0] pipe_pair;

  wire [WAYS-1:0] beam_write_valid;
  wire [WAYS*UNIT_W-1:0] beam_write_unit;
  wire [WAYS-1:0] beam_write_present;
  wire [WAYS*27-1:0] beam_write_low;
  wire [WAYS*27-1:0] beam_write_high;
  wire [WAYS*4*36-1:0] beam_write_sums;
  wire [WAYS*16-1:0] beam_write_drift;
  wire [WAYS*48-1:0] beam_write_tx_weight;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      localparam integer FIRST_UNIT = way;
      localparam integer SECOND_UNIT = (way + WAYS) % UNITS;
      wire [UNIT_W-1:0] unit = issue_part ? SECOND_UNIT[UNIT_W-1:0] : FIRST_UNIT[UNIT_W-1:0];
      wire [7:0] index = ({{(8 - LANE_W) {1'b0}}, issue_lane} << UNIT_W) + {{(8 - UNIT_W) {1'b0}}, unit};

      dwd_apod_pair #(
          .INDEX_W(TAG_W_P)
      ) pair_pipe (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(issue_valid),
          .in_index({issue_tag, issue_last, issue_slot, index}),
          .in_element_x(element_x_data),
          .in_element_z(element_z_data),
          .in_element_a(element_a_data),
          .in_normal_sin(element_n_data[15:0]),
          .in_normal_cos(element_n_data[31:16]),
          .in_present(set_present[way]),
          .in_centre16(set_centre16[way*108+:108]),
          .in_recip(set_recip[way*54+:54]),
          .in_exponent(set_exponent[way*18+:18]),
          .in_low_first(set_low_first[way*27+:27]),
          .in_high_first(set_high_first[way*27+:27]),
          .in_low_last(set_low_last[way*27+:27]),
          .in_high_last(set_high_last[way*27+:27]),
          .in_point_x(set_point_x[way*20+:20]),
          .in_point_z(set_point_z[way*20+:20]),
          .in_sin(set_sin[way*16+:16]),
          .in_cos(set_cos[way*16+:16]),
          .scale(pair_scale),
          .accept_sin(pair_accept_sin),
          .accept_cos(pair_accept_cos),
          .accept_enable(pair_accept_enable),
          .win_index(pipe_win_index[way*24+:24]),
          .win_low(pipe_win_low[way*48+:48]),
          .win_high(pipe_win_high[way*48+:48]),
          .out_valid(pipe_valid[way]),
          .out_index(pipe_index[way*TAG_W_P+:TAG_W_P]),
          .out_weight0(pipe_weight0[way*16+:16]),
          .out_step0(pipe_step0[way*17+:17]),
          .out_step1(pipe_step1[way*17+:17]),
          .out_accept_limit1(pipe_accept_limit1[way*7+:7]),
          .out_accept_limit2(pipe_accept_limit2[way*7+:7]),
          .out_accept_falling1(pipe_accept_falling1[way]),
          .out_accept_falling2(pipe_accept_falling2[way]),
          .out_aperture(pipe_aperture[way*26+:26]),
          .out_active(pipe_active[way])
      );

      assign read_units[way*UNIT_W+:UNIT_W] = unit;
      assign pipe_slot[way*SLOT_W+:SLOT_W] = pipe_index[way*TAG_W_P+INDEX_W_P+:SLOT_W];
      assign pipe_last[way] = pipe_index[way*TAG_W_P+INDEX_W_P+SLOT_W];
      assign pipe_pair[way*INDEX_W_P+:INDEX_W_P] = pipe_index[way*TAG_W_P+:INDEX_W_P];

      // Beam terms go to the slot with the first lane of the block
      assign beam_write_valid[way] = issue_valid && (issue_lane == {LANE_W{1'b0}})
          && !discard_reg[issue_tag];
      assign beam_write_unit[way*UNIT_W+:UNIT_W] = unit;
      assign beam_write_present[way] = set_present[way];
      assign beam_write_low[way*27+:27] = set_low_first[way*27+:27];
      assign beam_write_high[way*27+:27] = set_high_first[way*27+:27];
      assign beam_write_sums[way*144+:144] = set_sums[way*144+:144];
      assign beam_write_drift[way*16+:16] = set_drift[way*16+:16];
      assign beam_write_tx_weight[way*48+:48] = set_tx_weight[way*48+:48];
    end
  endgenerate

  assign pair_out_valid = pipe_valid[0];

  // Set when a beam leaves a block for lack of transmit weight, for the
  // checker and the cover points
  // verilator lint_off UNUSEDSIGNAL
  wire tx_mask_removed = |(beam_write_valid & set_tx_removed);
  // verilator lint_on UNUSEDSIGNAL

  // The block's last items leave every pair pipeline together, and items of a
  // dropped tag are not written
  wire [1:0] pipe_tag = pipe_index[TAG_W_P-1-:2];
  wire pipe_write = pipe_valid[0] && !discard_reg[pipe_tag];
  wire fill_close = pipe_write && (&pipe_last);
  wire [3:0] stepper_busy;

  dwd_apod_stepper #(
      .LANES (LANES),
      .UNITS (UNITS),
      .WAYS  (WAYS),
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) stepper (
      .clk(clk),
      .rst_n(rst_n),
      .fill_ready(stepper_fill_ready),
      .fill_slot(stepper_fill_slot),
      .fill_open(fill_open),
      .fill_context(fill_context),
      .fill_slope(slope_reg),
      .fill_accept_enable(accept_enable_reg),
      .fill_close(fill_close),
      .fill_close_slot(pipe_slot[0+:SLOT_W]),
      .pair_valid(pipe_valid & {WAYS{pipe_write}}),
      .pair_slot(pipe_slot),
      .pair_index(pipe_pair),
      .pair_weight0(pipe_weight0),
      .pair_step0(pipe_step0),
      .pair_step1(pipe_step1),
      .pair_accept_limit1(pipe_accept_limit1),
      .pair_accept_limit2(pipe_accept_limit2),
      .pair_accept_falling1(pipe_accept_falling1),
      .pair_accept_falling2(pipe_accept_falling2),
      .pair_aperture(pipe_aperture),
      .pair_active(pipe_active),
      .beam_valid(beam_write_valid),
      .beam_slot({WAYS{issue_slot}}),
      .beam_unit(beam_write_unit),
      .beam_present(beam_write_present),
      .beam_low(beam_write_low),
      .beam_high(beam_write_high),
      .beam_sums(beam_write_sums),
      .beam_drift(beam_write_drift),
      .beam_tx_weight(beam_write_tx_weight),
      .drop_valid(drop_valid),
      .drop_tag(drop_tag),
      .ab_valid(ab_valid),
      .ab_ready(ab_ready),
      .ab_context(ab_context),
      .ab_active(ab_active),
      .ac_valid(ac_valid),
      .ac_ready(ac_ready),
      .ac_weight(ac_weight),
      .ac_zero(ac_zero),
      .ac_last(ac_last),
      .ac_tag(ac_tag),
      .ac_tx_weight(ac_tx_weight),
      .tag_busy(stepper_busy)
  );

  // Work per tag, registered for the hand-off ready. Work only ever appears
  // by taking an event, so the register never misses a busy tag.
  reg [3:0] tag_busy_next;
  integer busy_tag;

  always @* begin
    for (busy_tag = 0; busy_tag < 4; busy_tag = busy_tag + 1) begin
      tag_busy_next[busy_tag] = stepper_busy[busy_tag] || discard[busy_tag]
          || (next_valid_reg && (next_tag_reg == busy_tag[1:0]))
          || ((state_reg != STATE_IDLE) && (tag_reg == busy_tag[1:0]))
          || (pair_busy && (pair_tag == busy_tag[1:0]))
          || (issue_valid && (issue_tag == busy_tag[1:0]))
          || (event_taken && (evt_tag == busy_tag[1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_busy_reg <= 4'd0;
    end else begin
      tag_busy_reg <= tag_busy_next;
    end
  end

endmodule
