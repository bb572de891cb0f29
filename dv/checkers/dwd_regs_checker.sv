// APB slave protocol, table bus and interrupt, bound into every dwd_regs
`include "dwd_defs.vh"

module dwd_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [17:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq,
    input logic [ 4:0] irq_status,
    input logic [ 4:0] irq_enable,
    input logic        ctrl_enable,
    input logic        ctrl_abort,
    input logic [12:0] ring_size,
    input logic [11:0] ring_tail,
    input logic        tbl_valid,
    input logic [ 2:0] tbl_table,
    input logic        tbl_bank,
    input logic [10:0] tbl_addr,
    input logic        tbl_write,
    input logic [31:0] tbl_wdata,
    input logic [ 1:0] bank_busy,
    input logic        table_answer
);

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  // requester side of the protocol, which the slave relies on
  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  inputs_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      s_apb_psel && s_apb_penable && !s_apb_pready |=>
      s_apb_psel && s_apb_penable &&
      $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb}
  ));

  // slave side. At the first edge $past returns the start value, which can
  // look like a reset cycle, so the check waits for one edge.
  bit past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  no_ready_in_reset :
  assert property (@(posedge clk) past_valid && $past(!rst_n) |-> !s_apb_pready);

  ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pready |-> s_apb_psel && s_apb_penable);

  error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);

  zero_data_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_prdata == 32'd0);

  zero_data_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pready && s_apb_pwrite |-> s_apb_prdata == 32'd0);

  access_within_32 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |-> ##[1:32] s_apb_pready);

  // table bus holds its request until an owner answers
  table_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      tbl_valid && !table_answer |=>
      tbl_valid && $stable(
      {tbl_table, tbl_bank, tbl_addr, tbl_write, tbl_wdata}
  ));

  table_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) table_answer |-> tbl_valid);

  logic [1:0] busy_before;
  always @(posedge clk) busy_before <= bank_busy;

  // Code 7 carries the saturation counters, which are not banked
  localparam logic [2:0] TABLE_SATURATION = 3'd7;

  table_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last)) $rose(
      tbl_valid
  ) && (tbl_table != TABLE_SATURATION) |-> !busy_before[tbl_bank]);

  tx_window_word_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_valid && (tbl_table == `DWD_TABLE_TX_WINDOW) |->
      tbl_addr < 11'(`DWD_APOD_WINDOW_ENTRIES));

  saturation_unbanked :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_valid && (tbl_table == TABLE_SATURATION) |-> !tbl_bank);

  // nothing is mapped from 0x2C000
  unmapped_top_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pready && (s_apb_paddr >= 18'h2C000) |-> s_apb_pslverr);

  // register state
  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      irq == $past(|(irq_status & irq_enable)));

  abort_clears_enable :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_abort |-> !ctrl_enable);

  ring_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ring_size != 13'd0) && (ring_size <= 13'd4096) && ({1'b0, ring_tail} < ring_size));

endmodule

bind dwd_regs dwd_regs_checker u_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq),
    .irq_status   (irq_status_reg),
    .irq_enable   (irq_enable_reg),
    .ctrl_enable  (ctrl_enable),
    .ctrl_abort   (ctrl_abort),
    .ring_size    (ring_size),
    .ring_tail    (ring_tail),
    .tbl_valid    (tbl_valid),
    .tbl_table    (tbl_table),
    .tbl_bank     (tbl_bank),
    .tbl_addr     (tbl_addr),
    .tbl_write    (tbl_write),
    .tbl_wdata    (tbl_wdata),
    .bank_busy    (bank_busy),
    .table_answer (table_answer)
);
