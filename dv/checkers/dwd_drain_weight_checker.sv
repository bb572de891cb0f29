// Drain weight stage against its own model, bound into every dwd_drain_weight
`include "dwd_defs.vh"

module dwd_drain_weight_checker #(
    parameter integer UNITS = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           drop_valid,
    input logic [         `DWD_TAG_W-1:0] drop_tag,
    input logic                           s_sm_valid,
    input logic                           s_sm_ready,
    input logic [         `DWD_TAG_W-1:0] s_sm_tag,
    input logic [ `DWD_BEAM_W(UNITS)-1:0] s_sm_beam,
    input logic [`DWD_OUTPUT_INDEX_W-1:0] s_sm_sample,
    input logic                           s_sm_line_last,
    input logic [         `DWD_SUM_W-1:0] s_sm_data,
    input logic [      `DWD_WEIGHT_W-1:0] s_sm_tx_weight,
    input logic                           s_sm_virtual,
    input logic                           m_sm_valid,
    input logic                           m_sm_ready,
    input logic [         `DWD_TAG_W-1:0] m_sm_tag,
    input logic [ `DWD_BEAM_W(UNITS)-1:0] m_sm_beam,
    input logic [`DWD_OUTPUT_INDEX_W-1:0] m_sm_sample,
    input logic                           m_sm_line_last,
    input logic [         `DWD_SUM_W-1:0] m_sm_data
);

  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  typedef struct packed {
    logic [1:0]          tag;
    logic [BEAM_W-1:0]   beam;
    logic [13:0] sample;
    logic                line_last;
    logic                weighted;
    logic [27:0]         data;
  } item_t;

  // Rounded product in 64-bit integers
  function automatic logic [27:0] weighted_sum(input logic [27:0] sum, input logic [15:0] weight);
    longint product;
    product = longint'($signed(sum)) * longint'(weight);
    weighted_sum = 28'((product + 64'sd32768) >>> 16);
  endfunction

  item_t in_flight[$];
  item_t head;
  item_t taken;

  wire in_take = s_sm_valid && s_sm_ready && !(drop_valid && (drop_tag == s_sm_tag));
  wire out_take = m_sm_valid && m_sm_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight.delete();
    end else begin
      if (out_take) begin
        if (in_flight.size() == 0) begin
          $error("drain weight: output of tag %0d sample %0d with nothing taken", m_sm_tag,
                 m_sm_sample);
        end else begin
          head = in_flight.pop_front();
          if ({m_sm_tag, m_sm_beam, m_sm_sample, m_sm_line_last} !==
              {head.tag, head.beam, head.sample, head.line_last}) begin
            $error("drain weight: tag %0d beam %0d sample %0d, expected %0d %0d %0d", m_sm_tag,
                   m_sm_beam, m_sm_sample, head.tag, head.beam, head.sample);
          end
          if (head.weighted) begin
            weighted_output :
            assert (m_sm_data == head.data)
            else
              $error(
                  "drain weight: sample %0d weighted to %h, expected %h",
                  m_sm_sample,
                  m_sm_data,
                  head.data
              );
          end else begin
            bypass_output :
            assert (m_sm_data == head.data)
            else
              $error(
                  "drain weight: sample %0d of an unweighted event changed from %h to %h",
                  m_sm_sample,
                  head.data,
                  m_sm_data
              );
          end
        end
      end

      if (in_take) begin
        taken.tag       = s_sm_tag;
        taken.beam      = s_sm_beam;
        taken.sample    = s_sm_sample;
        taken.line_last = s_sm_line_last;
        taken.weighted  = s_sm_virtual;
        taken.data      = s_sm_virtual ? weighted_sum(s_sm_data, s_sm_tx_weight) : s_sm_data;
        in_flight.push_back(taken);
      end

      if (drop_valid) begin
        in_flight = in_flight.find(item) with (item.tag != drop_tag);
      end
    end
  end

  // The stage holds at most its skid and two pipeline registers
  stage_depth :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight.size() <= 3);

  // The input is refused only after the output was held, so the drain keeps
  // the rate of the accumulator alone
  ready_after_stall_only :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      !s_sm_ready |-> $past(m_sm_valid && !m_sm_ready));

  wire m_dropped = drop_valid && (drop_tag == m_sm_tag);

  valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sm_valid && !m_sm_ready && !m_dropped |=> m_sm_valid);

  payload_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_sm_valid && !m_sm_ready && !m_dropped |=>
      $stable(
      {m_sm_tag, m_sm_beam, m_sm_sample, m_sm_line_last, m_sm_data}
  ));

  // Nothing of a dropped tag is offered after the drop cycle
  dropped_output_gone :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      drop_valid |=> !(m_sm_valid && (m_sm_tag == $past(
      drop_tag
  ))));

endmodule

bind dwd_drain_weight dwd_drain_weight_checker #(
    .UNITS(UNITS)
) u_drain_weight_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .drop_valid    (drop_valid),
    .drop_tag      (drop_tag),
    .s_sm_valid    (s_sm_valid),
    .s_sm_ready    (s_sm_ready),
    .s_sm_tag      (s_sm_tag),
    .s_sm_beam     (s_sm_beam),
    .s_sm_sample   (s_sm_sample),
    .s_sm_line_last(s_sm_line_last),
    .s_sm_data     (s_sm_data),
    .s_sm_tx_weight(s_sm_tx_weight),
    .s_sm_virtual  (s_sm_virtual),
    .m_sm_valid    (m_sm_valid),
    .m_sm_ready    (m_sm_ready),
    .m_sm_tag      (m_sm_tag),
    .m_sm_beam     (m_sm_beam),
    .m_sm_sample   (m_sm_sample),
    .m_sm_line_last(m_sm_line_last),
    .m_sm_data     (m_sm_data)
);
