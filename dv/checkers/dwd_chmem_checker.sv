// Assertions on the channel memory: write landing, port use, answers
`include "dwd_defs.vh"

module dwd_chmem_checker #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 wr_valid,
    input wire [((LANES == 16) ? 4 : 3) - 1:0] wr_group,
    input wire [                          8:0] wr_slot,
    input wire [               `DWD_TAG_W-1:0] wr_tag,
    input wire                                 cap_valid,
    input wire                                 cap_start,
    input wire [               `DWD_TAG_W-1:0] cap_tag,
    input wire                                 cap_begin,
    input wire                                 cap_end,
    input wire [               `DWD_TAG_W-1:0] cap_report_tag,
    input wire                                 write_valid_reg,
    input wire [((LANES == 16) ? 13 : 12) - 1:0] write_address_reg,
    input wire [                    LANES-1:0] rq_valid,
    input wire [                    LANES-1:0] rq_ready,
    input wire [         `DWD_TAG_W*LANES-1:0] rq_tag,
    input wire [((LANES == 16) ? 4 : 3)*LANES-1:0] rq_group,
    input wire [                 16*LANES-1:0] rq_word,
    input wire [                  2*LANES-1:0] read_status,
    input wire [                    LANES-1:0] rs_valid,
    input wire [                  2*LANES-1:0] rs_status,
    input wire [16*((LANES == 16) ? 16 : 8)-1:0] issued,
    input wire [                         15:0] landed_samples,
    input wire [               `DWD_TAG_W-1:0] landed_tag
);

  `include "dwd_build.vh"

  localparam integer TAG_W = `DWD_TAG_W;

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  // A fire that starts a capture retires the tag's previous capture
  wire arm = cap_valid && cap_start;

  // writes land in the next cycle, at the addressed slot
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
                   wr_valid |=> write_valid_reg && (write_address_reg == $past({wr_group, wr_slot})))
  else $error("write did not land one cycle after issue");

  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      write_valid_reg |-> $past(wr_valid))
  else $error("bank write without an issued word");

  // landed counts only grow, by one word per write
  genvar group;
  generate
    for (group = 0; group < GROUPS_MAX; group = group + 1) begin : g_group
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
                       (issued[16*group+:16] == $past(issued[16*group+:16])) ||
                       (issued[16*group+:16] == $past(issued[16*group+:16]) + 16'd1))
      else $error("landed count of group %0d moved back", group);
    end
  endgenerate

  // The landed count of a capture never falls. It reaches the output three
  // cycles after the begin, so the check waits that long. A fire of the
  // landed tag restarts the count at zero.
  logic [1:0] since_begin;

  always_ff @(posedge clk) begin
    if (!rst_n || cap_begin || arm) begin
      since_begin <= 2'd0;
    end else if (since_begin != 2'd3) begin
      since_begin <= since_begin + 2'd1;
    end
  end

  landed_grows :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
                   since_begin == 2'd3 && !cap_begin && $stable(landed_tag) |->
                   landed_samples >= $past(landed_samples))
  else $error("landed samples of tag %0d fell from %0d to %0d", landed_tag, $past(landed_samples),
              landed_samples);

  // From the cycle after a tag's fire until its new capture writes a word,
  // the landed count of that tag is zero, whatever the old capture had.
  logic [3:0] fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= 4'd0;
    end else begin
      if (wr_valid) fresh[wr_tag] <= 1'b0;
      if (arm) fresh[cap_tag] <= 1'b1;
    end
  end

  landed_after_fire :
  assert property (@(posedge clk) disable iff (!rst_n) fresh[landed_tag] |-> landed_samples == 16'd0)
  else $error("landed samples of tag %0d are %0d before its new capture wrote", landed_tag,
              landed_samples);

  // per lane: one port use per cycle, answers three cycles after acceptance
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire accept = rq_valid[lane] && rq_ready[lane];

      // The bank read in the next cycle must find the port free, so no word
      // can change between the lookup and the read.
      assert property (@(posedge clk) disable iff (!rst_n) accept |-> !wr_valid)
      else $error("lane %0d read accepted against a write", lane);

      assert property (@(posedge clk) disable iff (!rst_n) accept |=> !write_valid_reg)
      else $error("lane %0d bank read collides with a write", lane);

      assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##3 rs_valid[lane])
      else $error("lane %0d request not answered", lane);

      // Accepts and their statuses of the last three cycles are kept here
      // rather than taken with $past of the generate-local wire, which the
      // two simulators do not evaluate alike
      logic [2:0] accepted;
      logic [5:0] accepted_status;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          accepted <= 3'd0;
        end else begin
          accepted <= {accepted[1:0], accept};
        end
        accepted_status <= {accepted_status[3:0], read_status[2*lane+:2]};
      end

      assert property (@(posedge clk) disable iff (!rst_n) rs_valid[lane] |-> accepted[2])
      else $error("lane %0d answer without a request", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
                       rs_valid[lane] |-> rs_status[2*lane+:2] == accepted_status[5:4])
      else $error("lane %0d answer status changed in flight", lane);
    end
  endgenerate

  // Every slot remembers the sequence number of its last word. An arrived
  // answer must name exactly that word when it is accepted.
  int slot_sequence[GROUPS_MAX*512];
  int next_sequence[GROUPS_MAX];
  int base[4][GROUPS_MAX];
  bit known[4][GROUPS_MAX];

  initial begin
    for (int index = 0; index < GROUPS_MAX * 512; index++) slot_sequence[index] = -1;
    for (int g = 0; g < GROUPS_MAX; g++) next_sequence[g] = 0;
  end

  // A reset forgets every landed word, as the tracker does
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < GROUPS_MAX * 512; index++) slot_sequence[index] = -1;
      for (int g = 0; g < GROUPS_MAX; g++) begin
        next_sequence[g] = 0;
        for (int t = 0; t < 4; t++) known[t][g] = 0;
      end
    end else begin
      for (int j = 0; j < LANES; j++) begin
        int g, t, word, expected, slot;
        if (rq_valid[j] && rq_ready[j]) begin
          g = int'(rq_group[GROUP_W*j+:GROUP_W]);
          t = int'(rq_tag[TAG_W*j+:TAG_W]);
          word = int'($signed(rq_word[16*j+:16]));
          expected = -1;
          slot = 0;
          if (read_status[2*j+:2] == `DWD_RD_ARRIVED) begin
            if (!known[t][g] || word < 0) begin
              $error("lane %0d arrived answer for a word never written", j);
            end else begin
              expected = base[t][g] + word;
              slot = g * 512 + (expected % 512);
              if (slot_sequence[slot] != expected)
                $error("lane %0d accepted word %0d whose slot holds another", j, word);
            end
          end
        end
      end
      if (cap_begin) begin
        for (int g = 0; g < GROUPS_MAX; g++) known[cap_report_tag][g] = 0;
      end
      if (arm) begin
        for (int g = 0; g < GROUPS_MAX; g++) known[cap_tag][g] = 0;
      end
      if (wr_valid) begin
        if (!known[wr_tag][wr_group]) begin
          known[wr_tag][wr_group] = 1;
          base[wr_tag][wr_group] = next_sequence[wr_group];
        end
        slot_sequence[wr_group*512+wr_slot] = next_sequence[wr_group];
        if (wr_slot != next_sequence[wr_group] % 512) $error("group %0d write out of sequence", wr_group);
        next_sequence[wr_group]++;
      end
    end
  end

  // Capture bounds per event and group. The words of a group are final once
  // the end is reported or a newer capture has written that group.
  int  words_of[4][GROUPS_MAX];
  bit  ended_of[4];
  bit  closed_of[4][GROUPS_MAX];
  bit  wrote_of[4][GROUPS_MAX];
  bit  newer_of[4][4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 4; t++) begin
        ended_of[t] <= 1'b0;
        for (int g = 0; g < GROUPS_MAX; g++) begin
          words_of[t][g]  <= 0;
          closed_of[t][g] <= 1'b0;
          wrote_of[t][g]  <= 1'b0;
        end
        for (int u = 0; u < 4; u++) newer_of[t][u] <= 1'b0;
      end
    end else begin
      if (cap_end) ended_of[cap_report_tag] <= 1'b1;
      if (arm) begin
        ended_of[cap_tag] <= 1'b0;
        for (int g = 0; g < GROUPS_MAX; g++) begin
          words_of[cap_tag][g]  <= 0;
          closed_of[cap_tag][g] <= 1'b0;
          wrote_of[cap_tag][g]  <= 1'b0;
        end
      end
      if (cap_begin) begin
        ended_of[cap_report_tag] <= 1'b0;
        for (int g = 0; g < GROUPS_MAX; g++) begin
          words_of[cap_report_tag][g]  <= 0;
          closed_of[cap_report_tag][g] <= 1'b0;
          wrote_of[cap_report_tag][g]  <= 1'b0;
        end
        for (int t = 0; t < 4; t++) begin
          newer_of[t][cap_report_tag] <= (t != int'(cap_report_tag));
          newer_of[cap_report_tag][t] <= 1'b0;
        end
      end
      if (wr_valid) begin
        words_of[wr_tag][wr_group] <= words_of[wr_tag][wr_group] + 1;
        wrote_of[wr_tag][wr_group] <= 1'b1;
        for (int t = 0; t < 4; t++) begin
          if (wrote_of[t][wr_group] && newer_of[t][wr_tag]) closed_of[t][wr_group] <= 1'b1;
        end
      end
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bound
      wire [TAG_W-1:0] tag = rq_tag[TAG_W*lane+:TAG_W];
      wire [GROUP_W-1:0] group = rq_group[GROUP_W*lane+:GROUP_W];
      wire [15:0] word = rq_word[16*lane+:16];
      wire accept = rq_valid[lane] && rq_ready[lane];
      wire ended = ended_of[tag];
      wire final_words = ended || closed_of[tag][group];
      wire beyond = !word[15] && (int'(word) >= words_of[tag][group]);
      wire outside = word[15] || (final_words && beyond);

      // OUTSIDE exactly for words before the capture or past its final end
      outside_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept |-> (read_status[2*lane+:2] == `DWD_RD_OUTSIDE) == outside)
      else $error("lane %0d word %0d answered %0d against the capture bounds", lane, $signed(word),
                  read_status[2*lane+:2]);

      // A word past the last one written so far waits until the end is known
      not_yet_waits :
      assert property (@(posedge clk) disable iff (!rst_n) accept && !word[15] |-> !beyond || final_words)
      else $error("lane %0d word %0d accepted before it landed", lane, word);

      // Once the end is registered, a held request goes in its first cycle
      // without a write in it or the cycle before
      ended_never_waits :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
                       rq_valid[lane] && $past(rq_valid[lane] && !rq_ready[lane]) &&
                       $stable({tag, group, word}) && $past(ended) && ended && !wr_valid &&
                       !$past(wr_valid) |-> rq_ready[lane])
      else $error("lane %0d request of an ended capture waits", lane);
    end
  endgenerate

endmodule

bind dwd_chmem dwd_chmem_checker #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_chmem_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .wr_valid         (wr_valid),
    .wr_group         (wr_group),
    .wr_slot          (wr_slot),
    .wr_tag           (wr_tag),
    .cap_valid        (cap_valid),
    .cap_start        (cap_start),
    .cap_tag          (cap_tag),
    .cap_begin        (cap_begin),
    .cap_end          (cap_end),
    .cap_report_tag   (cap_report_tag),
    .write_valid_reg  (write_valid_reg),
    .write_address_reg(write_address_reg),
    .rq_valid         (rq_valid),
    .rq_ready         (rq_ready),
    .rq_tag           (rq_tag),
    .rq_group         (rq_group),
    .rq_word          (rq_word),
    .read_status      (read_status),
    .rs_valid         (rs_valid),
    .rs_status        (rs_status),
    .issued           (u_tracker.issued_reg),
    .landed_samples   (landed_samples),
    .landed_tag       (landed_tag)
);
