// Formal harness of the arrival tracker, small build, requests on a free lane
`include "dwd_defs.vh"

module tracker_formal (
    input logic         clk,
    input logic         fire_valid,
    input logic         fire_start,
    input logic [  1:0] fire_tag,
    input logic         wr_valid,
    input logic [  2:0] wr_group,
    input logic [  1:0] wr_tag,
    input logic         cap_begin,
    input logic         cap_end,
    input logic [  1:0] cap_report_tag,
    input logic [  4:0] cap_report_groups,
    input logic [ 15:0] cap_end_samples,
    input logic         request_valid,
    input logic [  1:0] request_tag,
    input logic [  2:0] request_group,
    input logic [ 15:0] request_word,
    input logic [  1:0] tag_seed,
    input logic [  2:0] group_seed,
    input logic [  2:0] lane_seed,
    input logic [  7:0] other_valid,
    input logic [ 15:0] other_tag,
    input logic [ 23:0] other_group,
    input logic [127:0] other_word
);

  localparam integer LANES = 8;
  localparam integer UNITS = 4;
  localparam logic [15:0] RING_WORDS = `DWD_RING_WORDS;
  localparam logic [15:0] AGE_MAX = 16'h7000;

  // Reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // One capture and group stand for all, loaded from free inputs in reset
  logic [1:0] watched_tag;
  logic [2:0] watched_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_tag   <= tag_seed;
      watched_group <= group_seed;
    end
  end

  // The watched lane is chosen in reset, as the capture and group are, so one
  // proof holds for every lane. The other lanes only read the shared tables
  // and take free requests.
`ifdef COVER_LANE
  // Covers look at one lane other than 0, which keeps them short
  wire [2:0] watched_lane = 3'(`COVER_LANE);
`else
  logic [2:0] watched_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) watched_lane <= lane_seed;
  end
`endif

  wire [LANES-1:0] lane_mask = 8'd1 << watched_lane;
  logic [LANES-1:0] rq_valid;
  logic [2*LANES-1:0] rq_tag;
  logic [3*LANES-1:0] rq_group;
  logic [16*LANES-1:0] rq_word;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
`ifdef LANDED
      rq_valid[lane] = 1'b0;
`else
      rq_valid[lane] = lane_mask[lane] ? request_valid : other_valid[lane];
