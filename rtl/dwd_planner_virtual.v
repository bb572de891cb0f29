// Transmit model 3 fields of the block planner. At intake it scales the
// focal distance and the zone half-length and forms the focal point's offset
// from the transmit origin. For every pass of the hold pass it takes the two
// probes of each unit's beam (w at the line's first output and its step per
// output) and searches the first tile of the zone and of the far branch, one
// bit per cycle. The current event's branch of every unit follows from its
// tile and those two tiles.
`include "dwd_defs.vh"

module dwd_planner_virtual #(
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // Event intake and hand-off
    input wire        intake,
    input wire        promote,
    input wire [ 1:0] model,
    input wire [19:0] focus,
    input wire [19:0] zone,
    input wire [25:0] scale,
    input wire [31:0] direction,
    input wire [ 7:0] tiles_m1,

    // Probes of the next event's pass
    input wire                probe_valid,
    input wire [         1:0] probe_tag,
    input wire                probe_second,
    input wire [         1:0] probe_pass,
    input wire [52*UNITS-1:0] probe_values,
    input wire [         1:0] next_tag,
    input wire [         1:0] next_pass,

    // Block of the current event
    input wire [7:0] tile,
    input wire [1:0] pass,

    output reg                      next_virtual_source,
    output reg                      virtual_source,
    output wire                     fields_ready,
    output reg                      focus_term_valid,
    output wire       [       47:0] focus_term,
    output reg signed [       31:0] next_start_x,
    output reg signed [       31:0] next_start_z,
    output reg signed [       31:0] start_x,
    output reg signed [       31:0] start_z,
    output reg        [        3:0] searched,
    output wire       [9*UNITS-1:0] next_near_tiles,
    output wire       [9*UNITS-1:0] next_far_tiles,
    output reg        [2*UNITS-1:0] next_branch,
    output reg        [2*UNITS-1:0] branch
);

  localparam [1:0] CODE_NONE = 2'd0;
  localparam [1:0] CODE_NEAR = 2'd1;
  localparam [1:0] CODE_ZONE = 2'd2;
  localparam [1:0] CODE_FAR = 2'd3;

  localparam integer FIELDS_CYCLES = 20;
  localparam integer SEARCH_BITS = 9;
  localparam integer LIMIT_W = 54;
  localparam integer TILE_K_W = 9;
  localparam integer PLACES = 32;

  reg [19:0] focus_reg;
  reg [19:0] zone_reg;
  reg [25:0] scale_reg;
  reg signed [15:0] tx_sin_reg;
  reg signed [15:0] tx_cos_reg;
  reg [8:0] tiles_reg;
  reg [4:0] fields_count_reg;

  always @(posedge clk) begin
    if (intake) begin
      focus_reg  <= focus;
      zone_reg   <= zone;
      scale_reg  <= scale;
      tx_sin_reg <= direction[15:0];
      tx_cos_reg <= direction[31:16];
      tiles_reg  <= {1'b0, tiles_m1} + 9'd1;
    end
  end

  // Scaled focal distance and zone, then F - A
  // Only the kept bits of the products are read
  // verilator lint_off UNUSEDSIGNAL
  wire signed [47:0] focus_product;
  wire signed [47:0] zone_product;
  wire signed [47:0] focus_x_product;
  wire signed [47:0] focus_z_product;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [31:0] focus_samples_reg;
  reg [31:0] zone_samples_reg;

  dwd_focus_mult #(
      .A_W(21),
      .B_W(27)
  ) u_mult_focus (
      .clk    (clk),
      .a      ({1'b0, focus_reg}),
      .b      ({1'b0, scale_reg}),
      .product(focus_product)
  );

  dwd_focus_mult #(
      .A_W(21),
      .B_W(27)
  ) u_mult_zone (
      .clk    (clk),
      .a      ({1'b0, zone_reg}),
      .b      ({1'b0, scale_reg}),
      .product(zone_product)
  );

  dwd_focus_mult #(
      .A_W(32),
      .B_W(16)
  ) u_mult_focus_x (
      .clk    (clk),
      .a      (focus_samples_reg),
      .b      (tx_sin_reg),
      .product(focus_x_product)
  );

  dwd_focus_mult #(
      .A_W(32),
      .B_W(16)
  ) u_mult_focus_z (
      .clk    (clk),
      .a      (focus_samples_reg),
      .b      (tx_cos_reg),
      .product(focus_z_product)
  );

  // verilator lint_off UNUSEDSIGNAL
  wire [47:0] focus_x_round = focus_x_product + 48'd16384;
  wire [47:0] focus_z_round = focus_z_product + 48'd16384;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    focus_samples_reg <= {1'b0, focus_product[46:16]} + {31'd0, focus_product[15]};
    zone_samples_reg  <= zone_product[47:16] + {31'd0, zone_product[15]};
    next_start_x      <= -$signed(focus_x_round[46:15]);
    next_start_z      <= -$signed(focus_z_round[46:15]);
  end

  // The multipliers take the intake registers and have no valid of their
  // own, so the fields are ready a fixed number of cycles after intake
  always @(posedge clk) begin
    if (!rst_n) begin
      fields_count_reg <= 5'd0;
      focus_term_valid <= 1'b0;
    end else begin
      if (intake) begin
        fields_count_reg <= 5'd0;
      end else if (fields_count_reg != FIELDS_CYCLES[4:0]) begin
        fields_count_reg <= fields_count_reg + 5'd1;
      end
      focus_term_valid <= !intake && next_virtual_source &&
          (fields_count_reg == FIELDS_CYCLES[4:0] - 5'd1);
    end
  end

  assign fields_ready = (fields_count_reg == FIELDS_CYCLES[4:0]) && !intake;
  assign focus_term   = {6'd0, focus_samples_reg[30:0], 11'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      next_virtual_source <= 1'b0;
      virtual_source      <= 1'b0;
    end else begin
      if (intake) begin
        next_virtual_source <= (model == `DWD_TX_VIRTUAL);
      end
      if (promote) begin
        virtual_source <= next_virtual_source;
      end
    end
    if (promote) begin
      start_x <= next_start_x;
      start_z <= next_start_z;
    end
  end

  // Search of the first zone tile and the first far tile of every unit's
  // beam. With D = 64*du, Kin = floor((-Z - w(n0)) / D) and Kfar =
  // ceil((Z - w(n0)) / D), built from the top bit down by trial sums of D
  // shifted. Both saturate at 511 and are then held to the tile count.
  wire probe_ours = probe_valid && (probe_tag == next_tag) && next_virtual_source;
  wire signed [LIMIT_W-1:0] zone_edge = $signed({7'd0, zone_samples_reg, 15'd0});
  reg [3:0] search_count_reg;
  reg [1:0] search_pass_reg;
  reg [TILE_K_W-1:0] near_tiles_reg[0:PLACES-1];
  reg [TILE_K_W-1:0] far_tiles_reg[0:PLACES-1];
  reg [TILE_K_W-1:0] next_near_reg[0:PLACES-1];
  reg [TILE_K_W-1:0] next_far_reg[0:PLACES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      search_count_reg <= 4'd0;
      searched         <= 4'd0;
    end else begin
      if (intake) begin
        searched <= 4'd0;
      end else if (search_count_reg == 4'd1) begin
        searched[search_pass_reg] <= 1'b1;
      end
      if (intake) begin
        search_count_reg <= 4'd0;
      end else if (probe_ours && probe_second) begin
        search_count_reg <= SEARCH_BITS[3:0] + 4'd1;
        search_pass_reg  <= probe_pass;
      end else if (search_count_reg != 4'd0) begin
        search_count_reg <= search_count_reg - 4'd1;
      end
    end
  end

  genvar u;
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : g_unit
      localparam [2:0] UNIT = u;
      wire signed [51:0] probe = probe_values[52*u+:52];
      wire signed [LIMIT_W-1:0] probe_wide = {{(LIMIT_W - 52) {probe[51]}}, probe};
      reg signed [LIMIT_W-1:0] near_rest_reg;
      reg signed [LIMIT_W-1:0] far_rest_reg;
      reg signed [LIMIT_W-1:0] step_reg;
      reg [TILE_K_W-1:0] near_bits_reg;
      reg [TILE_K_W-1:0] far_bits_reg;
      integer place;

      // Restoring search: a bit is set where the rest stays non-negative. A
      // negative limit never takes a bit and leaves the rest negative.
      wire signed [LIMIT_W-1:0] near_trial = near_rest_reg - step_reg;
      wire signed [LIMIT_W-1:0] far_trial = far_rest_reg - step_reg;
      wire near_fits = !near_trial[LIMIT_W-1];
      wire far_fits = !far_trial[LIMIT_W-1];

      always @(posedge clk) begin
        if (probe_ours && !probe_second) begin
          near_rest_reg <= -zone_edge - probe_wide;
          far_rest_reg  <= zone_edge - probe_wide - 1'b1;
        end else if (search_count_reg > 4'd1) begin
          near_rest_reg <= near_fits ? near_trial : near_rest_reg;
          far_rest_reg  <= far_fits ? far_trial : far_rest_reg;
        end
        if (probe_ours && probe_second) begin
          step_reg      <= {{(LIMIT_W - 47) {1'b0}}, probe[32:0], 14'd0};
          near_bits_reg <= {TILE_K_W{1'b0}};
          far_bits_reg  <= {TILE_K_W{1'b0}};
        end else if (search_count_reg > 4'd1) begin
          step_reg      <= step_reg >>> 1;
          near_bits_reg <= {near_bits_reg[TILE_K_W-2:0], near_fits};
          far_bits_reg  <= {far_bits_reg[TILE_K_W-2:0], far_fits};
        end
      end

      // Held to the tile count, and the far tile one past the quotient
      wire [TILE_K_W:0] far_quotient = far_rest_reg[LIMIT_W-1] ? {(TILE_K_W + 1) {1'b0}} :
          {1'b0, far_bits_reg} + 1'b1;
      wire [TILE_K_W-1:0] near_tile = (near_bits_reg > tiles_reg) ? tiles_reg : near_bits_reg;
      wire [TILE_K_W-1:0] far_tile = (far_quotient > {1'b0, tiles_reg}) ? tiles_reg :
          far_quotient[TILE_K_W-1:0];

      always @(posedge clk) begin
        if (search_count_reg == 4'd1) begin
          next_near_reg[{search_pass_reg, UNIT}] <= near_tile;
          next_far_reg[{search_pass_reg, UNIT}]  <= far_tile;
        end
        if (promote) begin
          for (place = 0; place < 4; place = place + 1) begin
            near_tiles_reg[{place[1:0], UNIT}] <= next_near_reg[{place[1:0], UNIT}];
            far_tiles_reg[{place[1:0], UNIT}]  <= next_far_reg[{place[1:0], UNIT}];
          end
        end
      end

      assign next_near_tiles[9*u+:9] = next_near_reg[{next_pass, UNIT}];
      assign next_far_tiles[9*u+:9]  = next_far_reg[{next_pass, UNIT}];

      // Branches: the hold pass works on tile 0, a block on its own tile
      wire [TILE_K_W-1:0] near_here = near_tiles_reg[{pass, UNIT}];
      wire [TILE_K_W-1:0] far_here = far_tiles_reg[{pass, UNIT}];

      always @* begin
        if (!next_virtual_source) begin
          next_branch[2*u+:2] = CODE_NONE;
        end else if (next_near_reg[{next_pass, UNIT}] != {TILE_K_W{1'b0}}) begin
          next_branch[2*u+:2] = CODE_NEAR;
        end else if (next_far_reg[{next_pass, UNIT}] == {TILE_K_W{1'b0}}) begin
          next_branch[2*u+:2] = CODE_FAR;
        end else begin
          next_branch[2*u+:2] = CODE_ZONE;
        end
        if (!virtual_source) begin
          branch[2*u+:2] = CODE_NONE;
        end else if ({1'b0, tile} < near_here) begin
          branch[2*u+:2] = CODE_NEAR;
        end else if ({1'b0, tile} >= far_here) begin
          branch[2*u+:2] = CODE_FAR;
        end else begin
          branch[2*u+:2] = CODE_ZONE;
        end
      end
    end
  endgenerate

endmodule
