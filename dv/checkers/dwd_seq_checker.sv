// Fire binding, event table order and status writes, bound into every dwd_seq
`include "dwd_defs.vh"

module dwd_seq_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ctrl_enable,
    input logic                  ctrl_abort,
    input logic                  ring_clear,
    input logic [          39:0] ring_base,
    input logic [          11:0] ring_head,
    input logic                  tx_fire,
    input logic                  cap_valid,
    input logic                  cap_start,
    input logic                  cap_drop,
    input logic [           1:0] cap_tag,
    input logic                  cap_end,
    input logic [           1:0] cap_report_tag,
    input logic                  fire_bind,
    input logic                  fire_owe,
    input logic                  fire_ignore,
    input logic                  bind_commit,
    input logic [           1:0] fire_tag,
    input logic [           3:0] fired,
    input logic [           3:0] live_mask,
    input logic [           2:0] alloc_ptr,
    input logic [           2:0] fire_ptr,
    input logic [           2:0] evt_ptr,
    input logic [           2:0] done_ptr,
    input logic                  stat_done,
    input logic                  fetch_idle,
    input logic                  commit,
    input logic                  commit_ok,
    input logic                  read_error,
    input logic                  evt_valid,
    input logic                  evt_ready_focus,
    input logic                  evt_ready_apod,
    input logic [           1:0] evt_tag,
    input logic                  desc_rq_valid,
    input logic                  desc_rq_ready,
    input logic [          39:0] desc_rq_addr,
    input logic [           7:0] desc_rq_len,
    input logic                  stat_wq_valid,
    input logic                  stat_wq_ready,
    input logic [          39:0] stat_wq_addr,
    input logic [           7:0] stat_wq_len,
    input logic                  stat_wd_valid,
    input logic                  stat_wd_ready,
    input logic [         127:0] stat_wd_data,
    input logic                  stat_wd_last,
    input logic                  head_ready,
    input logic                  head_aborted,
    input logic [          10:0] head_unit_flags,
    input logic [          11:0] head_index,
    input logic [          31:0] head_spread,
    input logic [          15:0] head_samples,
    input logic [          31:0] head_fire_seq,
    input logic                  drop_valid,
    input logic [           1:0] drop_tag,
    input logic                  head_compound,
    input logic [           1:0] head_set,
    input logic [`DWD_HDR_W-1:0] alloc_header
);

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  wire [2:0] live = alloc_ptr - done_ptr;
  wire [2:0] fired_count = fire_ptr - done_ptr;
  wire [2:0] offered_count = evt_ptr - done_ptr;

  // every fire is bound, owed or ignored, and only counted fires reach the ingest
  fire_has_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fire |-> $onehot(
      {fire_bind, fire_owe, fire_ignore}
  ));

  no_outcome_without_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_fire |-> !fire_bind && !fire_owe && !fire_ignore);

  counted_fire_answered :
  assert property (@(posedge clk) disable iff (!rst_n) fire_bind || fire_owe |=> cap_valid);

  // The capture started last, and whether a later beat or its end report
  // closed it
  logic [1:0] started_tag;
  logic       started_open;
  logic       started_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_tag   <= 2'd0;
      started_open  <= 1'b0;
      started_ended <= 1'b0;
    end else begin
      if (cap_valid) begin
        started_tag   <= cap_tag;
        started_open  <= cap_start;
        started_ended <= 1'b0;
      end
      if (cap_end && (cap_report_tag == started_tag)) started_ended <= 1'b1;
    end
  end

  // A beat that answers no fire ends the running capture of a dropped event
  answer_needs_fire_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last)) cap_valid && !$past(
      fire_bind || fire_owe
  ) |-> !cap_start && drop_valid && (drop_tag == cap_tag) && started_open &&
      (started_tag == cap_tag));

  // This one looks two cycles back, so it waits that long after a reset
  logic [1:0] reset_recent;

  always_ff @(posedge clk) reset_recent <= {reset_recent[0], !rst_n};

  drop_ends_running_capture :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(|reset_recent))
      drop_valid && !$past(
      fire_bind || fire_owe
  ) && !$past(
      fire_bind || fire_owe, 2
  ) && $past(
      started_open && !started_ended
  ) && ($past(
      started_tag
  ) == drop_tag) |-> cap_valid && !cap_start && (cap_tag == drop_tag));

  // The drop mark tells the ingest that no fire ended the capture
  drop_marks_beats_without_fire :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      cap_valid |-> (cap_drop == !$past(
      fire_bind || fire_owe
  )))
  else $error("capture beat with a wrong drop mark");

  drop_mark_only_on_beats :
  assert property (@(posedge clk) disable iff (!rst_n) cap_drop |-> cap_valid)
  else $error("drop mark without a capture beat");

  start_needs_binding :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      cap_start |-> cap_valid && $past(fire_bind));

  // a fire binds to a live entry that has not fired, exactly once
  bind_to_unfired_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_bind && !bind_commit |-> live_mask[fire_tag] && !fired[fire_tag]);

  bound_entry_stays_fired :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      fire_bind |=> fired[$past(fire_tag)]);

  // table order: done <= offered <= fired <= allocated, at most four live
  table_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (live <= 3'd4) && (fired_count <= live) && (offered_count <= fired_count));

  // entries are freed only by a completed status write
  free_after_status :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last)) done_ptr != $past(
      done_ptr
  ) |-> $past(
      stat_done
  ));

  head_moves_with_status :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last)) ring_head != $past(
      ring_head
  ) |-> $past(
      stat_done
  ) || $past(
      ring_clear
  ));

  // status writes go to the slot at the head, so they follow ring order
  status_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_wq_valid |-> stat_wq_addr == ring_base + {17'd0, ring_head, 11'd0} + 40'h70);

  status_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) stat_wq_valid |-> stat_wq_len == 8'd0);

  status_record_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_wd_valid |-> stat_wd_last && stat_wd_data[`DWD_ST_DONE] &&
      (stat_wd_data[31:16] == {4'd0, ring_head}));

  // The master shows a grant on AW in the next cycle, the status write's first
  // AWVALID. The record written is the head entry as it stands in that cycle,
  // and an abort from the hand-off through the grant is never lost.
  localparam logic [10:0] SET_BY_STATUS = (11'd1 << `DWD_ST_DONE) | (11'd1 << `DWD_ST_INVALID) |
      (11'd1 << `DWD_ST_MISSED) | (11'd1 << `DWD_ST_ABORTED) |
      (11'd1 << `DWD_ST_COMPOUND_BROKEN);

  logic         issue_cycle;
  logic         issue_aborted;
  logic [ 10:0] issue_flags;
  logic [111:0] issue_fields;
  logic         abort_in_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_cycle   <= 1'b0;
      issue_aborted <= 1'b0;
      issue_flags   <= 11'd0;
      issue_fields  <= 112'd0;
      abort_in_wait <= 1'b0;
    end else begin
      issue_cycle <= stat_wq_valid && stat_wq_ready;
      if (issue_cycle) begin
        issue_aborted <= head_aborted;
        issue_flags   <= head_unit_flags & ~SET_BY_STATUS;
        issue_fields  <= {head_fire_seq, 16'd0, head_samples, head_spread, 4'd0, head_index};
      end
      if (head_ready) abort_in_wait <= ctrl_abort;
      else if (stat_wq_valid && ctrl_abort) abort_in_wait <= 1'b1;
    end
  end

  status_record_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_wd_valid |-> (stat_wd_data[`DWD_ST_ABORTED] == issue_aborted) &&
      ((stat_wd_data[10:0] & ~SET_BY_STATUS) == issue_flags) &&
      (stat_wd_data[127:16] == issue_fields))
  else $error("status record differs from the head entry at its first AWVALID");

  abort_before_issue_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_wd_valid && abort_in_wait |-> stat_wd_data[`DWD_ST_ABORTED])
  else $error("abort before the first AWVALID of a status write lost");

  // client handshakes hold
  descriptor_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      desc_rq_valid && !desc_rq_ready |=> desc_rq_valid && $stable(
      {desc_rq_addr, desc_rq_len}
  ));

  descriptor_request_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_rq_valid |-> {1'b0, desc_rq_addr[10:4]} + {1'b0, desc_rq_len} < 8'd128);

  status_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      stat_wq_valid && !stat_wq_ready |=> stat_wq_valid && $stable(
      stat_wq_addr
  ));

  status_data_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      stat_wd_valid && !stat_wd_ready |=> stat_wd_valid && $stable(
      stat_wd_data
  ));

  // An abort withdraws an event that is being offered, so the offer may fall
  // then without a transfer.
  offer_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      evt_valid && !(evt_ready_focus && evt_ready_apod) && !ctrl_abort |=>
      evt_valid && $stable(
      evt_tag
  ));

  offer_of_fired_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> live_mask[evt_tag] && fired[evt_tag]);

  drop_of_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> live_mask[drop_tag]);

  // An abort clears ENABLE in its own cycle, so it never starts a fetch
  abort_clears_enable :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_abort |-> !ctrl_enable);

  // The event of a fetch is live from its start, so an abort never ends a
  // fetch. Only a commit, a read error or a stop does.
  logic enable_prev;
  logic stop_in_fetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_prev   <= 1'b0;
      stop_in_fetch <= 1'b0;
    end else begin
      enable_prev <= ctrl_enable;
      if (enable_prev && !ctrl_enable && !ctrl_abort && !fetch_idle) stop_in_fetch <= 1'b1;
      else if (fetch_idle) stop_in_fetch <= 1'b0;
    end
  end

  fetch_ends_in_commit_error_or_stop :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last)) $rose(
      fetch_idle
  ) |-> $past(
      commit
  ) || read_error || stop_in_fetch);

  // nothing is offered from an abort to the next start
  logic aborted_since_start;

  always_ff @(posedge clk) begin
    if (!rst_n || (ctrl_enable && !enable_prev)) aborted_since_start <= 1'b0;
    else if (ctrl_abort) aborted_since_start <= 1'b1;
  end

  no_offer_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) aborted_since_start |-> !evt_valid);

  enable_needs_empty_table :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      $rose(ctrl_enable) |-> live == 3'd0);

  // Broken bits of the compounding sets, rebuilt from the records written. A
  // failed record sets its set's bit, and an index-0 record clears it unless
  // it failed itself.
  localparam logic [10:0] FAIL_FLAGS = (11'd1 << `DWD_ST_INVALID) | (11'd1 << `DWD_ST_MISSED) |
      (11'd1 << `DWD_ST_OVERRUN) | (11'd1 << `DWD_ST_BUS_ERROR) | (11'd1 << `DWD_ST_ABORTED);

  logic [3:0] set_broken;

  always_ff @(posedge clk) begin
    if (!rst_n) set_broken <= 4'd0;
    else if (stat_wd_valid && stat_wd_ready) begin
      set_broken[head_set] <= (head_compound && set_broken[head_set]) ||
          (|(stat_wd_data[10:0] & FAIL_FLAGS));
    end
  end

  record_broken_by_own_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_wd_valid |-> stat_wd_data[`DWD_ST_COMPOUND_BROKEN] == (head_compound && set_broken[head_set]))
  else $error("COMPOUND_BROKEN differs from the broken bit of the record's set");

  // a committed model 3 event has its lines, focus and zone
  wire [31:0] alloc_control = alloc_header[`DWD_HDR_CONTROL*32+:32];
  wire [31:0] alloc_tx_aperture = alloc_header[`DWD_HDR_TX_APERTURE*32+:32];
  wire [ 5:0] alloc_lines = alloc_tx_aperture[`DWD_TXA_LINES];

  virtual_commit_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_ok && (alloc_control[`DWD_CTL_TX_MODEL] == `DWD_TX_VIRTUAL) |->
      (alloc_lines >= 6'd1) && (alloc_lines <= 6'd32) &&
      (alloc_header[`DWD_HDR_FOCUS*32+:`DWD_POS_W] != '0) &&
      (alloc_header[`DWD_HDR_ZONE*32+:`DWD_POS_W] != '0))
  else $error("model 3 event committed valid with lines, focus or zone out of range");

endmodule

bind dwd_seq dwd_seq_checker u_seq_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_enable        (ctrl_enable),
    .ctrl_abort         (ctrl_abort),
    .ring_clear         (ring_clear),
    .ring_base          (ring_base),
    .ring_head          (ring_head),
    .tx_fire            (tx_fire),
    .cap_valid          (cap_valid),
    .cap_start          (cap_start),
    .cap_drop           (cap_drop),
    .cap_tag            (cap_tag),
    .cap_end            (cap_end),
    .cap_report_tag     (cap_report_tag),
    .fire_bind          (fire_bind),
    .fire_owe           (fire_owe),
    .fire_ignore        (fire_ignore),
    .bind_commit        (bind_commit),
    .fire_tag           (fire_tag),
    .fired              (fired_reg),
    .live_mask          (live_mask),
    .alloc_ptr          (alloc_ptr_reg),
    .fire_ptr           (fire_ptr_reg),
    .evt_ptr            (evt_ptr_reg),
    .done_ptr           (done_ptr_reg),
    .stat_done          (stat_done),
    .fetch_idle         (fetch_idle),
    .commit             (commit),
    .read_error         (read_error),
    .evt_valid          (evt_valid),
    .evt_ready_focus    (evt_ready_focus),
    .evt_ready_apod     (evt_ready_apod),
    .evt_tag            (evt_tag),
    .desc_rq_valid      (desc_rq_valid),
    .desc_rq_ready      (desc_rq_ready),
    .desc_rq_addr       (desc_rq_addr),
    .desc_rq_len        (desc_rq_len),
    .stat_wq_valid      (stat_wq_valid),
    .stat_wq_ready      (stat_wq_ready),
    .stat_wq_addr       (stat_wq_addr),
    .stat_wq_len        (stat_wq_len),
    .stat_wd_valid      (stat_wd_valid),
    .stat_wd_ready      (stat_wd_ready),
    .stat_wd_data       (stat_wd_data),
    .stat_wd_last       (stat_wd_last),
    .head_ready         (head_ready),
    .head_aborted       (aborted_reg[head_tag]),
    .head_unit_flags    (flags_reg[head_tag]),
    .head_index         (index_reg[head_tag]),
    .head_spread        (spread_reg[head_tag]),
    .head_samples       (samples_reg[head_tag]),
    .head_fire_seq      (fire_seq_reg[head_tag]),
    .drop_valid         (drop_valid),
    .drop_tag           (drop_tag),
    .head_compound      (entry_compound[head_tag]),
    .head_set           (entry_set[2*head_tag+:2]),
    .alloc_header       (hdr_table[alloc_tag*`DWD_HDR_W+:`DWD_HDR_W]),
    .commit_ok          (commit_ok)
);
