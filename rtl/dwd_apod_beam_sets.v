// Beam terms of one row of blocks (a tile and pass) for every unit at the
// three anchors, held in two sets so that the next row's beams are worked out
// while the pairs of the current row stream. The beam pipeline and, in
// transmit model 3, the transmit weight pipeline beside it take one (unit,
// anchor) item per cycle. A set is ready once its last reciprocal is written,
// or its last transmit weight in model 3.

module dwd_apod_beam_sets #(
    parameter integer UNITS = 8,
    parameter integer WAYS  = 4
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Sets of a dropped event, and tags whose items are discarded
    input  wire [                            1:0] clear,
    input  wire [                            3:0] discard,
    // Items into the beam pipeline
    input  wire                                   feed_valid,
    input  wire [     ((UNITS == 8) ? 3 : 2)+4:0] feed_item,
    input  wire [                           16:0] feed_radius,
    input  wire                                   feed_present,
    input  wire [                          159:0] beam_rd_data,
    input  wire [                           25:0] scale,
    input  wire [                           29:0] min_half16,
    input  wire [                           15:0] slope,
    // Transmit weight fields of the event
    input  wire                                   tx_virtual,
    input  wire [                           15:0] tx_sin,
    input  wire [                           15:0] tx_cos,
    input  wire [                           19:0] tx_origin_x,
    input  wire [                           19:0] tx_origin_z,
    input  wire [                           19:0] tx_focus,
    input  wire [                           15:0] tx_slope,
    input  wire [                            5:0] tx_lines,
    input  wire [                           19:0] tx_focal_width,
    input  wire [                           19:0] tx_line_spacing,
    input  wire [                           19:0] tx_growth,
    output wire                                   tx_rd_en,
    output wire [                            7:0] tx_rd_index,
    input  wire [                           15:0] tx_even,
    input  wire [                           15:0] tx_odd,
    // Set hand-over
    output reg  [                            1:0] set_ready,
    input  wire                                   release_valid,
    input  wire                                   release_set,
    // One unit of one set per pair pipeline and cycle
    input  wire                                   read_set,
    input  wire [WAYS*((UNITS == 8) ? 3 : 2)-1:0] read_units,
    output wire [                       WAYS-1:0] read_present,
    output wire [                   WAYS*108-1:0] read_centre16,
    output wire [                    WAYS*54-1:0] read_recip,
    output wire [                    WAYS*18-1:0] read_exponent,
    output wire [                    WAYS*27-1:0] read_low_first,
    output wire [                    WAYS*27-1:0] read_high_first,
    output wire [                    WAYS*27-1:0] read_low_last,
    output wire [                    WAYS*27-1:0] read_high_last,
    output wire [                   WAYS*144-1:0] read_sums,
    output wire [                    WAYS*20-1:0] read_point_x,
    output wire [                    WAYS*20-1:0] read_point_z,
    output wire [                    WAYS*16-1:0] read_sin,
    output wire [                    WAYS*16-1:0] read_cos,
    output wire [                    WAYS*16-1:0] read_drift,
    output wire [                    WAYS*48-1:0] read_tx_weight,
    output wire [                       WAYS-1:0] read_tx_removed
);

  localparam integer UNIT_W = (UNITS == 8) ? 3 : 2;
  localparam integer ITEM_W = UNIT_W + 5;
  localparam [31:0] LATE_LAST = 3 * UNITS - 1;

  reg [4:0] set_late_count_reg[0:1];
  reg [4:0] set_tx_count_reg[0:1];
  reg set_virtual_reg[0:1];
  reg [3*16-1:0] set_tx_weight_reg[0:1][0:UNITS-1];
  reg set_tx_zero_reg[0:1][0:UNITS-1];
  reg set_present_reg[0:1][0:UNITS-1];
  reg [3*36-1:0] set_centre16_reg[0:1][0:UNITS-1];
  reg [3*18-1:0] set_recip_reg[0:1][0:UNITS-1];
  reg [3*6-1:0] set_exponent_reg[0:1][0:UNITS-1];
  reg [26:0] set_low_first_reg[0:1][0:UNITS-1];
  reg [26:0] set_high_first_reg[0:1][0:UNITS-1];
  reg [26:0] set_low_last_reg[0:1][0:UNITS-1];
  reg [26:0] set_high_last_reg[0:1][0:UNITS-1];
  reg [4*36-1:0] set_sums_reg[0:1][0:UNITS-1];
  reg [19:0] set_point_x_reg[0:1][0:UNITS-1];
  reg [19:0] set_point_z_reg[0:1][0:UNITS-1];
  reg [15:0] set_sin_reg[0:1][0:UNITS-1];
  reg [15:0] set_cos_reg[0:1][0:UNITS-1];
  reg [15:0] set_drift_reg[0:1][0:UNITS-1];

  wire early_valid;
  wire [ITEM_W-1:0] early_item;
  wire [35:0] early_centre16;
  wire [26:0] early_low;
  wire [26:0] early_high;
  wire [4*36-1:0] early_sums;
  wire [19:0] early_point_x;
  wire [19:0] early_point_z;
  wire late_valid;
  wire [ITEM_W-1:0] late_item;
  wire [17:0] late_recip;
  wire [5:0] late_exponent;

  // Input stage
  // The beam word comes from a table read in the sequencer, so items and beam
  // fields are registered here before the conversion products. Every
  // pipeline below runs a cycle later.
  reg              item_valid_reg;
  reg [ITEM_W-1:0] item_reg;
  reg [      16:0] item_radius_reg;
  reg              item_present_reg;
  reg [      19:0] beam_origin_x_reg;
  reg [      19:0] beam_origin_z_reg;
  reg [      15:0] beam_sin_reg;
  reg [      15:0] beam_cos_reg;
  reg [      19:0] beam_centre_reg;
  reg [      15:0] beam_drift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_valid_reg <= 1'b0;
    end else begin
      item_valid_reg <= feed_valid;
    end
  end

  always @(posedge clk) begin
    item_reg          <= feed_item;
    item_radius_reg   <= feed_radius;
    item_present_reg  <= feed_present;
    beam_origin_x_reg <= beam_rd_data[19:0];
    beam_origin_z_reg <= beam_rd_data[32+:20];
    beam_sin_reg      <= beam_rd_data[64+:16];
    beam_cos_reg      <= beam_rd_data[80+:16];
    beam_centre_reg   <= beam_rd_data[96+:20];
    beam_drift_reg    <= beam_rd_data[128+:16];
  end

  dwd_apod_beam #(
      .TAG_W(ITEM_W)
  ) beam_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(item_valid_reg),
      .in_item(item_reg),
      .in_radius(item_radius_reg),
      .in_origin_x(beam_origin_x_reg),
      .in_origin_z(beam_origin_z_reg),
      .in_sin(beam_sin_reg),
      .in_cos(beam_cos_reg),
      .in_centre(beam_centre_reg),
      .in_drift(beam_drift_reg),
      .scale(scale),
      .min_half16(min_half16),
      .slope(slope),
      .early_valid(early_valid),
      .early_item(early_item),
      .early_centre16(early_centre16),
      .early_low(early_low),
      .early_high(early_high),
      .early_sums(early_sums),
      .early_point_x(early_point_x),
      .early_point_z(early_point_z),
      .late_valid(late_valid),
      .late_item(late_item),
      .late_recip(late_recip),
      .late_exponent(late_exponent)
  );

  wire tx_valid;
  wire [ITEM_W-1:0] tx_item;
  wire [15:0] tx_weight;

  dwd_apod_tx #(
      .ITEM_W(ITEM_W)
  ) tx_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .discard(discard),
      .scale(scale),
      .tx_sin(tx_sin),
      .tx_cos(tx_cos),
      .tx_origin_x(tx_origin_x),
      .tx_origin_z(tx_origin_z),
      .focus(tx_focus),
      .tx_slope(tx_slope),
      .lines(tx_lines),
      .focal_width(tx_focal_width),
      .line_spacing(tx_line_spacing),
      .growth(tx_growth),
      .in_valid(item_valid_reg && tx_virtual),
      .in_item(item_reg),
      .in_radius(item_radius_reg),
      .in_origin_x(beam_origin_x_reg),
      .in_origin_z(beam_origin_z_reg),
      .in_sin(beam_sin_reg),
      .in_cos(beam_cos_reg),
      .win_rd_en(tx_rd_en),
      .win_rd_index(tx_rd_index),
      .win_even(tx_even),
      .win_odd(tx_odd),
      .out_valid(tx_valid),
      .out_item(tx_item),
      .out_weight(tx_weight)
  );

  // Direction, drift, presence and the transmit model wait alongside the
  // beam pipeline
  reg [15:0] sin_delay_reg[0:4];
  reg [15:0] cos_delay_reg[0:4];
  reg [15:0] drift_delay_reg[0:4];
  reg present_delay_reg[0:4];
  reg virtual_delay_reg[0:4];
  integer delay;

  always @(posedge clk) begin
    sin_delay_reg[0] <= beam_sin_reg;
    cos_delay_reg[0] <= beam_cos_reg;
    drift_delay_reg[0] <= beam_drift_reg;
    present_delay_reg[0] <= item_present_reg;
    virtual_delay_reg[0] <= tx_virtual;
    for (delay = 1; delay < 5; delay = delay + 1) begin
      sin_delay_reg[delay] <= sin_delay_reg[delay-1];
      cos_delay_reg[delay] <= cos_delay_reg[delay-1];
      drift_delay_reg[delay] <= drift_delay_reg[delay-1];
      present_delay_reg[delay] <= present_delay_reg[delay-1];
      virtual_delay_reg[delay] <= virtual_delay_reg[delay-1];
    end
  end

  // Items of a dropped event still in the pipeline are discarded by their tag
  wire [1:0] early_tag = early_item[ITEM_W-1-:2];
  wire early_set = early_item[UNIT_W+2];
  wire [UNIT_W-1:0] early_unit = early_item[2+:UNIT_W];
  wire [1:0] early_anchor = early_item[1:0];
  wire early_write = early_valid && !discard[early_tag];
  wire [1:0] late_tag = late_item[ITEM_W-1-:2];
  wire late_set = late_item[UNIT_W+2];
  wire [UNIT_W-1:0] late_unit = late_item[2+:UNIT_W];
  wire [1:0] late_anchor = late_item[1:0];
  wire late_write = late_valid && !discard[late_tag];
  wire [1:0] tx_tag = tx_item[ITEM_W-1-:2];
  wire tx_set = tx_item[UNIT_W+2];
  wire [UNIT_W-1:0] tx_unit = tx_item[2+:UNIT_W];
  wire [1:0] tx_anchor = tx_item[1:0];
  wire tx_write = tx_valid && !discard[tx_tag];

  always @(posedge clk) begin
    if (early_write) begin
      set_centre16_reg[early_set][early_unit][early_anchor*36+:36] <= early_centre16;
      if (early_anchor == 2'd0) begin
        set_low_first_reg[early_set][early_unit] <= early_low;
        set_high_first_reg[early_set][early_unit] <= early_high;
        set_sums_reg[early_set][early_unit] <= early_sums;
        set_point_x_reg[early_set][early_unit] <= early_point_x;
        set_point_z_reg[early_set][early_unit] <= early_point_z;
        set_sin_reg[early_set][early_unit] <= sin_delay_reg[4];
        set_cos_reg[early_set][early_unit] <= cos_delay_reg[4];
        set_drift_reg[early_set][early_unit] <= drift_delay_reg[4];
        set_present_reg[early_set][early_unit] <= present_delay_reg[4];
        set_virtual_reg[early_set] <= virtual_delay_reg[4];
      end
      if (early_anchor == 2'd2) begin
        set_low_last_reg[early_set][early_unit]  <= early_low;
        set_high_last_reg[early_set][early_unit] <= early_high;
      end
    end
    if (late_write) begin
      set_recip_reg[late_set][late_unit][late_anchor*18+:18]  <= late_recip;
      set_exponent_reg[late_set][late_unit][late_anchor*6+:6] <= late_exponent;
    end
    if (tx_write) begin
      set_tx_weight_reg[tx_set][tx_unit][tx_anchor*16+:16] <= tx_weight;
      set_tx_zero_reg[tx_set][tx_unit] <= (tx_weight == 16'd0)
          && ((tx_anchor == 2'd0) || set_tx_zero_reg[tx_set][tx_unit]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      set_ready <= 2'b00;
      set_late_count_reg[0] <= 5'd0;
      set_late_count_reg[1] <= 5'd0;
      set_tx_count_reg[0] <= 5'd0;
      set_tx_count_reg[1] <= 5'd0;
    end else begin
      // The transmit weight of an item leaves its pipeline after the
      // reciprocal, so a model 3 set waits for its last transmit weight
      if (late_write) begin
        if (set_late_count_reg[late_set] == LATE_LAST[4:0]) begin
          set_late_count_reg[late_set] <= 5'd0;
          if (!set_virtual_reg[late_set]) begin
            set_ready[late_set] <= 1'b1;
          end
        end else begin
          set_late_count_reg[late_set] <= set_late_count_reg[late_set] + 5'd1;
        end
      end
      if (tx_write) begin
        if (set_tx_count_reg[tx_set] == LATE_LAST[4:0]) begin
          set_tx_count_reg[tx_set] <= 5'd0;
          set_ready[tx_set] <= 1'b1;
        end else begin
          set_tx_count_reg[tx_set] <= set_tx_count_reg[tx_set] + 5'd1;
        end
      end
      if (release_valid) begin
        set_ready[release_set] <= 1'b0;
      end
      if (clear[0]) begin
        set_ready[0] <= 1'b0;
        set_late_count_reg[0] <= 5'd0;
        set_tx_count_reg[0] <= 5'd0;
      end
      if (clear[1]) begin
        set_ready[1] <= 1'b0;
        set_late_count_reg[1] <= 5'd0;
        set_tx_count_reg[1] <= 5'd0;
      end
    end
  end


  // Read ports
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_read
      wire [UNIT_W-1:0] unit = read_units[way*UNIT_W+:UNIT_W];

      // A model 3 beam whose transmit weight is zero at all three anchors
      // takes no part in the block
      wire tx_removed = set_virtual_reg[read_set] && set_tx_zero_reg[read_set][unit];

      assign read_present[way] = set_present_reg[read_set][unit] && !tx_removed;
      assign read_tx_removed[way] = set_present_reg[read_set][unit] && tx_removed;
      assign read_tx_weight[way*48+:48] = set_virtual_reg[read_set] ? set_tx_weight_reg[read_set][unit] : 48'd0;
      assign read_centre16[way*108+:108] = set_centre16_reg[read_set][unit];
      assign read_recip[way*54+:54] = set_recip_reg[read_set][unit];
      assign read_exponent[way*18+:18] = set_exponent_reg[read_set][unit];
      assign read_low_first[way*27+:27] = set_low_first_reg[read_set][unit];
      assign read_high_first[way*27+:27] = set_high_first_reg[read_set][unit];
      assign read_low_last[way*27+:27] = set_low_last_reg[read_set][unit];
      assign read_high_last[way*27+:27] = set_high_last_reg[read_set][unit];
      assign read_sums[way*144+:144] = set_sums_reg[read_set][unit];
      assign read_point_x[way*20+:20] = set_point_x_reg[read_set][unit];
      assign read_point_z[way*20+:20] = set_point_z_reg[read_set][unit];
      assign read_sin[way*16+:16] = set_sin_reg[read_set][unit];
      assign read_cos[way*16+:16] = set_cos_reg[read_set][unit];
      assign read_drift[way*16+:16] = set_drift_reg[read_set][unit];
    end
  endgenerate

endmodule
