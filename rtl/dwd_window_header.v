// Header intake of the window bank. The lane minima of a header's first
// delays are scanned two units per cycle while the header is offered, and
// give the base plus group phase of each lane's first window. A header that
// is withdrawn during the scan sends the scan back to its start.

`include "dwd_defs.vh"

module dwd_window_header #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // Header offered and taken by the bank
    input  wire                                offer,
    input  wire                                take,
    output wire                                done,
    input  wire [                         1:0] phase,
    // Only the integer part of the first delays sets the window base
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`DWD_DELAY_W*LANES*UNITS-1:0] first_delay,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [             LANES*UNITS-1:0] active,

    // First window of each lane
    output reg  [17*LANES-1:0] start,
    output reg  [   LANES-1:0] lanes
);

  `include "dwd_build.vh"

  localparam integer DELAY_W = `DWD_DELAY_W;
  localparam integer FRAC_W = `DWD_DELAY_FRAC_W;
  localparam integer INT_W = `DWD_DELAY_INT_W;
  // Scan steps of two units each
  localparam integer STEP_W = UNIT_W - 1;

  localparam [1:0] HDR_IDLE = 2'd0;
  localparam [1:0] HDR_SCAN = 2'd1;
  localparam [1:0] HDR_DONE = 2'd2;

  reg  [            1:0] hdr_state_reg;
  reg  [     STEP_W-1:0] hdr_step_reg;
  reg  [INT_W*LANES-1:0] hdr_min_reg;

  wire [     UNIT_W-1:0] hdr_even_unit = {hdr_step_reg, 1'b0};
  wire [     UNIT_W-1:0] hdr_odd_unit = {hdr_step_reg, 1'b1};

  assign done = (hdr_state_reg == HDR_DONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_state_reg <= HDR_IDLE;
      hdr_step_reg  <= {STEP_W{1'b0}};
    end else begin
      case (hdr_state_reg)
        HDR_IDLE: begin
          if (offer) begin
            hdr_state_reg <= HDR_SCAN;
            hdr_step_reg  <= {STEP_W{1'b0}};
          end
        end
        HDR_SCAN: begin
          if (!offer) hdr_state_reg <= HDR_IDLE;
          else if (&hdr_step_reg) hdr_state_reg <= HDR_DONE;
          hdr_step_reg <= hdr_step_reg + 1'b1;
        end
        default: begin
          if (take || !offer) hdr_state_reg <= HDR_IDLE;
        end
      endcase
    end
  end

  // Lane minima
  reg [  INT_W*LANES-1:0] hdr_min_next;
  reg [        INT_W-1:0] hdr_even;
  reg [        INT_W-1:0] hdr_odd;
  reg [        INT_W-1:0] hdr_value;
  reg [        UNITS-1:0] hdr_lane_active;
  reg [DELAY_W*UNITS-1:0] hdr_lane_delay;

  always @(*) begin : scan_minimum
    integer j;

    for (j = 0; j < LANES; j = j + 1) begin
      hdr_lane_active = active[j*UNITS+:UNITS];
      hdr_lane_delay = first_delay[j*UNITS*DELAY_W+:UNITS*DELAY_W];
      hdr_even = hdr_lane_active[hdr_even_unit] ?
          hdr_lane_delay[hdr_even_unit*DELAY_W+FRAC_W+:INT_W] : {INT_W{1'b1}};
      hdr_odd = hdr_lane_active[hdr_odd_unit] ?
          hdr_lane_delay[hdr_odd_unit*DELAY_W+FRAC_W+:INT_W] : {INT_W{1'b1}};
      hdr_value = (hdr_odd < hdr_even) ? hdr_odd : hdr_even;
      if (hdr_step_reg == 0 || hdr_value < hdr_min_reg[j*INT_W+:INT_W]) begin
        hdr_min_next[j*INT_W+:INT_W] = hdr_value;
      end else begin
        hdr_min_next[j*INT_W+:INT_W] = hdr_min_reg[j*INT_W+:INT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (hdr_state_reg == HDR_SCAN) hdr_min_reg <= hdr_min_next;
  end

  // Base plus group phase of each lane's first window
  always @(*) begin : first_windows
    integer j;

    for (j = 0; j < LANES; j = j + 1) begin
      start[j*17+:17] = {1'b0, hdr_min_reg[j*INT_W+:INT_W]} - 17'd3 + {15'd0, phase};
      lanes[j] = |active[j*UNITS+:UNITS];
    end
  end

endmodule
