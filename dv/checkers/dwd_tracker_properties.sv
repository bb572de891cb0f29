// Simulation copy of the arrival tracker properties proved in dv/formal
`include "dwd_defs.vh"

// Arrival tracker: every accepted answer of every lane against the words
// written since its capture began, and the ring size
module dwd_tracker_properties #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 cap_valid,
    input logic                                 cap_start,
    input logic [               `DWD_TAG_W-1:0] cap_tag,
    input logic                                 wr_valid,
    input logic [((LANES == 16) ? 4 : 3) - 1:0] wr_group,
    input logic [               `DWD_TAG_W-1:0] wr_tag,
    input logic                                 cap_begin,
    input logic [               `DWD_TAG_W-1:0] cap_report_tag,
    input logic [                    LANES-1:0] rq_valid,
    input logic [                    LANES-1:0] rq_ready,
    input logic [         `DWD_TAG_W*LANES-1:0] rq_tag,
    input logic [((LANES == 16) ? 4 : 3)*LANES-1:0] rq_group,
    input logic [                 16*LANES-1:0] rq_word,
    input logic [                  2*LANES-1:0] read_status
);

  `include "dwd_build.vh"

  localparam integer TAG_W = `DWD_TAG_W;
  localparam logic [15:0] RING_WORDS = `DWD_RING_WORDS;

  // Per tag and group: words written since the begin or fire, and the group's
  // word count at the first of them
  logic [15:0] issued [0:GROUPS_MAX-1];
  logic [15:0] written[0:3][0:GROUPS_MAX-1];
  logic [15:0] base   [0:3][0:GROUPS_MAX-1];

  wire arm = cap_valid && cap_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS_MAX; group++) begin
        issued[group] <= 16'd0;
        for (int tag = 0; tag < 4; tag++) written[tag][group] <= 16'd0;
      end
    end else begin
      if (wr_valid) begin
        issued[wr_group] <= issued[wr_group] + 16'd1;
        written[wr_tag][wr_group] <= written[wr_tag][wr_group] + 16'd1;
        if (written[wr_tag][wr_group] == 16'd0) base[wr_tag][wr_group] <= issued[wr_group];
      end
      if (arm) begin
        for (int group = 0; group < GROUPS_MAX; group++) written[cap_tag][group] <= 16'd0;
      end
      if (cap_begin) begin
        for (int group = 0; group < GROUPS_MAX; group++) written[cap_report_tag][group] <= 16'd0;
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [TAG_W-1:0] tag = rq_tag[TAG_W*lane+:TAG_W];
      wire [GROUP_W-1:0] group = rq_group[GROUP_W*lane+:GROUP_W];
      wire [15:0] word = rq_word[16*lane+:16];
      wire [1:0] status = read_status[2*lane+:2];
      wire accept = rq_valid[lane] && rq_ready[lane];
      wire landed = !word[15] && (word < written[tag][group]);
      wire [16:0] age = {1'b0, issued[group] - base[tag][group]};
      wire rewritten = age > ({1'b0, word} + {1'b0, RING_WORDS});

      arrived_only_landed :
      assert property (@(posedge clk) disable iff (!rst_n)
          accept && (status == `DWD_RD_ARRIVED) |-> landed)
      else $error("tracker lane %0d: word %0d of tag %0d group %0d arrived before it was written",
                  lane, word, tag, group);

      arrived_not_rewritten :
      assert property (@(posedge clk) disable iff (!rst_n)
          accept && (status == `DWD_RD_ARRIVED) |-> !rewritten)
      else $error("tracker lane %0d: word %0d of tag %0d group %0d arrived after its slot was reused",
                  lane, word, tag, group);

      overwritten_only_rewritten :
      assert property (@(posedge clk) disable iff (!rst_n)
          accept && (status == `DWD_RD_OVERWRITTEN) |-> landed && rewritten)
      else $error("tracker lane %0d: word %0d of tag %0d group %0d answered as overwritten",
                  lane, word, tag, group);

      accept_without_write :
      assert property (@(posedge clk) disable iff (!rst_n) accept |-> !wr_valid)
      else $error("tracker lane %0d: request accepted against a write", lane);
    end
  endgenerate

endmodule

bind dwd_arrival_tracker dwd_tracker_properties #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_tracker_properties (
    .clk           (clk),
    .rst_n         (rst_n),
    .cap_valid     (cap_valid),
    .cap_start     (cap_start),
    .cap_tag       (cap_tag),
    .wr_valid      (wr_valid),
    .wr_group      (wr_group),
    .wr_tag        (wr_tag),
    .cap_begin     (cap_begin),
    .cap_report_tag(cap_report_tag),
    .rq_valid      (rq_valid),
    .rq_ready      (rq_ready),
    .rq_tag        (rq_tag),
    .rq_group      (rq_group),
    .rq_word       (rq_word),
    .read_status   (read_status)
);
