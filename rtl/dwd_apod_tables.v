// Element words 2 and 3, the window table and the transmit window of the
// apodization generator, with their side of the table bus. The planner reads
// one element per cycle and three window positions (two entries each) per
// pair pipeline and cycle, and the transmit weight one position per cycle.
// Table reads of the element and transmit window RAMs wait while the planner
// reads them, because both share the read port.

`include "dwd_defs.vh"

module dwd_apod_tables #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8,
    parameter integer WAYS  = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Table bus
    input  wire                             tbl_valid,
    input  wire [                      2:0] tbl_table,
    input  wire                             tbl_bank,
    input  wire [    `DWD_TABLE_ADDR_W-1:0] tbl_addr,
    input  wire                             tbl_write,
    input  wire [                     31:0] tbl_wdata,
    output wire                             tbl_ready_apod,
    output wire [                     31:0] tbl_rdata_apod,
    // Element reads of the planner
    input  wire                             element_rd_plan,
    input  wire [((LANES == 16) ? 8 : 6):0] element_rd_index,
    output wire [                     19:0] element_x,
    output wire [                     19:0] element_z,
    output wire [                     19:0] element_a,
    output wire [                     31:0] element_normal,
    // Window reads of the pair pipelines
    input  wire                             window_bank,
    input  wire [             WAYS*3*8-1:0] window_index,
    output reg  [            WAYS*3*16-1:0] window_low,
    output reg  [            WAYS*3*16-1:0] window_high,
    // Transmit window reads, even and odd entries around a position
    input  wire                             tx_rd_en,
    input  wire                             tx_rd_bank,
    input  wire [                      7:0] tx_rd_index,
    output wire [                     15:0] tx_even,
    output wire [                     15:0] tx_odd
);

  `include "dwd_build.vh"

  localparam integer ELEMENT_ADDR_W = CHANNEL_W + 1;
  localparam integer ELEMENTS = 2 * CHANNELS_MAX;
  localparam integer WINDOW_PORTS = 3 * WAYS;
  localparam integer WINDOW_HALF = `DWD_APOD_WINDOW_ENTRIES / 2;

  // Bus decode, bank in the top address bit
  wire table_element = tbl_valid && (tbl_table == `DWD_TABLE_ELEMENT);
  wire table_window = tbl_valid && (tbl_table == `DWD_TABLE_WINDOW);
  wire table_tx = tbl_valid && (tbl_table == `DWD_TABLE_TX_WINDOW);
  wire [ELEMENT_ADDR_W-1:0] table_element_addr = {tbl_bank, tbl_addr[CHANNEL_W+1:2]};

  reg table_ready_reg;
  reg table_read_reg;
  reg table_read_word_reg;
  reg table_tx_read_reg;
  reg [31:0] table_rdata_reg;

  // Words 0 and 1 are stored here too, but the focusing generator answers them
  wire table_mine = (table_element && tbl_addr[1]) || table_window || table_tx;
  wire table_start = table_mine && !table_ready_reg && !table_read_reg && !table_tx_read_reg
      && (tbl_write || table_window || (table_element && !element_rd_plan) || (table_tx && !tx_rd_en));
  wire element_read = table_start && table_element && !tbl_write;
  wire tx_read = table_start && table_tx && !tbl_write;
  wire [ELEMENT_ADDR_W-1:0] element_rd_addr = element_rd_plan ? element_rd_index : table_element_addr;
  wire element_rd_en = element_rd_plan || element_read;

  // Element RAMs, one per word
  dwd_ram_1r1w #(
      .WIDTH (20),
      .DEPTH (ELEMENTS),
      .ADDR_W(ELEMENT_ADDR_W)
  ) element_x_ram (
      .clk(clk),
      .rd_en(element_rd_en),
      .rd_addr(element_rd_addr),
      .rd_data(element_x),
      .wr_en(table_element && tbl_write && tbl_addr[1:0] == 2'd0),
      .wr_addr(table_element_addr),
      .wr_data(tbl_wdata[19:0])
  );

  dwd_ram_1r1w #(
      .WIDTH (20),
      .DEPTH (ELEMENTS),
      .ADDR_W(ELEMENT_ADDR_W)
  ) element_z_ram (
      .clk(clk),
      .rd_en(element_rd_en),
      .rd_addr(element_rd_addr),
      .rd_data(element_z),
      .wr_en(table_element && tbl_write && tbl_addr[1:0] == 2'd1),
      .wr_addr(table_element_addr),
      .wr_data(tbl_wdata[19:0])
  );

  dwd_ram_1r1w #(
      .WIDTH (20),
      .DEPTH (ELEMENTS),
      .ADDR_W(ELEMENT_ADDR_W)
  ) element_a_ram (
      .clk(clk),
      .rd_en(element_rd_en),
      .rd_addr(element_rd_addr),
      .rd_data(element_a),
      .wr_en(table_start && table_element && tbl_write && tbl_addr[1:0] == 2'd2),
      .wr_addr(table_element_addr),
      .wr_data(tbl_wdata[19:0])
  );

  dwd_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (ELEMENTS),
      .ADDR_W(ELEMENT_ADDR_W)
  ) element_n_ram (
      .clk(clk),
      .rd_en(element_rd_en),
      .rd_addr(element_rd_addr),
      .rd_data(element_normal),
      .wr_en(table_start && table_element && tbl_write && tbl_addr[1:0] == 2'd3),
      .wr_addr(table_element_addr),
      .wr_data(tbl_wdata)
  );

  // Window table in flops, read by every anchor evaluation every cycle. Even
  // and odd entries are held apart, so that the two neighbours of a position
  // come from one read of each half, which halves the read multiplexers.
  reg [15:0] window_even_reg[0:2*WINDOW_HALF-1];
  reg [15:0] window_odd_reg [0:2*WINDOW_HALF-1];

  always @(posedge clk) begin
    if (table_start && table_window && tbl_write) begin
      if (tbl_addr[0]) begin
        window_odd_reg[{tbl_bank, tbl_addr[7:1]}] <= tbl_wdata[15:0];
      end else begin
        window_even_reg[{tbl_bank, tbl_addr[7:1]}] <= tbl_wdata[15:0];
      end
    end
  end

  integer port;
  reg [6:0] window_even_index;
  reg [15:0] window_even;
  reg [15:0] window_odd;
  always @* begin
    for (port = 0; port < WINDOW_PORTS; port = port + 1) begin
      window_even_index = window_index[port*8+1+:7] + {6'd0, window_index[port*8]};
      window_even = window_even_reg[{window_bank, window_even_index}];
      window_odd = window_odd_reg[{window_bank, window_index[port*8+1+:7]}];
      window_low[port*16+:16] = window_index[port*8] ? window_odd : window_even;
      window_high[port*16+:16] = window_index[port*8] ? window_even : window_odd;
    end
  end

  // Transmit window, even and odd entries apart like the window table so that
  // both neighbours of a position come from one read. The even RAM is read
  // one entry up for an odd position.
  wire [6:0] tx_even_index = tx_rd_index[7:1] + {6'd0, tx_rd_index[0]};
  wire [7:0] tx_even_addr = tx_rd_en ? {tx_rd_bank, tx_even_index} : {tbl_bank, tbl_addr[7:1]};
  wire [7:0] tx_odd_addr = tx_rd_en ? {tx_rd_bank, tx_rd_index[7:1]} : {tbl_bank, tbl_addr[7:1]};
  wire tx_write = table_start && table_tx && tbl_write;

  dwd_ram_1r1w #(
      .WIDTH (16),
      .DEPTH (2 * WINDOW_HALF),
      .ADDR_W(8)
  ) tx_even_ram (
      .clk(clk),
      .rd_en(tx_rd_en || (tx_read && !tbl_addr[0])),
      .rd_addr(tx_even_addr),
      .rd_data(tx_even),
      .wr_en(tx_write && !tbl_addr[0]),
      .wr_addr({tbl_bank, tbl_addr[7:1]}),
      .wr_data(tbl_wdata[15:0])
  );

  dwd_ram_1r1w #(
      .WIDTH (16),
      .DEPTH (2 * WINDOW_HALF),
      .ADDR_W(8)
  ) tx_odd_ram (
      .clk(clk),
      .rd_en(tx_rd_en || (tx_read && tbl_addr[0])),
      .rd_addr(tx_odd_addr),
      .rd_data(tx_odd),
      .wr_en(tx_write && tbl_addr[0]),
      .wr_addr({tbl_bank, tbl_addr[7:1]}),
      .wr_data(tbl_wdata[15:0])
  );

  wire [15:0] table_window_word = tbl_addr[0] ? window_odd_reg[{tbl_bank, tbl_addr[7:1]}]
      : window_even_reg[{tbl_bank, tbl_addr[7:1]}];

  // Bus answers
  always @(posedge clk) begin
    if (!rst_n) begin
      table_ready_reg <= 1'b0;
      table_read_reg <= 1'b0;
      table_tx_read_reg <= 1'b0;
    end else begin
      table_ready_reg <= table_start && !element_read && !tx_read;
      table_read_reg <= element_read;
      table_tx_read_reg <= tx_read;
    end
  end

  always @(posedge clk) begin
    if (table_start) begin
      table_read_word_reg <= tbl_addr[0];
      table_rdata_reg <= tbl_write ? 32'd0 : {16'd0, table_window_word};
    end
  end

  assign tbl_ready_apod = table_ready_reg || table_read_reg || table_tx_read_reg;
  wire [31:0] table_answer = table_read_reg ?
      (table_read_word_reg ? element_normal : {12'd0, element_a}) : table_rdata_reg;

  assign tbl_rdata_apod = table_tx_read_reg ? {16'd0, table_read_word_reg ? tx_odd : tx_even} : table_answer;

endmodule
