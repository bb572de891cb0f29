// AXI port and client handshakes, bound into every dwd_axi_master
`include "dwd_defs.vh"

module dwd_axi_master_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] rq_valid,
    input logic [  1:0] rq_ready,
    input logic [  1:0] rd_valid,
    input logic [  1:0] wq_valid,
    input logic [  1:0] wq_ready,
    input logic [ 79:0] wq_addr,
    input logic [  1:0] wd_valid,
    input logic [  1:0] wd_ready,
    input logic [  1:0] wb_valid,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         m_axi_rlast
);

  // The first edge has no past, and $past there returns the start value, which
  // may claim an earlier reset cycle. The flag holds the check off until one
  // edge has been seen, so the outputs have had a clock edge in reset.
  bit past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // nothing valid or ready in reset
  quiet_in_reset :
  assert property (@(posedge clk) past_valid && $past(
      !rst_n
  ) && !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
      !m_axi_bready && (rq_ready == 2'b00) && (wq_ready == 2'b00) && (wd_ready == 2'b00));

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  // handshakes hold until accepted
  ar_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen}
  ));

  aw_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));

  w_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // fixed attributes and the 4 KiB rule
  ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arid == 4'd0) && (m_axi_arsize == 3'd4) &&
      (m_axi_arburst == 2'b01) && (m_axi_arcache == 4'b0011) && (m_axi_araddr[3:0] == 4'd0));

  aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awid == 4'd0) && (m_axi_awsize == 3'd4) &&
      (m_axi_awburst == 2'b01) && (m_axi_awcache == 4'b0011) && (m_axi_awaddr[3:0] == 4'd0));

  ar_within_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256);

  aw_within_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen} < 9'd256);

  // one client answered at a time, one client granted at a time
  answers_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_valid) && $onehot0(wb_valid));

  grants_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rq_ready & rq_valid
  ) && $onehot0(
      wq_ready & wq_valid
  ));

  // A status write's first AWVALID is the cycle after its grant, which the
  // status writer relies on
  status_grant_on_aw_next :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      wq_valid[1] && wq_ready[1] |=> m_axi_awvalid && (m_axi_awaddr == $past(
      wq_addr[79:40]
  )));

  // outstanding bursts and write data order
  int reads_outstanding;
  int writes_outstanding;
  int data_beat;
  logic [7:0] data_lengths[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding <= 0;
      writes_outstanding <= 0;
      data_beat <= 0;
      data_lengths.delete();
    end else begin
      reads_outstanding <= reads_outstanding + (m_axi_arvalid && m_axi_arready) -
          (m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_outstanding <= writes_outstanding + (m_axi_awvalid && m_axi_awready) -
          (m_axi_bvalid && m_axi_bready);
      if (m_axi_awvalid && m_axi_awready) data_lengths.push_back(m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          data_beat <= 0;
          void'(data_lengths.pop_front());
        end else begin
          data_beat <= data_beat + 1;
        end
      end
    end
  end

  reads_at_most_8 :
  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= 8);

  writes_at_most_8 :
  assert property (@(posedge clk) disable iff (!rst_n) writes_outstanding <= 8);

  w_after_its_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> data_lengths.size() > 0);

  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && data_lengths.size() > 0 |->
      m_axi_wlast == (data_beat == int'(data_lengths[0])));

endmodule

bind dwd_axi_master dwd_axi_master_checker u_axi_master_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .rq_valid     (rq_valid),
    .rq_ready     (rq_ready),
    .rd_valid     (rd_valid),
    .wq_valid     (wq_valid),
    .wq_ready     (wq_ready),
    .wq_addr      (wq_addr),
    .wd_valid     (wd_valid),
    .wd_ready     (wd_ready),
    .wb_valid     (wb_valid),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast)
);
