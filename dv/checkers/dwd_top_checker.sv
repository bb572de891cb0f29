// Contracts between units that no single unit checker sees, bound into dwd_top

module dwd_top_checker #(
    parameter integer UNITS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_apb_psel,
    input logic               s_apb_penable,
    input logic               s_apb_pready,
    input logic               tbl_valid,
    input logic               tbl_ready_ingest,
    input logic               tbl_ready_focus,
    input logic               tbl_ready_apod,
    input logic               tbl_ready_coef,
    input logic               tbl_ready_iq,
    input logic               evt_accept,
    input logic [        1:0] evt_tag,
    input logic               drop_valid,
    input logic [        1:0] drop_tag,
    input logic               lines_done,
    input logic [        1:0] lines_done_tag,
    input logic [  UNITS-1:0] ot_valid,
    input logic [2*UNITS-1:0] ot_tag
);

  localparam integer APB_CYCLES_MAX = 32;

  logic [4:0] table_answers;
  assign table_answers = {
    tbl_ready_ingest, tbl_ready_focus, tbl_ready_apod, tbl_ready_coef, tbl_ready_iq
  };

  // Table bus owners
  one_table_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(table_answers))
  else $error("top: several table owners answered at once, %b", table_answers);

  table_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) |table_answers |-> tbl_valid)
  else $error("top: table owner answered with no access pending");

  // APB completion bound at the port
  apb_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |-> ##[1:APB_CYCLES_MAX] s_apb_pready)
  else $error("top: APB access not complete within %0d cycles", APB_CYCLES_MAX);

  // Engine events, from the hand-off to the generators until the DMA reports
  // every line written. A drop lets beats already offered linger for a cycle,
  // so the output check skips a tag for two cycles after its drop.
  logic [3:0] engine_open;
  logic [3:0] drop_now;
  logic [3:0] drop_last;
  logic [3:0] drop_before;
  logic [3:0] drop_recent;

  always_comb begin
    drop_now = 4'd0;
    if (drop_valid) drop_now[drop_tag] = 1'b1;
  end

  assign drop_recent = drop_now | drop_last | drop_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_open <= 4'd0;
      drop_last   <= 4'd0;
      drop_before <= 4'd0;
    end else begin
      for (int tag = 0; tag < 4; tag++) begin
        if (evt_accept && evt_tag == tag[1:0]) engine_open[tag] <= 1'b1;
        else if (lines_done && lines_done_tag == tag[1:0]) engine_open[tag] <= 1'b0;
      end
      drop_last   <= drop_now;
      drop_before <= drop_last;
    end
  end

  accept_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) evt_accept |-> !engine_open[evt_tag])
  else $error("top: event of tag %0d handed to the engine while still open", evt_tag);

  lines_done_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n) lines_done |-> engine_open[lines_done_tag])
  else $error("top: lines done for tag %0d, which the engine never took", lines_done_tag);

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    output_of_open_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        ot_valid[u] && !drop_recent[ot_tag[2*u+:2]]
        |-> engine_open[ot_tag[2*u+:2]])
    else
      $error("top: unit %0d offers output of tag %0d after its lines were done", u, ot_tag[2*u+:2]);
  end

endmodule

bind dwd_top dwd_top_checker #(
    .UNITS(UNITS)
) u_top_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pready    (s_apb_pready),
    .tbl_valid       (tbl_valid),
    .tbl_ready_ingest(tbl_ready_ingest),
    .tbl_ready_focus (tbl_ready_focus),
    .tbl_ready_apod  (tbl_ready_apod),
    .tbl_ready_coef  (tbl_ready_coef),
    .tbl_ready_iq    (tbl_ready_iq),
    .evt_accept      (evt_accept),
    .evt_tag         (evt_tag),
    .drop_valid      (drop_valid),
    .drop_tag        (drop_tag),
    .lines_done      (lines_done),
    .lines_done_tag  (lines_done_tag),
    .ot_valid        (ot_valid),
    .ot_tag          (ot_tag)
);

