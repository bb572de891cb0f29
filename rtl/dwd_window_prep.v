// Front of the engine for one lane: the window base of every output as the
// minimum over the lane's active pairs, its step from the previous output, and
// the tap offsets of the pairs. The minimum takes one compare level per stage.
// The stages ahead of the advance decision stall together under control of
// the window bank, and the output registers load on an advance only.

`include "dwd_defs.vh"

module dwd_window_prep #(
    parameter integer UNITS = 8
) (
    input wire clk,

    // Stage 1, per-output delays of the lane's pairs
    input wire                          r1_load,
    input wire [`DWD_DELAY_W*UNITS-1:0] in_delay,
    input wire [             UNITS-1:0] in_active,

    // Stages 2 and 3, base and step
    input wire r2_load,
    input wire r3_load,
    input wire r2_first,

    // Offsets and the apodization beat
    input wire                           c_load,
    input wire [`DWD_WEIGHT_W*UNITS-1:0] ac_weight,
    input wire [              UNITS-1:0] ac_zero,

    // Advance
    input wire ln_load,

    output wire        r3_step,
    output wire        c_step,
    output wire [15:0] c_min,

    output wire [            5*UNITS-1:0] ln_offset,
    output wire [              UNITS-1:0] ln_over,
    output wire [            4*UNITS-1:0] ln_phase,
    output wire [`DWD_WEIGHT_W*UNITS-1:0] ln_weight,
    output wire [              UNITS-1:0] ln_zero
);

  localparam integer INT_W = `DWD_DELAY_INT_W;
  localparam integer FRAC_W = `DWD_DELAY_FRAC_W;
  localparam integer DELAY_W = `DWD_DELAY_W;
  localparam integer WEIGHT_W = `DWD_WEIGHT_W;
  localparam integer HALVES = UNITS / 2;
  localparam integer QUADS = UNITS / 4;
  localparam [INT_W-1:0] NO_PAIR = {INT_W{1'b1}};
  localparam [INT_W-1:0] MAX_OFFSET = `DWD_MAX_TAP_OFFSET;

  function [INT_W-1:0] min_of;
    input [INT_W-1:0] a;
    input [INT_W-1:0] b;
    begin
      min_of = (b < a) ? b : a;
    end
  endfunction

  // Stage 1 registers
  reg [   INT_W*UNITS-1:0] r1_int_reg;
  reg [  FRAC_W*UNITS-1:0] r1_phase_reg;
  reg [         UNITS-1:0] r1_active_reg;
  reg [  INT_W*HALVES-1:0] r1_part_reg;

  // Stage 2 registers
  reg [   INT_W*UNITS-1:0] r2_int_reg;
  reg [  FRAC_W*UNITS-1:0] r2_phase_reg;
  reg [         UNITS-1:0] r2_active_reg;
  reg [   INT_W*QUADS-1:0] r2_part_reg;

  // Stage 3 registers
  reg [   INT_W*UNITS-1:0] r3_int_reg;
  reg [  FRAC_W*UNITS-1:0] r3_phase_reg;
  reg [         UNITS-1:0] r3_active_reg;
  reg [         INT_W-1:0] r3_min_reg;
  reg                      r3_step_reg;

  // Offset stage registers
  reg [       5*UNITS-1:0] c_offset_reg;
  reg [         UNITS-1:0] c_over_reg;
  reg [  FRAC_W*UNITS-1:0] c_phase_reg;
  reg [WEIGHT_W*UNITS-1:0] c_weight_reg;
  reg [         UNITS-1:0] c_zero_reg;
  reg [         INT_W-1:0] c_min_reg;
  reg                      c_step_reg;

  // Beam unit registers
  reg [       5*UNITS-1:0] ln_offset_reg;
  reg [         UNITS-1:0] ln_over_reg;
  reg [  FRAC_W*UNITS-1:0] ln_phase_reg;
  reg [WEIGHT_W*UNITS-1:0] ln_weight_reg;
  reg [         UNITS-1:0] ln_zero_reg;

  // Inactive pairs take the largest value, so they never set the base
  reg [  INT_W*HALVES-1:0] half_next;
  reg [   INT_W*QUADS-1:0] quad_next;
  reg [         INT_W-1:0] lane_min;

  always @(*) begin : pair_minimum
    integer h;
    reg [INT_W-1:0] first;
    reg [INT_W-1:0] second;

    for (h = 0; h < HALVES; h = h + 1) begin
      first = in_active[2*h] ? in_delay[2*h*DELAY_W+FRAC_W+:INT_W] : NO_PAIR;
      second = in_active[2*h+1] ? in_delay[(2*h+1)*DELAY_W+FRAC_W+:INT_W] : NO_PAIR;
      half_next[h*INT_W+:INT_W] = min_of(first, second);
    end
  end

  always @(*) begin : quad_minimum
    integer q;

    for (q = 0; q < QUADS; q = q + 1) begin
      quad_next[q*INT_W+:INT_W] =
          min_of(r1_part_reg[2*q*INT_W+:INT_W], r1_part_reg[(2*q+1)*INT_W+:INT_W]);
    end
  end

  always @(*) begin : lane_minimum
    integer q;

    lane_min = r2_part_reg[0+:INT_W];
    for (q = 1; q < QUADS; q = q + 1) begin
      lane_min = min_of(lane_min, r2_part_reg[q*INT_W+:INT_W]);
    end
  end

  always @(posedge clk) begin : stage_one
    integer u;

    if (r1_load) begin
      for (u = 0; u < UNITS; u = u + 1) begin
        r1_int_reg[u*INT_W+:INT_W]     <= in_delay[u*DELAY_W+FRAC_W+:INT_W];
        r1_phase_reg[u*FRAC_W+:FRAC_W] <= in_delay[u*DELAY_W+:FRAC_W];
      end
      r1_active_reg <= in_active;
      r1_part_reg   <= half_next;
    end
  end

  always @(posedge clk) begin
    if (r2_load) begin
      r2_int_reg    <= r1_int_reg;
      r2_phase_reg  <= r1_phase_reg;
      r2_active_reg <= r1_active_reg;
      r2_part_reg   <= quad_next;
    end
  end

  // The step is 0 or 1 because no delay moves more than one sample per output
  always @(posedge clk) begin
    if (r3_load) begin
      r3_int_reg    <= r2_int_reg;
      r3_phase_reg  <= r2_phase_reg;
      r3_active_reg <= r2_active_reg;
      r3_min_reg    <= lane_min;
      r3_step_reg   <= !r2_first && (lane_min != r3_min_reg);
    end
  end

  // Tap offsets against the base
  reg [5*UNITS-1:0] offset_next;
  reg [  UNITS-1:0] over_next;

  always @(*) begin : tap_offsets
    integer u;
    reg [INT_W-1:0] distance;
    reg over;

    for (u = 0; u < UNITS; u = u + 1) begin
      distance = r3_int_reg[u*INT_W+:INT_W] - r3_min_reg;
      over = r3_active_reg[u] && (distance > MAX_OFFSET);
      over_next[u] = over;
      offset_next[u*5+:5] = (r3_active_reg[u] && !over) ? distance[4:0] : 5'd0;
    end
  end

  always @(posedge clk) begin
    if (c_load) begin
      c_offset_reg <= offset_next;
      c_over_reg   <= over_next;
      c_phase_reg  <= r3_phase_reg;
      c_weight_reg <= ac_weight;
      c_zero_reg   <= ac_zero | ~r3_active_reg;
      c_min_reg    <= r3_min_reg;
      c_step_reg   <= r3_step_reg;
    end
  end

  always @(posedge clk) begin
    if (ln_load) begin
      ln_offset_reg <= c_offset_reg;
      ln_over_reg   <= c_over_reg;
      ln_phase_reg  <= c_phase_reg;
      ln_weight_reg <= c_weight_reg;
      ln_zero_reg   <= c_zero_reg;
    end
  end

  assign r3_step   = r3_step_reg;
  assign c_step    = c_step_reg;
  assign c_min     = c_min_reg;
  assign ln_offset = ln_offset_reg;
  assign ln_over   = ln_over_reg;
  assign ln_phase  = ln_phase_reg;
  assign ln_weight = ln_weight_reg;
  assign ln_zero   = ln_zero_reg;

endmodule
