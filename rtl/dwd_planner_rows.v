// Anchor rows of the block planner. The near codes that the pool returns for
// each lane are gathered into a row, which is written to the row memory with
// the block's last lane and read back into the row registers before the block
// is offered to the steppers.
module dwd_planner_rows #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // Near codes from the pool
    input wire               near_valid,
    input wire [        1:0] near_tag,
    input wire [        3:0] near_lane,
    input wire [7*UNITS-1:0] near_codes,

    // Contexts
    input wire [1:0] tag_reg,
    input wire [1:0] next_tag_reg,
    input wire       event_active,
    input wire       next_busy,
    input wire       intake,
    input wire       promote,
    input wire       block_state,
    input wire       blk_valid,
    input wire       blk_ready,

    // Row of the block
    output reg [7*LANES*UNITS-1:0] codes_reg,
    output reg [      5*LANES-1:0] lane_last_reg,
    output reg [              4:0] block_last_reg,
    output reg                     near_loaded_reg
);

  `include "dwd_defs.vh"
  `include "dwd_build.vh"
  `include "dwd_focus_anchors.vh"

  localparam integer NEAR_DEPTH = 4 * GROUPS_MAX;
  localparam integer NEAR_ADDR_W = GROUP_W + 2;
  localparam [3:0] LAST_LANE = LANES[3:0] - 4'd1;
  localparam integer PAIRS_ALL = LANES * UNITS;
  localparam integer ROW_W = 7 * PAIRS_ALL + 5 * LANES + 5;
  localparam [4:0] NORMAL_LAST = 5'd2;
  localparam [6:0] TILE_INDEX = 7'd64;

  integer u;

  // Anchor rows, one per block in walk order. The next event's hold pass
  // writes the rows of its tile 0 into its own half of the row memory, and
  // the round at 64 of every block writes the row of the same (pass, group)
  // on the next tile. A row is complete with its last lane, and each half
  // holds the rows of up to one tile ahead. Each context assembles its rows
  // in its own half of the row registers, because their rounds interleave.
  // The halves swap when the next event becomes the current one.
  reg [7*PAIRS_ALL-1:0] row_codes_reg[0:1];
  reg [5*LANES-1:0] row_last_reg[0:1];
  reg [4:0] row_block_last_reg[0:1];
  reg [NEAR_ADDR_W:0] rows_done_reg;
  reg [NEAR_ADDR_W:0] rows_used_reg;
  reg [NEAR_ADDR_W:0] next_rows_done_reg;
  reg half_reg;
  reg near_read_reg;
  reg [7*PAIRS_ALL-1:0] codes_next;
  reg [5*LANES-1:0] row_last_next;
  reg [4:0] lane_last;
  reg [4:0] code_last;
  wire [ROW_W-1:0] row_data;
  wire near_current = (near_tag == tag_reg) && event_active;
  wire near_next = (near_tag == next_tag_reg) && next_busy;
  wire near_take = near_valid && (near_current || near_next);
  wire near_half = near_current ? half_reg : !half_reg;
  wire row_write = near_take && (near_lane == LAST_LANE);
  wire row_write_next = row_write && !near_current;
  wire near_read = block_state && !near_loaded_reg && !near_read_reg &&
      (rows_done_reg != rows_used_reg);
  wire block_take = block_state && blk_valid && blk_ready;
  wire row_first = (near_lane == 4'd0);
  wire [NEAR_ADDR_W:0] row_address = near_current ? {half_reg, rows_done_reg[NEAR_ADDR_W-1:0]} :
      {!half_reg, next_rows_done_reg[NEAR_ADDR_W-1:0]};
  integer lane_index;

  // A near pair takes part up to round count + 1
  always @* begin
    codes_next = row_codes_reg[near_half];
    row_last_next = row_last_reg[near_half];
    lane_last = NORMAL_LAST;
    for (u = 0; u < UNITS; u = u + 1) begin
      code_last = (near_codes[7*u+:7] > TILE_INDEX) ? NORMAL_LAST :
          anchor_count(near_codes[7*u+:7]) + 5'd1;
      if (code_last > lane_last) begin
        lane_last = code_last;
      end
    end
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      if (near_lane[LANE_W-1:0] == lane_index[LANE_W-1:0]) begin
        codes_next[7*UNITS*lane_index+:7*UNITS] = near_codes;
        row_last_next[5*lane_index+:5] = lane_last;
      end
    end
  end

  wire [4:0] block_last_prior = row_first ? NORMAL_LAST : row_block_last_reg[near_half];
  wire [4:0] block_last_next = (lane_last > block_last_prior) ? lane_last : block_last_prior;

  always @(posedge clk) begin
    if (near_take) begin
      row_codes_reg[near_half]      <= codes_next;
      row_last_reg[near_half]       <= row_last_next;
      row_block_last_reg[near_half] <= block_last_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_done_reg      <= {(NEAR_ADDR_W + 1) {1'b0}};
      rows_used_reg      <= {(NEAR_ADDR_W + 1) {1'b0}};
      next_rows_done_reg <= {(NEAR_ADDR_W + 1) {1'b0}};
      half_reg           <= 1'b0;
      near_read_reg      <= 1'b0;
      near_loaded_reg    <= 1'b0;
    end else begin
      near_read_reg <= near_read;
      if (intake) begin
        next_rows_done_reg <= {(NEAR_ADDR_W + 1) {1'b0}};
      end else if (row_write_next) begin
        next_rows_done_reg <= next_rows_done_reg + 1'b1;
      end
      if (promote) begin
        half_reg      <= !half_reg;
        rows_done_reg <= next_rows_done_reg + {{NEAR_ADDR_W{1'b0}}, row_write_next};
        rows_used_reg <= {(NEAR_ADDR_W + 1) {1'b0}};
      end else begin
        if (row_write && near_current) begin
          rows_done_reg <= rows_done_reg + 1'b1;
        end
        if (near_read) begin
          rows_used_reg <= rows_used_reg + 1'b1;
        end
      end
      if (near_read_reg) begin
        near_loaded_reg <= 1'b1;
      end else if (block_take || !block_state) begin
        near_loaded_reg <= 1'b0;
      end
    end
  end

  dwd_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (2 * NEAR_DEPTH),
      .ADDR_W(NEAR_ADDR_W + 1)
  ) u_rows (
      .clk    (clk),
      .rd_en  (near_read),
      .rd_addr({half_reg, rows_used_reg[NEAR_ADDR_W-1:0]}),
      .rd_data(row_data),
      .wr_en  (row_write),
      .wr_addr(row_address),
      .wr_data({block_last_next, row_last_next, codes_next})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_last_reg  <= {LANES{NORMAL_LAST}};
      block_last_reg <= NORMAL_LAST;
    end else if (near_read_reg) begin
      {block_last_reg, lane_last_reg, codes_reg} <= row_data;
    end
  end

endmodule
