// Reset from unknown state on the synthesized netlist. Every register and
// macro starts as X, reset is held with the inputs quiet, and from the first
// cycle after reset every control output must be known. Three register reads
// then compare against the reset values of the register map.
module tb_gate_reset;

  parameter integer RESET_CYCLES = 16;
  parameter integer WATCH_CYCLES = 200;
  parameter integer LARGE = 0;

  localparam integer LANES = LARGE ? 16 : 8;
  localparam integer GROUP_W = LARGE ? 4 : 3;
  localparam logic [31:0] BUILD_VALUE = LARGE ? 32'h2010_0810 : 32'h1008_0408;
  localparam logic [31:0] ID_VALUE = 32'h4457_0101;
  localparam logic [17:0] ID = 18'h000;
  localparam logic [17:0] BUILD = 18'h004;
  localparam logic [17:0] STATUS = 18'h00C;
  localparam integer TIMEOUT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Inputs
  logic [16*LANES-1:0] s_axis_tdata = '0;
  logic [GROUP_W-1:0] s_axis_tuser = '0;
  logic s_axis_tvalid = 1'b0;
  logic tx_fire = 1'b0;
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [17:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;
  logic m_axi_awready = 1'b0;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_arready = 1'b0;
  logic [3:0] m_axi_rid = '0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;

  // Outputs
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire [3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [39:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire irq;

  dwd_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .tx_fire      (tx_fire),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq          (irq)
  );

  int errors = 0;
  int unknown_cycles = 0;
  bit watching = 1'b0;

  // Control outputs after reset
  wire [7:0] control = {
    s_apb_pready,
    s_apb_pslverr,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  always @(posedge clk) begin
    if (watching && $isunknown(control)) begin
      unknown_cycles++;
      if (unknown_cycles <= 10) begin
        $display(
            "%0t: control outputs unknown: pready %b pslverr %b awvalid %b wvalid %b bready %b arvalid %b rready %b irq %b",
            $time, s_apb_pready, s_apb_pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
            m_axi_arvalid, m_axi_rready, irq);
      end
    end
  end

  // APB read, with a limit on wait states
  task automatic apb_read(input logic [17:0] address, output logic [31:0] data, output bit error);
    int waited;
    @(negedge clk);
    s_apb_psel   = 1'b1;
    s_apb_paddr  = address;
    s_apb_pwrite = 1'b0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    waited = 0;
    while (s_apb_pready !== 1'b1 && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (s_apb_pready !== 1'b1) begin
      $display("read of 0x%03h: no pready after %0d cycles", address, TIMEOUT);
      errors++;
    end
    data  = s_apb_prdata;
    error = s_apb_pslverr;
    @(posedge clk);
    #1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  task automatic expect_register(input logic [17:0] address, input logic [31:0] expected,
                                 input string name);
    logic [31:0] data;
    bit error;
    apb_read(address, data, error);
    if (error !== 1'b0 || data !== expected) begin
      $display("%s: read 0x%08h pslverr %b, expected 0x%08h", name, data, error, expected);
      errors++;
    end else begin
      $display("%s: 0x%08h", name, data);
    end
  endtask

  // The netlist must start unknown, or the test shows nothing
  initial begin
    #1;
    if (!$isunknown(control)) begin
      $display("control outputs known before the first clock edge: %b, not started from X",
               control);
      errors++;
    end else begin
      $display("before the first clock edge: control outputs %b", control);
    end
  end

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    watching = 1'b1;

    repeat (WATCH_CYCLES) @(posedge clk);
    expect_register(ID, ID_VALUE, "ID");
    expect_register(BUILD, BUILD_VALUE, "BUILD");
    expect_register(STATUS, 32'h0, "STATUS");
    repeat (4) @(posedge clk);

    if (unknown_cycles > 0) begin
      $display("control outputs unknown in %0d cycles after reset", unknown_cycles);
      errors++;
    end
    if (errors > 0) begin
      $error("gate reset: FAILED, %0d errors", errors);
    end else begin
      $display("gate reset: passed, control outputs known for %0d cycles after %0d reset cycles",
               WATCH_CYCLES, RESET_CYCLES);
    end
    $finish;
  end

endmodule
