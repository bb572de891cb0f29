// IQ demodulator streams and output FIFO, bound into every dwd_iq_demod
`include "dwd_defs.vh"

module dwd_iq_demod_checker #(
    parameter integer UNITS = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          drop_valid,
    input logic [                   1:0] drop_tag,
    input logic                          s_sm_valid,
    input logic                          s_sm_ready,
    input logic [                   1:0] s_sm_tag,
    input logic                          m_ot_valid,
    input logic                          m_ot_ready,
    input logic [                   1:0] m_ot_tag,
    input logic [`DWD_BEAM_W(UNITS)-1:0] m_ot_beam,
    input logic [                  13:0] m_ot_sample,
    input logic                          m_ot_line_last,
    input logic [                  63:0] m_ot_data,
    input logic                          push,
    input logic [                   4:0] level_reg,
    input logic [                   4:0] outstanding_reg
);

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  wire ot_dropped = drop_valid && (drop_tag == m_ot_tag);

  ot_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ot_valid && !m_ot_ready && !ot_dropped |=> m_ot_valid);

  ot_payload_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_ot_valid && !m_ot_ready && !ot_dropped |=>
      $stable(
      {m_ot_tag, m_ot_beam, m_ot_sample, m_ot_line_last, m_ot_data}
  ));

  // Results are 24-bit values sign-extended to 32
  ot_data_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ot_valid |-> (m_ot_data[31:23] == {9{m_ot_data[23]}}) &&
      (m_ot_data[63:55] == {9{m_ot_data[55]}}));

  // The credit count covers the FIFO, so a push always finds room
  fifo_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level_reg < 5'd16);

  credits_cover_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_reg <= outstanding_reg && outstanding_reg <= 5'd16);

endmodule

bind dwd_iq_demod dwd_iq_demod_checker #(
    .UNITS(UNITS)
) u_iq_demod_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .drop_valid     (drop_valid),
    .drop_tag       (drop_tag),
    .s_sm_valid     (s_sm_valid),
    .s_sm_ready     (s_sm_ready),
    .s_sm_tag       (s_sm_tag),
    .m_ot_valid     (m_ot_valid),
    .m_ot_ready     (m_ot_ready),
    .m_ot_tag       (m_ot_tag),
    .m_ot_beam      (m_ot_beam),
    .m_ot_sample    (m_ot_sample),
    .m_ot_line_last (m_ot_line_last),
    .m_ot_data      (m_ot_data),
    .push           (push),
    .level_reg      (level_reg),
    .outstanding_reg(outstanding_reg)
);
