// Flop FIFO, first word falls through
module dwd_fifo #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 4,
    parameter integer LEVEL_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [LEVEL_W-1:0] level
);

  localparam integer PTR_W = (DEPTH <= 2) ? 1 : (DEPTH <= 4) ? 2 : (DEPTH <= 8) ? 3 :
      (DEPTH <= 16) ? 4 : (DEPTH <= 32) ? 5 : (DEPTH <= 64) ? 6 : (DEPTH <= 128) ? 7 : 8;

  reg     [  WIDTH-1:0] storage        [0:DEPTH-1];
  reg     [  PTR_W-1:0] read_ptr_reg;
  reg     [  PTR_W-1:0] write_ptr_reg;
  reg     [LEVEL_W-1:0] level_reg;

  wire                  push;
  wire                  pop;
  wire    [  PTR_W-1:0] read_ptr_next;
  wire    [  PTR_W-1:0] write_ptr_next;

  assign s_ready = (level_reg != DEPTH[LEVEL_W-1:0]);
  assign m_valid = (level_reg != {LEVEL_W{1'b0}});
  assign m_data  = storage[read_ptr_reg];
  assign level   = level_reg;

  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // Pointer wrap for depths that are not a power of two
  assign read_ptr_next = (read_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} :
      read_ptr_reg + 1'b1;
  assign write_ptr_next = (write_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} :
      write_ptr_reg + 1'b1;

  always @(posedge clk) begin
    if (push) begin
      storage[write_ptr_reg] <= s_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg  <= {PTR_W{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      level_reg     <= {LEVEL_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_next;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_next;
      end
      if (push && !pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop && !push) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

endmodule
