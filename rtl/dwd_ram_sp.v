// Single-port RAM wrapper
//
// Simulation runs the behavioural array. With DWD_RAM_MACROS defined, as
// synthesis and layout do, an array above 4,096 bits is tiled from the
// platform's one-port macros instead. These have no write mask, so callers
// write whole words.
module dwd_ram_sp #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 512,
    parameter integer ADDR_W = 9
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef DWD_RAM_MACROS
  localparam integer FLOP_BITS_MAX = 4096;

  generate
    if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macros
      // 256-bit words go to the wide macro, others to deep or narrow ones
      localparam integer WIDE = (WIDTH == 256) ? 1 : 0;
      localparam integer TILE_DEPTH = (!WIDE && (DEPTH >= 2048)) ? 2048 : 256;
      localparam integer TILE_WIDTH = WIDE ? 256 : (DEPTH >= 2048) ? 39 : 32;
      localparam integer TILE_ADDR_W = (TILE_DEPTH == 2048) ? 11 : 8;
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer ROW_DATA_W = COLUMNS * TILE_WIDTH;
      localparam integer ROW_SLOTS = 1 << ROW_W;

      wire [   ROW_W+TILE_ADDR_W-1:0] full_addr;
      wire [               ROW_W-1:0] row;
      wire [         TILE_ADDR_W-1:0] tile_addr;
      wire [          ROW_DATA_W-1:0] padded_wdata;
      wire [ROW_SLOTS*ROW_DATA_W-1:0] tile_rdata;
      wire [               WIDTH-1:0] fresh_rdata;

      reg  [               ROW_W-1:0] read_row_reg;
      reg                             read_fresh_reg;
      reg  [               WIDTH-1:0] held_rdata_reg;

      assign full_addr = addr;
      assign row = full_addr[ROW_W+TILE_ADDR_W-1:TILE_ADDR_W];
      assign tile_addr = full_addr[TILE_ADDR_W-1:0];
      assign padded_wdata = wdata;

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          if (WIDE) begin : g_wide
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (en && (row == r)),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r*ROW_DATA_W+c*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 2048) begin : g_deep
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (en && (row == r)),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r*ROW_DATA_W+c*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_shallow
            fakeram7_256x32 u_tile (
                .clk    (clk),
                .ce_in  (en && (row == r)),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r*ROW_DATA_W+c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // Rows past the last macro read as zero
      if (ROW_SLOTS > ROWS) begin : g_spare_rows
        assign tile_rdata[ROW_SLOTS*ROW_DATA_W-1:ROWS*ROW_DATA_W] = {(ROW_SLOTS - ROWS) * ROW_DATA_W{1'b0}};
      end

      // Read data hold
      // The macros do not promise to hold read data while idle, so the last
      // read word is kept here to give the behaviour of the array below.
      always @(posedge clk) begin
        read_fresh_reg <= en && !we;
        if (en && !we) begin
          read_row_reg <= row;
        end
        if (read_fresh_reg) begin
          held_rdata_reg <= fresh_rdata;
        end
      end

      assign fresh_rdata = tile_rdata[read_row_reg*ROW_DATA_W+:WIDTH];
      assign rdata = read_fresh_reg ? fresh_rdata : held_rdata_reg;

    end else begin : g_array
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          memory[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          rdata_reg <= memory[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate
`else
  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en && we) begin
      memory[addr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (en && !we) begin
      rdata_reg <= memory[addr];
    end
  end

  assign rdata = rdata_reg;
`endif

endmodule
