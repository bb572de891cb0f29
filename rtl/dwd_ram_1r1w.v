// One-read one-write RAM wrapper
//
// Simulation runs the behavioural array. With DWD_RAM_MACROS defined, as
// synthesis and layout do, an array above 4,096 bits is tiled from the
// platform's register-file macros instead.
module dwd_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef DWD_RAM_MACROS
  localparam integer FLOP_BITS_MAX = 4096;

  generate
    if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macros
      localparam integer TILE_DEPTH = (DEPTH >= 128) ? 128 : (DEPTH > 32) ? 64 : 32;
      localparam integer TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
      localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer ROW_DATA_W = COLUMNS * TILE_WIDTH;
      localparam integer ROW_SLOTS = 1 << ROW_W;

      wire [   ROW_W+TILE_ADDR_W-1:0] full_rd_addr;
      wire [   ROW_W+TILE_ADDR_W-1:0] full_wr_addr;
      wire [               ROW_W-1:0] rd_row;
      wire [               ROW_W-1:0] wr_row;
      wire [         TILE_ADDR_W-1:0] tile_rd_addr;
      wire [         TILE_ADDR_W-1:0] tile_wr_addr;
      wire [          ROW_DATA_W-1:0] padded_wr_data;
      wire [ROW_SLOTS*ROW_DATA_W-1:0] tile_rd_data;
      wire [               WIDTH-1:0] fresh_rd_data;

      reg  [               ROW_W-1:0] read_row_reg;
      reg                             read_fresh_reg;
      reg  [               WIDTH-1:0] held_rd_data_reg;

      assign full_rd_addr = rd_addr;
      assign full_wr_addr = wr_addr;
      assign rd_row = full_rd_addr[ROW_W+TILE_ADDR_W-1:TILE_ADDR_W];
      assign wr_row = full_wr_addr[ROW_W+TILE_ADDR_W-1:TILE_ADDR_W];
      assign tile_rd_addr = full_rd_addr[TILE_ADDR_W-1:0];
      assign tile_wr_addr = full_wr_addr[TILE_ADDR_W-1:0];
      assign padded_wr_data = wr_data;

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          if (TILE_DEPTH == 128) begin : g_deep
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .ren_in   (rd_en && (rd_row == r)),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[r*ROW_DATA_W+c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_en && (wr_row == r)),
                .waddr_in (tile_wr_addr),
                .wdata_in (padded_wr_data[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else if (TILE_DEPTH == 64) begin : g_middle
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (rd_en && (rd_row == r)),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[r*ROW_DATA_W+c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_en && (wr_row == r)),
                .waddr_in (tile_wr_addr),
                .wdata_in (padded_wr_data[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else begin : g_shallow
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .ren_in   (rd_en && (rd_row == r)),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[r*ROW_DATA_W+c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_en && (wr_row == r)),
                .waddr_in (tile_wr_addr),
                .wdata_in (padded_wr_data[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        end
      end

      // Rows past the last macro read as zero
      if (ROW_SLOTS > ROWS) begin : g_spare_rows
        assign tile_rd_data[ROW_SLOTS*ROW_DATA_W-1:ROWS*ROW_DATA_W] = {(ROW_SLOTS - ROWS) * ROW_DATA_W{1'b0}};
      end

      // Read data hold
      // The macros do not promise to hold read data while idle, so the last
      // read word is kept here to give the behaviour of the array below.
      always @(posedge clk) begin
        read_fresh_reg <= rd_en;
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
        if (read_fresh_reg) begin
          held_rd_data_reg <= fresh_rd_data;
        end
      end

      assign fresh_rd_data = tile_rd_data[read_row_reg*ROW_DATA_W+:WIDTH];
      assign rd_data = read_fresh_reg ? fresh_rd_data : held_rd_data_reg;

    end else begin : g_array
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          memory[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= memory[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate
`else
  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      memory[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= memory[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;
`endif

endmodule
