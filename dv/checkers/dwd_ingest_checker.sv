// Assertions on the ingest: capture control, write order, capture reports
`include "dwd_defs.vh"

module dwd_ingest_checker #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 tx_fire,
    input wire                                 cap_valid,
    input wire                                 cap_start,
    input wire                                 wr_valid,
    input wire [((LANES == 16) ? 4 : 3) - 1:0] wr_group,
    input wire [                          8:0] wr_slot,
    input wire [               `DWD_TAG_W-1:0] wr_tag,
    input wire                                 cap_begin,
    input wire                                 cap_end,
    input wire [               `DWD_TAG_W-1:0] cap_report_tag,
    input wire [                          4:0] cap_report_groups,
    input wire [                         15:0] cap_end_samples,
    input wire                                 pack_overflow,
    input wire                                 close,
    input wire                                 out_of_order
);

  `include "dwd_build.vh"

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  // a started capture always follows a fire
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      cap_valid && cap_start |-> $past(tx_fire))
  else $error("capture started without a fire");

  // Sample times shorter than the pending queues can drain would lose words.
  assert property (@(posedge clk) disable iff (!rst_n) !pack_overflow)
  else $error("pending word queue overflowed");

  assert property (@(posedge clk) disable iff (!rst_n) !(cap_begin && cap_end))
  else $error("begin and end reported together");

  // The framing flag of a closing capture leaves this term out.
  assert property (@(posedge clk) disable iff (!rst_n) close |-> !out_of_order)
  else $error("capture closed on a beat out of order");

  // Words of a capture go out between its begin and end reports, in sequence
  // per group, and the end report comes after exactly its word count.
  bit open[4];
  int groups[4];
  int words[4][GROUPS_MAX];
  int next_slot[GROUPS_MAX];

  initial begin
    for (int g = 0; g < GROUPS_MAX; g++) next_slot[g] = 0;
    for (int t = 0; t < 4; t++) open[t] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS_MAX; g++) next_slot[g] = 0;
      for (int t = 0; t < 4; t++) open[t] = 0;
    end else begin
      if (wr_valid) begin
        if (!open[wr_tag]) $error("word of tag %0d outside its capture", wr_tag);
        if (int'(wr_slot) != next_slot[wr_group]) $error("group %0d slot out of order", wr_group);
        next_slot[wr_group] = (next_slot[wr_group] + 1) % 512;
        words[wr_tag][wr_group]++;
      end
      if (cap_end) begin
        if (!open[cap_report_tag]) $error("end of tag %0d that never began", cap_report_tag);
        for (int g = 0; g < GROUPS_MAX; g++) begin
          int expected;
          expected = (cap_end_samples == 0 || g >= groups[cap_report_tag]) ? 0 :
              (int'(cap_end_samples) + ((3 - g) & 3) + 3) / 4;
          if (words[cap_report_tag][g] != expected)
            $error("tag %0d group %0d ended after %0d words, expected %0d", cap_report_tag, g,
                   words[cap_report_tag][g], expected);
        end
        open[cap_report_tag] = 0;
      end
      if (cap_begin) begin
        if (open[cap_report_tag]) $error("tag %0d began twice", cap_report_tag);
        open[cap_report_tag] = 1;
        groups[cap_report_tag] = int'(cap_report_groups);
        for (int g = 0; g < GROUPS_MAX; g++) words[cap_report_tag][g] = 0;
      end
    end
  end

endmodule

bind dwd_ingest dwd_ingest_checker #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_ingest_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .tx_fire          (tx_fire),
    .cap_valid        (cap_valid),
    .cap_start        (cap_start),
    .wr_valid         (wr_valid),
    .wr_group         (wr_group),
    .wr_slot          (wr_slot),
    .wr_tag           (wr_tag),
    .cap_begin        (cap_begin),
    .cap_end          (cap_end),
    .cap_report_tag   (cap_report_tag),
    .cap_report_groups(cap_report_groups),
    .cap_end_samples  (cap_end_samples),
    .pack_overflow    (pack_overflow),
    .close            (close),
    .out_of_order     (out_of_order)
);
