// Output DMA handshakes, bursts and completions, bound into every dwd_dma
`include "dwd_defs.vh"

module dwd_dma_checker #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                   UNITS-1:0] s_ot_valid,
    input logic [                   UNITS-1:0] s_ot_ready,
    input logic [                 2*UNITS-1:0] s_ot_tag,
    input logic [`DWD_BEAM_W(UNITS)*UNITS-1:0] s_ot_beam,
    input logic [                14*UNITS-1:0] s_ot_sample,
    input logic [                   UNITS-1:0] s_ot_line_last,
    input logic [                64*UNITS-1:0] s_ot_data,
    input logic                                drop_valid,
    input logic [                         1:0] drop_tag,
    input logic                                evt_accept,
    input logic [                         1:0] evt_accept_tag,
    input logic                                m_wq_valid,
    input logic                                m_wq_ready,
    input logic [                        39:0] m_wq_addr,
    input logic [                         7:0] m_wq_len,
    input logic                                m_wd_valid,
    input logic                                m_wd_ready,
    input logic [                       127:0] m_wd_data,
    input logic [                        15:0] m_wd_strb,
    input logic                                m_wd_last,
    input logic                                m_wb_valid,
    input logic                                m_rq_valid,
    input logic                                m_rq_ready,
    input logic [                        39:0] m_rq_addr,
    input logic [                         7:0] m_rq_len,
    input logic                                lines_done,
    input logic [                         1:0] lines_done_tag,
    input logic                                read_blocked,
    input logic                                read_head_queued,
    input logic [                         7:0] bank_new_refused,
    input logic [                         7:0] bank_old_refused,
    input logic [                         7:0] bank_read_refused,
    input logic [                         7:0] bank_return_refused
);

  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);

  // sample streams from the IQ demodulators
  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      // A beat of a tag dropped in this cycle may fall without a transfer
      wire ot_dropped = drop_valid && (drop_tag == s_ot_tag[2*unit+:2]);

      ot_holds :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_ot_valid[unit] && !s_ot_ready[unit] && !ot_dropped |=> s_ot_valid[unit] && $stable(
          {
            s_ot_tag[2*unit+:2],
            s_ot_beam[BEAM_W*unit+:BEAM_W],
            s_ot_sample[14*unit+:14],
            s_ot_line_last[unit],
            s_ot_data[64*unit+:64]
          }
      ))
      else $error("unit %0d sample stream changed before it was taken", unit);
    end
  endgenerate

  // client requests hold until accepted
  wq_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wq_valid && !m_wq_ready |=> m_wq_valid && $stable(
      {m_wq_addr, m_wq_len}
  ))
  else $error("write request changed before it was accepted");

  wd_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wd_valid && !m_wd_ready |=> m_wd_valid && $stable(
      {m_wd_data, m_wd_strb, m_wd_last}
  ))
  else $error("write data changed before it was accepted");

  rq_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rq_valid && !m_rq_ready |=> m_rq_valid && $stable(
      {m_rq_addr, m_rq_len}
  ))
  else $error("read request changed before it was accepted");

  // The read request leaves on a hazard registered a cycle earlier, so the
  // hazard of the same cycle must be clear too
  rq_without_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) m_rq_valid |-> !read_blocked)
  else $error("read request at %h while an older event still holds its block", m_rq_addr);

  // A read goes out only for a slot that is allocated and waits for it, so
  // no stale queue entry reads a slot that was freed and allocated again
  rq_for_queued_slot :
  assert property (@(posedge clk) disable iff (!rst_n) m_rq_valid |-> read_head_queued)
  else $error("read request at %h for a slot that does not wait for a read", m_rq_addr);

  // The read data channel is never stalled, so a read-back word must always
  // find room in its bank's queue. Send reads are counted against the
  // return queues and must never find their read queue full.
  new_word_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bank_new_refused == 8'd0)
  else $error("new word refused by bank queue %b", bank_new_refused);

  old_word_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bank_old_refused == 8'd0)
  else $error("read-back word refused by bank queue %b", bank_old_refused);

  send_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read_refused == 8'd0)
  else $error("send read refused by bank queue %b", bank_read_refused);

  read_word_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bank_return_refused == 8'd0)
  else $error("read word refused by bank return queue %b", bank_return_refused);

  // burst shape: at most 128 beats, inside one 2 KiB slot, so never across 4 KiB
  wq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wq_valid |-> (m_wq_addr[3:0] == 4'd0) && (m_wq_len <= 8'd127) &&
      ({1'b0, m_wq_addr[11:4]} + {1'b0, m_wq_len} < 9'd256) &&
      ({1'b0, m_wq_addr[10:4]} + {1'b0, m_wq_len} < 9'd128))
  else $error("write burst at %h, length %0d, crosses a boundary", m_wq_addr, m_wq_len);

  rq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rq_valid |-> (m_rq_addr[3:0] == 4'd0) && (m_rq_len <= 8'd127) &&
      ({1'b0, m_rq_addr[11:4]} + {1'b0, m_rq_len} < 9'd256) &&
      ({1'b0, m_rq_addr[10:4]} + {1'b0, m_rq_len} < 9'd128))
  else $error("read burst at %h, length %0d, crosses a boundary", m_rq_addr, m_rq_len);

  // accepted bursts, their data beats and responses
  int writes_outstanding;
  int data_beat;
  logic [7:0] data_lengths[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_outstanding <= 0;
      data_beat <= 0;
      data_lengths.delete();
    end else begin
      writes_outstanding <= writes_outstanding + int'(m_wq_valid && m_wq_ready) - int'(m_wb_valid);
      if (m_wq_valid && m_wq_ready) data_lengths.push_back(m_wq_len);
      if (m_wd_valid && m_wd_ready) begin
        if (m_wd_last) begin
          data_beat <= 0;
          void'(data_lengths.pop_front());
        end else begin
          data_beat <= data_beat + 1;
        end
      end
    end
  end

  writes_at_most_8 :
  assert property (@(posedge clk) disable iff (!rst_n) writes_outstanding <= 8)
  else $error("%0d writes outstanding", writes_outstanding);

  response_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_wb_valid |-> writes_outstanding > 0)
  else $error("write response with no write outstanding");

  wd_after_its_wq :
  assert property (@(posedge clk) disable iff (!rst_n) m_wd_valid |-> data_lengths.size() > 0)
  else $error("write data ahead of its address");

  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wd_valid && (data_lengths.size() > 0) |->
      m_wd_last == (data_beat == int'(data_lengths[0])))
  else $error("last flag on beat %0d of a burst", data_beat);

  // one completion per accepted event
  logic [3:0] event_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_open <= 4'd0;
    end else begin
      if (lines_done) event_open[lines_done_tag] <= 1'b0;
      if (evt_accept) event_open[evt_accept_tag] <= 1'b1;
    end
  end

  done_once_per_event :
  assert property (@(posedge clk) disable iff (!rst_n) lines_done |-> event_open[lines_done_tag])
  else $error("lines_done for tag %0d without an accepted event", lines_done_tag);

  accept_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) evt_accept |-> !event_open[evt_accept_tag])
  else $error("tag %0d accepted again before its lines_done", evt_accept_tag);

endmodule

bind dwd_dma dwd_dma_checker #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_dma_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_ot_valid(s_ot_valid),
    .s_ot_ready(s_ot_ready),
    .s_ot_tag(s_ot_tag),
    .s_ot_beam(s_ot_beam),
    .s_ot_sample(s_ot_sample),
    .s_ot_line_last(s_ot_line_last),
    .s_ot_data(s_ot_data),
    .drop_valid(drop_valid),
    .drop_tag(drop_tag),
    .evt_accept(evt_accept),
    .evt_accept_tag(evt_accept_tag),
    .m_wq_valid(m_wq_valid),
    .m_wq_ready(m_wq_ready),
    .m_wq_addr(m_wq_addr),
    .m_wq_len(m_wq_len),
    .m_wd_valid(m_wd_valid),
    .m_wd_ready(m_wd_ready),
    .m_wd_data(m_wd_data),
    .m_wd_strb(m_wd_strb),
    .m_wd_last(m_wd_last),
    .m_wb_valid(m_wb_valid),
    .m_rq_valid(m_rq_valid),
    .m_rq_ready(m_rq_ready),
    .m_rq_addr(m_rq_addr),
    .m_rq_len(m_rq_len),
    .lines_done(lines_done),
    .lines_done_tag(lines_done_tag),
    .read_blocked(u_order.read_blocked),
    .read_head_queued(slot_used_reg[read_head] && (slot_read_reg[read_head] == 2'd1)),
    .bank_new_refused({
      u_stage.g_bank[7].u_bank.u_new_queue.s_valid && !u_stage.g_bank[7].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[6].u_bank.u_new_queue.s_valid && !u_stage.g_bank[6].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[5].u_bank.u_new_queue.s_valid && !u_stage.g_bank[5].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[4].u_bank.u_new_queue.s_valid && !u_stage.g_bank[4].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[3].u_bank.u_new_queue.s_valid && !u_stage.g_bank[3].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[2].u_bank.u_new_queue.s_valid && !u_stage.g_bank[2].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[1].u_bank.u_new_queue.s_valid && !u_stage.g_bank[1].u_bank.u_new_queue.s_ready,
      u_stage.g_bank[0].u_bank.u_new_queue.s_valid && !u_stage.g_bank[0].u_bank.u_new_queue.s_ready
    }),
    .bank_old_refused({
      u_stage.g_bank[7].u_bank.u_old_queue.s_valid && !u_stage.g_bank[7].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[6].u_bank.u_old_queue.s_valid && !u_stage.g_bank[6].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[5].u_bank.u_old_queue.s_valid && !u_stage.g_bank[5].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[4].u_bank.u_old_queue.s_valid && !u_stage.g_bank[4].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[3].u_bank.u_old_queue.s_valid && !u_stage.g_bank[3].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[2].u_bank.u_old_queue.s_valid && !u_stage.g_bank[2].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[1].u_bank.u_old_queue.s_valid && !u_stage.g_bank[1].u_bank.u_old_queue.s_ready,
      u_stage.g_bank[0].u_bank.u_old_queue.s_valid && !u_stage.g_bank[0].u_bank.u_old_queue.s_ready
    }),
    .bank_read_refused({
      u_stage.g_bank[7].u_bank.u_read_queue.s_valid && !u_stage.g_bank[7].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[6].u_bank.u_read_queue.s_valid && !u_stage.g_bank[6].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[5].u_bank.u_read_queue.s_valid && !u_stage.g_bank[5].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[4].u_bank.u_read_queue.s_valid && !u_stage.g_bank[4].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[3].u_bank.u_read_queue.s_valid && !u_stage.g_bank[3].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[2].u_bank.u_read_queue.s_valid && !u_stage.g_bank[2].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[1].u_bank.u_read_queue.s_valid && !u_stage.g_bank[1].u_bank.u_read_queue.s_ready,
      u_stage.g_bank[0].u_bank.u_read_queue.s_valid && !u_stage.g_bank[0].u_bank.u_read_queue.s_ready
    }),
    .bank_return_refused({
      u_stage.g_bank[7].u_bank.u_return_queue.s_valid && !u_stage.g_bank[7].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[6].u_bank.u_return_queue.s_valid && !u_stage.g_bank[6].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[5].u_bank.u_return_queue.s_valid && !u_stage.g_bank[5].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[4].u_bank.u_return_queue.s_valid && !u_stage.g_bank[4].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[3].u_bank.u_return_queue.s_valid && !u_stage.g_bank[3].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[2].u_bank.u_return_queue.s_valid && !u_stage.g_bank[2].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[1].u_bank.u_return_queue.s_valid && !u_stage.g_bank[1].u_bank.u_return_queue.s_ready,
      u_stage.g_bank[0].u_bank.u_return_queue.s_valid && !u_stage.g_bank[0].u_bank.u_return_queue.s_ready
    })
);