`endif
      rq_tag[2*lane+:2] = lane_mask[lane] ? request_tag : other_tag[2*lane+:2];
      rq_group[3*lane+:3] = lane_mask[lane] ? request_group : other_group[3*lane+:3];
      rq_word[16*lane+:16] = lane_mask[lane] ? request_word : other_word[16*lane+:16];
    end
  end

  logic [LANES-1:0] rq_ready;
  logic request_ready;
  logic [1:0] status;
  logic [12*LANES-1:0] read_address;
  logic [2*LANES-1:0] read_status;
  logic [15:0] landed_samples;
  logic [1:0] landed_tag;
  logic [3:0] capture_open;

  dwd_arrival_tracker #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cap_valid        (fire_valid),
      .cap_start        (fire_start),
      .cap_tag          (fire_tag),
      .wr_valid         (wr_valid),
      .wr_group         (wr_group),
      .wr_tag           (wr_tag),
      .cap_begin        (cap_begin),
      .cap_end          (cap_end),
      .cap_report_tag   (cap_report_tag),
      .cap_report_groups(cap_report_groups),
      .cap_end_samples  (cap_end_samples),
      .rq_valid         (rq_valid),
      .rq_ready         (rq_ready),
      .rq_tag           (rq_tag),
      .rq_group         (rq_group),
      .rq_word          (rq_word),
      .read_address     (read_address),
      .read_status      (read_status),
      .landed_samples   (landed_samples),
      .landed_tag       (landed_tag),
      .capture_open     (capture_open)
  );

  assign status = read_status[2*watched_lane+:2];
  assign request_ready = rq_ready[watched_lane];

  // Captures as the ingest reports them
  logic [ 3:0] open;
  logic [ 3:0] begun;
  logic [ 3:0] newer;
  logic [ 4:0] watched_groups;
  logic        watched_ended;
  logic        ended_before;
  logic        known;
  logic        final_words;
  logic        handed_over;
  logic        passed;
  logic        any_begun;
  logic [ 1:0] last_begun;
  wire         watched_begin = cap_begin && (cap_report_tag == watched_tag);
  wire         arm = fire_valid && fire_start;
  wire         watched_arm = arm && (fire_tag == watched_tag);
  logic        retired;
  logic [15:0] written;
  logic [15:0] age;

  wire         watched_write = wr_valid && (wr_group == watched_group);
  wire  [15:0] last_samples = cap_end_samples - 16'd1;
  wire  [17:0] phase = {16'd0, ~watched_group[1:0]};
  wire  [17:0] last_word = ({2'b00, last_samples} + phase) >> 2;
  wire  [15:0] words_at_end = (cap_end_samples == 16'd0) ? 16'd0 : last_word[15:0] + 16'd1;

  always_comb begin
    if (rst_n) begin
      // begin and end reports never share a cycle
      assume (!(cap_begin && cap_end));

      // A tag fires again only after its previous capture has ended
      if (arm) begin
        assume (!open[fire_tag]);
      end

      // tags begin in ring order, with at most the previous capture still open
      if (cap_begin) begin
        assume (!open[cap_report_tag] && (!any_begun || (cap_report_tag == last_begun + 2'd1)));
        assume (open == 4'd0 || open == 4'd1 || open == 4'd2 || open == 4'd4 || open == 4'd8);
        assume ((cap_report_groups != 5'd0) && (cap_report_groups <= 5'd8));
      end

      // an end follows its begin and reports as many samples as the group's
      // words hold, with zero padding on both sides
      if (cap_end) begin
        assume (open[cap_report_tag]);
      end
      if (cap_end && (cap_report_tag == watched_tag)) begin
        assume (written == (({2'b00, watched_group} < watched_groups) ? words_at_end : 16'd0));
      end

      // words come between the begin and the end of their capture
      if (wr_valid) begin
        assume (open[wr_tag] && !(cap_end && (cap_report_tag == wr_tag)));
        assume (!(cap_begin && (cap_report_tag == wr_tag)));
      end

      // only active groups write, and a group finishes one capture's words
      // before the next capture's
      if (watched_write && (wr_tag == watched_tag)) begin
        assume ({2'b00, watched_group} < watched_groups);
        assume (!passed);
      end
      if (watched_write && known && (wr_tag != watched_tag)) begin
        assume (newer[wr_tag]);
      end

`ifdef LANDED
      // One capture of one group, so the group's word count is the whole story
      assume (!cap_begin || ((cap_report_tag == watched_tag) && (cap_report_groups == 5'd1)));
      assume (watched_group == 3'd0);
`endif

      // The engine finishes with a capture long before its group wraps the
      // 16-bit word sequence.
      assume (age < AGE_MAX);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open          <= 4'd0;
      begun         <= 4'd0;
      newer         <= 4'd0;
      any_begun     <= 1'b0;
      watched_ended <= 1'b0;
      ended_before  <= 1'b0;
      known         <= 1'b0;
      passed        <= 1'b0;
      written       <= 16'd0;
      age           <= 16'd0;
      retired       <= 1'b0;
    end else begin
      ended_before <= watched_ended;

      // The fire of the watched tag retires its old capture, as a begin does
      if (watched_arm) begin
        newer         <= 4'd0;
        watched_ended <= 1'b0;
        ended_before  <= 1'b0;
        known         <= 1'b0;
        passed        <= 1'b0;
        written       <= 16'd0;
        age           <= 16'd0;
        retired       <= known;
      end
      if (cap_begin) begin
        any_begun             <= 1'b1;
        last_begun            <= cap_report_tag;
        open[cap_report_tag]  <= 1'b1;
        begun[cap_report_tag] <= 1'b1;
        newer[cap_report_tag] <= 1'b1;
        if (cap_report_tag == watched_tag) begin
          newer          <= 4'd0;
          watched_groups <= cap_report_groups;
          watched_ended  <= 1'b0;
          ended_before   <= 1'b0;
          known          <= 1'b0;
          passed         <= 1'b0;
          written        <= 16'd0;
          age            <= 16'd0;
        end
      end
      if (cap_end) begin
        open[cap_report_tag] <= 1'b0;
        if (cap_report_tag == watched_tag) begin
          watched_ended <= 1'b1;
        end
      end
      if (watched_write && (wr_tag == watched_tag)) begin
        known   <= 1'b1;
        written <= written + 16'd1;
      end
      if (watched_write && !watched_begin && !watched_arm && (known || (wr_tag == watched_tag))) begin
        age <= age + 16'd1;
      end
      if (watched_write && !watched_begin && !watched_arm && (wr_tag != watched_tag) && newer[wr_tag]) begin
        passed <= 1'b1;
      end
    end
  end

  // A newer capture writing the group closes the words of this one
  assign handed_over = known && passed;
  assign final_words = watched_ended || handed_over;

`ifdef INDUCTION
  // Strengthening invariants: the tracker's state for the watched capture
  // against the harness's own count of its words. The request stage is a
  // cycle deep and is covered by the induction depth.
  localparam integer GROUPS = 8;

  logic [15:0] watched_samples;

  always_ff @(posedge clk) begin
    if (rst_n && cap_end && (cap_report_tag == watched_tag)) begin
      watched_samples <= cap_end_samples;
    end
  end

  wire [4:0] entry = {watched_tag, watched_group};
  wire [15:0] issued_now = dut.issued_reg[16*watched_group+:16];
  wire [15:0] base_now = dut.base_reg[16*entry+:16];
  wire [15:0] closed_words_now = dut.closed_words_reg[16*entry+:16];
  wire [15:0] end_last = watched_samples - 16'd1;
  wire [17:0] end_word = ({2'b00, end_last} + phase) >> 2;
  wire [15:0] end_words = (watched_samples == 16'd0) ? 16'd0 : end_word[15:0] + 16'd1;
  wire group_active = {2'b00, watched_group} < watched_groups;
  logic newer_wrote;

  always_comb begin
    newer_wrote = 1'b0;
    for (int tag = 0; tag < 4; tag++) begin
      if (newer[tag] && dut.known_reg[tag*GROUPS+watched_group]) newer_wrote = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      known_matches : assert ((known == dut.known_reg[entry]) && !newer[watched_tag]);
      open_matches : assert (open == dut.open_reg);
      ended_matches : assert (watched_ended == dut.ended_reg[watched_tag]);
      if (!known) begin
        unknown_is_empty : assert ((written == 16'd0) && (age == 16'd0) && !dut.closed_reg[entry]);
      end
      if (known) begin
        age_is_distance : assert (issued_now - base_now == age);
        written_within_age : assert ((written != 16'd0) && (written <= age) && group_active);
      end
      if (known && !passed) begin
        sole_writer :
        assert ((age == written) && dut.writer_valid_reg[watched_group] &&
                              (dut.writer_reg[2*watched_group+:2] == watched_tag) &&
                              !dut.closed_reg[entry]);
      end
      if (known && passed) begin
        closed_at_written :
        assert (dut.closed_reg[entry] && (closed_words_now == written) &&
                                    dut.writer_valid_reg[watched_group] &&
                                    (dut.writer_reg[2*watched_group+:2] != watched_tag));
      end
      if (newer_wrote) begin
        newer_wrote_passed : assert (passed);
      end
      if (watched_ended) begin
        ended_samples :
        assert (!open[watched_tag] && (dut.samples_reg[watched_tag] == watched_samples) &&
                                (written == (group_active ? end_words : 16'd0)));
      end
`ifdef LANDED
      // One capture of one group, so the current capture is the watched one
      if (any_begun) begin
        one_capture :
        assert ((dut.current_tag_reg == watched_tag) &&
                              (dut.current_groups_reg == 5'd1) && dut.skip_last_word_reg &&
                              (watched_groups == 5'd1) && !passed && (newer == 4'd0) &&
                              ((open & ~(4'd1 << watched_tag)) == 4'd0));
      end else begin
        none_begun :
        assert ((dut.current_groups_reg == 5'd0) && !known && (open == 4'd0) &&
                             (dut.ended_reg == 4'd0));
      end
      if (dut.u_counts.fresh[watched_tag]) begin
        fresh_is_empty : assert (!known && (written == 16'd0));
      end
`endif
    end
  end
`endif

  // Requests hold until taken and come only for a begun capture. A tag is
  // begun again only once the engine is done with its previous capture.
  logic        held_valid;
  logic [ 1:0] held_tag;
  logic [ 2:0] held_group;
  logic [15:0] held_word;
  logic        held_quiet;

  always_ff @(posedge clk) begin
    held_valid <= rst_n && request_valid && !request_ready;
    held_tag   <= request_tag;
    held_group <= request_group;
    held_word  <= request_word;
    held_quiet <= !wr_valid;
  end

  always_comb begin
    if (rst_n && held_valid) begin
      assume (request_valid && (request_tag == held_tag) && (request_group == held_group) &&
              (request_word == held_word));
    end
    if (rst_n && request_valid) begin
      assume (begun[request_tag] && !(cap_begin && (cap_report_tag == request_tag)));
    end
  end

  // Answers for the watched capture and group
  wire accept = rst_n && request_valid && request_ready;
  wire watched_request = (request_tag == watched_tag) && (request_group == watched_group);
  wire negative = request_word[15];
  wire landed = !negative && (request_word < written);
  wire [16:0] reuse_limit = {1'b0, request_word} + {1'b0, RING_WORDS};
  wire rewritten = {1'b0, age} > reuse_limit;

`ifndef LANDED
  // The landed task makes no requests, and leaves the answers to the others
  always_comb begin
    if (rst_n && ((rq_valid & rq_ready) != '0)) begin
      accept_without_write : assert (!wr_valid);
    end
    if (accept && watched_request) begin
      if (status == `DWD_RD_ARRIVED) begin
        arrived_only_landed : assert (landed);
        arrived_not_rewritten : assert (!rewritten);
      end
      if (status == `DWD_RD_OVERWRITTEN) begin
        overwritten_only_rewritten : assert (landed && rewritten);
      end
      outside_exact :
      assert ((status == `DWD_RD_OUTSIDE) == (negative || (final_words && !landed)));
    end

    // Once the end is registered, a held request goes at the first quiet cycle
    if (rst_n && ended_before && held_valid && held_quiet && !wr_valid && watched_request) begin
      ended_never_waits : assert (request_ready);
    end
  end
`endif

`ifdef COVER
`ifndef LANDED
  // Every antecedent above is reached, each answer for the watched capture
  // included, so no assertion passes only because its case never comes.
  wire  past_end = accept && watched_request && !negative && !landed && final_words;

  // An acceptance right after one, through the lookup of the next word
  logic accept_before;
  always_ff @(posedge clk) accept_before <= accept;
  wire following = accept_before && accept && watched_request;

  always_comb begin
    if (rst_n) begin
      cover_accept : cover (accept);
      cover_other_lane_accept : cover ((rq_valid & rq_ready & ~lane_mask) != '0);
      cover_arrived : cover (accept && watched_request && (status == `DWD_RD_ARRIVED));
      cover_overwritten : cover (accept && watched_request && (status == `DWD_RD_OVERWRITTEN));
      cover_outside_negative : cover (accept && watched_request && negative);
      cover_outside_ended : cover (past_end && watched_ended);
      cover_outside_handed_over : cover (past_end && !watched_ended && handed_over);
      cover_ended_held :
      cover (ended_before && held_valid && held_quiet && !wr_valid && watched_request);
      cover_retired_answered : cover (retired && accept && watched_request);
      cover_following_arrived : cover (following && (status == `DWD_RD_ARRIVED));
      cover_following_outside_ended : cover (following && past_end && watched_ended);
      cover_following_outside_handed_over :
      cover (following && past_end && !watched_ended && handed_over);
      cover_following_retired : cover (following && retired);
    end
  end
`endif
`endif

endmodule

// Word counts and the landed sample count, bound into the tracker
module tracker_counts (
    input logic         clk,
    input logic         rst_n,
    input logic         cap_valid,
    input logic         cap_start,
    input logic [  1:0] cap_tag,
    input logic         cap_begin,
    input logic         wr_valid,
    input logic [  1:0] wr_tag,
    input logic [127:0] issued_reg,
    input logic [ 15:0] landed_samples,
    input logic [  1:0] landed_tag
);

  logic         checked;
  logic [127:0] issued_before;
  logic [ 15:0] landed_before;
  logic [  1:0] landed_tag_before;
  logic [  1:0] since_begin;
  logic [  3:0] fresh;
  logic [  3:0] wrote_before;
  wire          arm = cap_valid && cap_start;

  always_ff @(posedge clk) begin
    checked           <= rst_n;
    issued_before     <= issued_reg;
    landed_before     <= landed_samples;
    landed_tag_before <= landed_tag;
    if (!rst_n) begin
      fresh        <= 4'd0;
      wrote_before <= 4'd0;
    end else begin
      if (wr_valid) fresh[wr_tag] <= 1'b0;
      if (wr_valid) wrote_before[wr_tag] <= 1'b1;
      if (arm) fresh[cap_tag] <= 1'b1;
    end
    if (!rst_n || cap_begin || arm) begin
      since_begin <= 2'd0;
    end else if (since_begin != 2'd3) begin
      since_begin <= since_begin + 2'd1;
    end
  end

  always_comb begin
    if (rst_n && checked) begin
      // issued counts grow by at most one word
      for (int group = 0; group < 8; group++) begin
        assert ((issued_reg[16*group+:16] == issued_before[16*group+:16]) ||
                (issued_reg[16*group+:16] == issued_before[16*group+:16] + 16'd1));
      end
    end
`ifdef LANDED
    // The landed count reaches the output three cycles after a begin or fire
    if (rst_n && checked && (since_begin == 2'd3) && !cap_begin && !arm &&
        (landed_tag == landed_tag_before)) begin
      landed_grows : assert (landed_samples >= landed_before);
    end

    // A fire restarts its tag's count at zero until the new capture writes
    if (rst_n && fresh[landed_tag]) begin
      landed_zero_after_fire : assert (landed_samples == 16'd0);
    end
`endif
  end

`ifdef COVER
`ifdef LANDED
  always_comb begin
    if (rst_n && checked) begin
      cover_landed_grows :
      cover ((since_begin == 2'd3) && !cap_begin && !arm &&
                                  (landed_tag == landed_tag_before) &&
                                  (landed_samples > landed_before));
      cover_landed_after_fire :
      cover (fresh[landed_tag] && (landed_before != 16'd0) && wrote_before[landed_tag]);
    end
  end
`endif
`endif

endmodule

bind dwd_arrival_tracker tracker_counts u_counts (
    .clk           (clk),
    .rst_n         (rst_n),
    .cap_valid     (cap_valid),
    .cap_start     (cap_start),
    .cap_tag       (cap_tag),
    .cap_begin     (cap_begin),
    .wr_valid      (wr_valid),
    .wr_tag        (wr_tag),
    .issued_reg    (issued_reg),
    .landed_samples(landed_samples),
    .landed_tag    (landed_tag)
);
