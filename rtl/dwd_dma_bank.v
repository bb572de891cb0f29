// One staging bank of the DMA, a 256-bit single-port RAM with a short queue
// for each of its users. Read-back words take the port first, because the
// read data channel cannot be stalled, then send reads, then new words. A
// read waits while a queued write holds its address, and its word goes to a
// return queue that the sender keeps from overflowing by counting its reads.
module dwd_dma_bank #(
    parameter integer ADDR_W       = 10,
    parameter integer NEW_DEPTH    = 2,
    parameter integer RETURN_DEPTH = 2
) (
    input wire clk,
    input wire rst_n,

    // new words
    input  wire              new_valid,
    output wire              new_room_two,
    input  wire [ADDR_W-1:0] new_addr,
    input  wire [     255:0] new_data,

    // read-back words, never refused
    input wire              old_valid,
    input wire [ADDR_W-1:0] old_addr,
    input wire [     255:0] old_data,

    // send reads
    input wire              read_valid,
    input wire [ADDR_W-1:0] read_addr,

    // read words in request order
    output wire         return_valid,
    input  wire         return_pop,
    output wire [255:0] return_data
);

  localparam integer OLD_DEPTH = 2;
  localparam integer NEW_PTR_W = (NEW_DEPTH <= 2) ? 1 : (NEW_DEPTH <= 4) ? 2 : 3;

  wire              new_queued;
  wire [ADDR_W-1:0] new_head_addr;
  wire [     255:0] new_head_data;
  wire              new_holds;
  wire              old_queued;
  wire [ADDR_W-1:0] old_head_addr;
  wire [     255:0] old_head_data;
  wire              old_holds;
  wire              read_queued;
  wire [ADDR_W-1:0] read_head;
  wire              serve_old;
  wire              serve_read;
  wire              serve_new;

  // queues
  dwd_dma_queue #(
      .ADDR_W(ADDR_W),
      .DEPTH (NEW_DEPTH),
      .PTR_W (NEW_PTR_W)
  ) u_new_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (new_valid),
      .s_ready   (),
      .s_room_two(new_room_two),
      .s_addr    (new_addr),
      .s_data    (new_data),
      .m_valid   (new_queued),
      .m_ready   (serve_new),
      .m_addr    (new_head_addr),
      .m_data    (new_head_data),
      .probe_addr(read_head),
      .probe_hit (new_holds)
  );

  dwd_dma_queue #(
      .ADDR_W(ADDR_W),
      .DEPTH (OLD_DEPTH),
      .PTR_W (1)
  ) u_old_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (old_valid),
      .s_ready   (),
      .s_room_two(),
      .s_addr    (old_addr),
      .s_data    (old_data),
      .m_valid   (old_queued),
      .m_ready   (serve_old),
      .m_addr    (old_head_addr),
      .m_data    (old_head_data),
      .probe_addr(read_head),
      .probe_hit (old_holds)
  );

  dwd_fifo #(
      .WIDTH  (ADDR_W),
      .DEPTH  (RETURN_DEPTH),
      .LEVEL_W(3)
  ) u_read_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_valid),
      .s_ready(),
      .s_data (read_addr),
      .m_valid(read_queued),
      .m_ready(serve_read),
      .m_data (read_head),
      .level  ()
  );

  // port arbitration
  assign serve_old  = old_queued;
  assign serve_read = !old_queued && read_queued && !new_holds && !old_holds;
  assign serve_new  = !old_queued && !serve_read && new_queued;

  wire              ram_write = serve_old || serve_new;
  wire [ADDR_W-1:0] ram_addr = serve_old ? old_head_addr : serve_read ? read_head : new_head_addr;
  wire [     255:0] ram_wdata = serve_old ? old_head_data : new_head_data;
  wire [     255:0] ram_rdata;

  dwd_ram_sp #(
      .WIDTH (256),
      .DEPTH (1 << ADDR_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (serve_old || serve_read || serve_new),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read data one cycle after its read
  reg read_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_done_reg <= 1'b0;
    end else begin
      read_done_reg <= serve_read;
    end
  end

  dwd_fifo #(
      .WIDTH  (256),
      .DEPTH  (RETURN_DEPTH),
      .LEVEL_W(3)
  ) u_return_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_done_reg),
      .s_ready(),
      .s_data (ram_rdata),
      .m_valid(return_valid),
      .m_ready(return_pop),
      .m_data (return_data),
      .level  ()
  );

endmodule
