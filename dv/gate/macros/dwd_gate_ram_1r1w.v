// Simulation model of the platform's 1R1W register-file macros, both ports
// on one clock. A read of the word being written returns the old word, and
// read data is unknown after a cycle without a read.
module dwd_gate_ram_1r1w #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
