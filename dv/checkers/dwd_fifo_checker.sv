// FIFO invariants against a shadow queue, bound into every dwd_fifo
module dwd_fifo_checker #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 4,
    parameter integer LEVEL_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [LEVEL_W-1:0] level
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // every word accepted and not yet taken, oldest first
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (pop && (shadow.size() > 0)) void'(shadow.pop_front());
      if (push) shadow.push_back(s_data);
    end
  end

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(level) < DEPTH)
  else $error("push into a full FIFO of depth %0d", DEPTH);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> level != '0)
  else $error("pop from an empty FIFO");

  level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= DEPTH)
  else $error("FIFO level %0d above depth %0d", level, DEPTH);

  level_matches_contents :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) == shadow.size())
  else $error("FIFO level %0d, %0d words held", level, shadow.size());

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (shadow.size() > 0))
  else $error("FIFO output valid does not match its contents");

  // X bits go through unchanged, so the compare is four-state
  data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && (shadow.size() > 0) |-> m_data === shadow[0])
  else $error("FIFO word out of order or changed");

endmodule

bind dwd_fifo dwd_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
