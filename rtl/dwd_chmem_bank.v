// One lane of the channel memory: its single-port bank, with writes taking
// the port and refill reads answered three cycles after acceptance.

`include "dwd_defs.vh"

module dwd_chmem_bank #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                                   write_valid,
    input wire [((LANES == 16) ? 13 : 12) - 1:0] write_address,
    input wire [                `DWD_WORD_W-1:0] write_data,

    input wire                                   read_valid,
    input wire [((LANES == 16) ? 13 : 12) - 1:0] read_address,
    input wire [                            1:0] read_status,

    output reg                   rs_valid,
    output reg [`DWD_WORD_W-1:0] rs_data,
    output reg [            1:0] rs_status
);

  `include "dwd_build.vh"

  localparam integer WORD_W = `DWD_WORD_W;

  reg                    issue_reg;
  reg  [BANK_ADDR_W-1:0] issue_address_reg;
  reg  [            1:0] issue_status_reg;
  reg                    return_reg;
  reg  [            1:0] return_status_reg;
  wire [     WORD_W-1:0] ram_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg  <= 1'b0;
      return_reg <= 1'b0;
      rs_valid   <= 1'b0;
    end else begin
      issue_reg  <= read_valid;
      return_reg <= issue_reg;
      rs_valid   <= return_reg;
    end
  end

  always @(posedge clk) begin
    issue_address_reg <= read_address;
    issue_status_reg  <= read_status;
    return_status_reg <= issue_status_reg;
    rs_status         <= return_status_reg;
    rs_data           <= (return_status_reg == `DWD_RD_ARRIVED) ? ram_data : {WORD_W{1'b0}};
  end

  dwd_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_WORDS),
      .ADDR_W(BANK_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (write_valid || issue_reg),
      .we   (write_valid),
      .addr (write_valid ? write_address : issue_address_reg),
      .wdata(write_data),
      .rdata(ram_data)
  );

endmodule
