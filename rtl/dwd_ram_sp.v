// Single-port RAM wrapper
//
// Synthesis maps arrays above 4,096 bits to the platform's one-port macros,
// which have no write mask, so callers write whole words. The behavioural
// array below is what the simulator runs.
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

endmodule
