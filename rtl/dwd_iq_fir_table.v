// IQ FIR coefficient table, two banks of 16 taps in flops, shared by every unit

`include "dwd_defs.vh"

module dwd_iq_fir_table (
    input wire clk,
    input wire rst_n,

    // Table bus, of which only this table's address and data bits are decoded
    // verilator lint_off UNUSEDSIGNAL
    input  wire                         tbl_valid,
    input  wire [                  2:0] tbl_table,
    input  wire                         tbl_bank,
    input  wire [`DWD_TABLE_ADDR_W-1:0] tbl_addr,
    input  wire                         tbl_write,
    input  wire [                 31:0] tbl_wdata,
    // verilator lint_on UNUSEDSIGNAL
    output wire                         tbl_ready_iq,
    output wire [                 31:0] tbl_rdata_iq,

    // Both banks, bank b tap k at [16*(16*b + k) +: 16]
    output wire [2*`DWD_IQ_TAPS*`DWD_COEF_W-1:0] iq_coef
);

  localparam integer TAPS = `DWD_IQ_TAPS;
  localparam integer COEF_W = `DWD_COEF_W;

  reg  [COEF_W-1:0] coef_mem     [0:2*TAPS-1];
  reg               ready_reg;
  reg  [      31:0] rdata_reg;

  wire              access;
  wire [       4:0] access_index;

  // Table bus, answered one cycle after the request
  assign access       = tbl_valid && (tbl_table == `DWD_TABLE_IQ_FIR) && !ready_reg;
  assign access_index = {tbl_bank, tbl_addr[3:0]};

  always @(posedge clk) begin
    if (access && tbl_write) begin
      coef_mem[access_index] <= tbl_wdata[COEF_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      rdata_reg <= 32'd0;
    end else begin
      ready_reg <= access;
      if (access && !tbl_write) begin
        rdata_reg <= {16'd0, coef_mem[access_index]};
      end
    end
  end

  assign tbl_ready_iq = ready_reg;
  assign tbl_rdata_iq = rdata_reg;

  genvar word;
  generate
    for (word = 0; word < 2 * TAPS; word = word + 1) begin : g_word
      assign iq_coef[COEF_W*word+:COEF_W] = coef_mem[word];
    end
  endgenerate

endmodule
