// Write queue of a staging bank. A flop FIFO of addressed words that also
// tells whether any queued word has a given address, so a read of that
// address can wait for it.
module dwd_dma_queue #(
    parameter integer ADDR_W = 10,
    parameter integer DEPTH  = 2,
    parameter integer PTR_W  = 1
) (
    input wire clk,
    input wire rst_n,

    input  wire              s_valid,
    output wire              s_ready,
    output wire              s_room_two,
    input  wire [ADDR_W-1:0] s_addr,
    input  wire [     255:0] s_data,

    output wire              m_valid,
    input  wire              m_ready,
    output wire [ADDR_W-1:0] m_addr,
    output wire [     255:0] m_data,

    input  wire [ADDR_W-1:0] probe_addr,
    output reg               probe_hit
);

  reg     [ADDR_W-1:0] addr_reg                  [0:DEPTH-1];
  reg     [     255:0] data_reg                  [0:DEPTH-1];
  reg     [ DEPTH-1:0] full_reg;
  reg     [ PTR_W-1:0] read_ptr_reg;
  reg     [ PTR_W-1:0] write_ptr_reg;
  integer              entry;

  wire                 push = s_valid && s_ready;
  wire                 pop = m_valid && m_ready;

  assign s_ready = !full_reg[write_ptr_reg];
  assign s_room_two = !full_reg[write_ptr_reg] && !full_reg[write_ptr_reg+1'b1];
  assign m_valid = full_reg[read_ptr_reg];
  assign m_addr = addr_reg[read_ptr_reg];
  assign m_data = data_reg[read_ptr_reg];

  always @(*) begin
    probe_hit = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (full_reg[entry] && (addr_reg[entry] == probe_addr)) begin
        probe_hit = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      addr_reg[write_ptr_reg] <= s_addr;
      data_reg[write_ptr_reg] <= s_data;
    end
  end

  // DEPTH is a power of two, so the pointers wrap by themselves
  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg      <= {DEPTH{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (push) begin
        full_reg[write_ptr_reg] <= 1'b1;
        write_ptr_reg           <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        full_reg[read_ptr_reg] <= 1'b0;
        read_ptr_reg           <= read_ptr_reg + 1'b1;
      end
    end
  end

endmodule
