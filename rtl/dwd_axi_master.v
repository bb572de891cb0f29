// AXI4 master shared by the descriptor, compounding, line and status clients.
// Read and write addresses are granted round-robin between two clients each and
// leave through one output register per channel. The client of every burst is
// remembered in issue order, so read data and write responses are routed back
// in order, and write data of a burst follows its address handshake.

`include "dwd_defs.vh"

module dwd_axi_master (
    input wire clk,
    input wire rst_n,

    // read clients (0 descriptors, 1 compounding)
    input  wire [                  1:0] rq_valid,
    output wire [                  1:0] rq_ready,
    input  wire [2*`DWD_AXI_ADDR_W-1:0] rq_addr,
    input  wire [                 15:0] rq_len,
    output reg  [                  1:0] rd_valid,
    output reg  [  `DWD_AXI_DATA_W-1:0] rd_data,
    output reg                          rd_last,
    output reg                          rd_err,

    // write clients (0 line writes, 1 status writes)
    input  wire [                  1:0] wq_valid,
    output wire [                  1:0] wq_ready,
    input  wire [2*`DWD_AXI_ADDR_W-1:0] wq_addr,
    input  wire [                 15:0] wq_len,
    input  wire [                  1:0] wd_valid,
    output wire [                  1:0] wd_ready,
    input  wire [2*`DWD_AXI_DATA_W-1:0] wd_data,
    input  wire [                 31:0] wd_strb,
    input  wire [                  1:0] wd_last,
    output reg  [                  1:0] wb_valid,
    output reg                          wb_err,

    // error responses, one pulse per read burst or write response
    output reg bus_error_read,
    output reg bus_error_write,

    // AXI4 master port
    output wire [  `DWD_AXI_ID_W-1:0] m_axi_awid,
    output reg  [`DWD_AXI_ADDR_W-1:0] m_axi_awaddr,
    output reg  [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output reg                        m_axi_awvalid,
    input  wire                       m_axi_awready,
    output reg  [`DWD_AXI_DATA_W-1:0] m_axi_wdata,
    output reg  [               15:0] m_axi_wstrb,
    output reg                        m_axi_wlast,
    output reg                        m_axi_wvalid,
    input  wire                       m_axi_wready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  `DWD_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       m_axi_bvalid,
    output reg                        m_axi_bready,
    output wire [  `DWD_AXI_ID_W-1:0] m_axi_arid,
    output reg  [`DWD_AXI_ADDR_W-1:0] m_axi_araddr,
    output reg  [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output reg                        m_axi_arvalid,
    input  wire                       m_axi_arready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  `DWD_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`DWD_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output reg                        m_axi_rready
);

  localparam integer ADDR_W = `DWD_AXI_ADDR_W;
  localparam integer DATA_W = `DWD_AXI_DATA_W;
  localparam integer OUTSTANDING = `DWD_AXI_OUTSTANDING;
  localparam integer PTR_W = 3;
  localparam integer LEVEL_W = 4;
  localparam [LEVEL_W-1:0] LEVEL_FULL = OUTSTANDING[LEVEL_W-1:0];

  // fixed attributes
  assign m_axi_awid    = {`DWD_AXI_ID_W{1'b0}};
  assign m_axi_arid    = {`DWD_AXI_ID_W{1'b0}};
  assign m_axi_awsize  = 3'd4;
  assign m_axi_arsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_arburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_arprot  = 3'd0;

  // ready channels
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
      m_axi_bready <= 1'b1;
    end
  end

  wire                   r_beat = m_axi_rvalid && m_axi_rready;
  wire                   b_beat = m_axi_bvalid && m_axi_bready;

  // ---------------------------------------------------------------------------
  // Read address

  reg  [OUTSTANDING-1:0] rd_order_reg;
  reg  [      PTR_W-1:0] rd_order_wptr_reg;
  reg  [      PTR_W-1:0] rd_order_rptr_reg;
  reg  [    LEVEL_W-1:0] rd_order_level_reg;
  reg                    rd_last_grant_reg;

  wire                   ar_slot_free = !m_axi_arvalid || m_axi_arready;
  wire                   rd_room = rd_order_level_reg != LEVEL_FULL;
  wire                   rd_can_issue = ar_slot_free && rd_room && rst_n;
  wire                   rd_pick_one = rq_valid[1] && (!rq_valid[0] || !rd_last_grant_reg);
  wire                   rd_grant_any = rd_can_issue && (rq_valid != 2'b00);
  wire                   rd_pop = r_beat && m_axi_rlast;

  assign rq_ready[0] = rd_can_issue && !rd_pick_one;
  assign rq_ready[1] = rd_can_issue && rd_pick_one;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_araddr <= {ADDR_W{1'b0}};
      m_axi_arlen <= 8'd0;
      rd_last_grant_reg <= 1'b0;
    end else begin
      if (rd_grant_any) begin
        m_axi_arvalid <= 1'b1;
        m_axi_araddr <= rq_addr[(rd_pick_one?ADDR_W : 0)+:ADDR_W];
        m_axi_arlen <= rq_len[(rd_pick_one?8 : 0)+:8];
        rd_last_grant_reg <= rd_pick_one;
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
    end
  end

  // read order, pushed at grant so the level bounds bursts on the bus
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_order_wptr_reg  <= {PTR_W{1'b0}};
      rd_order_rptr_reg  <= {PTR_W{1'b0}};
      rd_order_level_reg <= {LEVEL_W{1'b0}};
      rd_order_reg       <= {OUTSTANDING{1'b0}};
    end else begin
      if (rd_grant_any) begin
        rd_order_reg[rd_order_wptr_reg] <= rd_pick_one;
        rd_order_wptr_reg <= rd_order_wptr_reg + 1'b1;
      end
      if (rd_pop) begin
        rd_order_rptr_reg <= rd_order_rptr_reg + 1'b1;
      end
      if (rd_grant_any && !rd_pop) begin
        rd_order_level_reg <= rd_order_level_reg + 1'b1;
      end else if (!rd_grant_any && rd_pop) begin
        rd_order_level_reg <= rd_order_level_reg - 1'b1;
      end
    end
  end

  // read data routing
  wire rd_client = rd_order_reg[rd_order_rptr_reg];

  reg  burst_error_reg;
  wire beat_error = m_axi_rresp[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 2'b00;
      rd_last <= 1'b0;
      rd_err <= 1'b0;
      rd_data <= {DATA_W{1'b0}};
      burst_error_reg <= 1'b0;
      bus_error_read <= 1'b0;
    end else begin
      rd_valid <= {r_beat && rd_client, r_beat && !rd_client};
      bus_error_read <= rd_pop && (burst_error_reg || beat_error);
      if (r_beat) begin
        rd_last <= m_axi_rlast;
        rd_err <= beat_error;
        rd_data <= m_axi_rdata;
        burst_error_reg <= !m_axi_rlast && (burst_error_reg || beat_error);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write address

  reg  [OUTSTANDING-1:0] wb_order_reg;
  reg  [      PTR_W-1:0] wb_order_wptr_reg;
  reg  [      PTR_W-1:0] wb_order_rptr_reg;
  reg  [    LEVEL_W-1:0] wb_order_level_reg;
  reg  [OUTSTANDING-1:0] wd_order_reg;
  reg  [      PTR_W-1:0] wd_order_wptr_reg;
  reg  [      PTR_W-1:0] wd_order_rptr_reg;
  reg  [    LEVEL_W-1:0] wd_order_level_reg;
  reg                    wr_last_grant_reg;
  reg                    aw_client_reg;

  wire                   aw_slot_free = !m_axi_awvalid || m_axi_awready;
  wire                   wr_room = wb_order_level_reg != LEVEL_FULL;
  wire                   wr_can_issue = aw_slot_free && wr_room && rst_n;
  wire                   wr_pick_one = wq_valid[1] && (!wq_valid[0] || !wr_last_grant_reg);
  wire                   wr_grant_any = wr_can_issue && (wq_valid != 2'b00);
  wire                   aw_beat = m_axi_awvalid && m_axi_awready;

  assign wq_ready[0] = wr_can_issue && !wr_pick_one;
  assign wq_ready[1] = wr_can_issue && wr_pick_one;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr <= {ADDR_W{1'b0}};
      m_axi_awlen <= 8'd0;
      aw_client_reg <= 1'b0;
      wr_last_grant_reg <= 1'b0;
    end else begin
      if (wr_grant_any) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr <= wq_addr[(wr_pick_one?ADDR_W : 0)+:ADDR_W];
        m_axi_awlen <= wq_len[(wr_pick_one?8 : 0)+:8];
        aw_client_reg <= wr_pick_one;
        wr_last_grant_reg <= wr_pick_one;
      end else if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
    end
  end

  // write response order, pushed at grant
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_order_wptr_reg  <= {PTR_W{1'b0}};
      wb_order_rptr_reg  <= {PTR_W{1'b0}};
      wb_order_level_reg <= {LEVEL_W{1'b0}};
      wb_order_reg       <= {OUTSTANDING{1'b0}};
    end else begin
      if (wr_grant_any) begin
        wb_order_reg[wb_order_wptr_reg] <= wr_pick_one;
        wb_order_wptr_reg <= wb_order_wptr_reg + 1'b1;
      end
      if (b_beat) begin
        wb_order_rptr_reg <= wb_order_rptr_reg + 1'b1;
      end
      if (wr_grant_any && !b_beat) begin
        wb_order_level_reg <= wb_order_level_reg + 1'b1;
      end else if (!wr_grant_any && b_beat) begin
        wb_order_level_reg <= wb_order_level_reg - 1'b1;
      end
    end
  end

  // write data order, pushed at the address handshake
  wire w_slot_free = !m_axi_wvalid || m_axi_wready;
  wire wd_client = wd_order_reg[wd_order_rptr_reg];
  wire wd_pending = wd_order_level_reg != {LEVEL_W{1'b0}};
  wire wd_take_any = w_slot_free && wd_pending && wd_valid[wd_client];
  wire wd_pop = wd_take_any && wd_last[wd_client];

  assign wd_ready[0] = w_slot_free && wd_pending && !wd_client;
  assign wd_ready[1] = w_slot_free && wd_pending && wd_client;

  always @(posedge clk) begin
    if (!rst_n) begin
      wd_order_wptr_reg  <= {PTR_W{1'b0}};
      wd_order_rptr_reg  <= {PTR_W{1'b0}};
      wd_order_level_reg <= {LEVEL_W{1'b0}};
      wd_order_reg       <= {OUTSTANDING{1'b0}};
    end else begin
      if (aw_beat) begin
        wd_order_reg[wd_order_wptr_reg] <= aw_client_reg;
        wd_order_wptr_reg <= wd_order_wptr_reg + 1'b1;
      end
      if (wd_pop) begin
        wd_order_rptr_reg <= wd_order_rptr_reg + 1'b1;
      end
      if (aw_beat && !wd_pop) begin
        wd_order_level_reg <= wd_order_level_reg + 1'b1;
      end else if (!aw_beat && wd_pop) begin
        wd_order_level_reg <= wd_order_level_reg - 1'b1;
      end
    end
  end

  // write data register
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wdata  <= {DATA_W{1'b0}};
      m_axi_wstrb  <= 16'd0;
      m_axi_wlast  <= 1'b0;
    end else if (w_slot_free) begin
      m_axi_wvalid <= wd_take_any;
      if (wd_take_any) begin
        m_axi_wdata <= wd_data[(wd_client?DATA_W : 0)+:DATA_W];
        m_axi_wstrb <= wd_strb[(wd_client?16 : 0)+:16];
        m_axi_wlast <= wd_last[wd_client];
      end
    end
  end

  // write responses
  wire wb_client = wb_order_reg[wb_order_rptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= 2'b00;
      wb_err <= 1'b0;
      bus_error_write <= 1'b0;
    end else begin
      wb_valid <= {b_beat && wb_client, b_beat && !wb_client};
      bus_error_write <= b_beat && m_axi_bresp[1];
      if (b_beat) begin
        wb_err <= m_axi_bresp[1];
      end
    end
  end

endmodule
