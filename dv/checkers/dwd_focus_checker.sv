// Assertions on the focusing generator ports
module dwd_focus_checker #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      tbl_ready,
    input wire                      fb_valid,
    input wire                      fb_ready,
    input wire [              33:0] fb_context,
    input wire [20*LANES*UNITS-1:0] fb_first_delay,
    input wire [              15:0] fb_hold_sample,
    input wire                      fc_valid,
    input wire                      fc_ready,
    input wire [20*LANES*UNITS-1:0] fc_delay,
    input wire                      fc_last,
    input wire                      drop_valid,
    input wire [               1:0] drop_tag
);

  localparam integer PAIRS = LANES * UNITS;
  localparam integer DELAY_W = 20 * PAIRS;

  // A drop only concerns the event whose blocks are out, and the unit
  // must keep streaming through a drop of any other tag
  reg event_open;
  reg [1:0] open_tag;
  wire drop_hit = drop_valid && ((event_open && drop_tag == open_tag) ||
      (fb_valid && drop_tag == fb_context[1:0]));

  // Handshakes. The drop is sampled in the same cycle as the stall it ends.
  property hold_until_taken(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready && !drop_hit |=> valid && $stable(
        payload
    );
  endproperty

  a_fb_stable :
  assert property (hold_until_taken(
      fb_valid, fb_ready, {fb_context, fb_first_delay, fb_hold_sample}
  ));
  a_fc_stable :
  assert property (hold_until_taken(fc_valid, fc_ready, {fc_delay, fc_last}));
  a_tbl_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ready |=> !tbl_ready);

  // Block order: headers queue up ahead of their outputs
  reg [33:0] context_queue[0:15];
  reg [DELAY_W-1:0] first_queue[0:15];
  reg [3:0] queue_write;
  reg [3:0] queue_read;
  reg [4:0] queue_count;
  reg [6:0] index;
  reg [DELAY_W-1:0] previous;
  reg [DELAY_W-1:0] last_by_place[0:63];
  reg [63:0] place_valid;

  wire fb_take = fb_valid && fb_ready;
  wire fc_take = fc_valid && fc_ready;
  wire [33:0] block_context = context_queue[queue_read];
  wire [6:0] count = block_context[22:16];
  wire [7:0] mask = block_context[33:26];
  wire [5:0] place = {block_context[11:10], block_context[15:12]};
  wire tile0 = (block_context[9:2] == 8'd0);

  reg header_known;
  reg first_matches;
  reg steps_ok;
  reg last_ok;
  integer p;

  always @* begin
    header_known  = (queue_count != 5'd0);
    first_matches = (index != 7'd0) || (fc_delay == first_queue[queue_read]);
    last_ok       = (fc_last == (index == count - 7'd1));
    steps_ok      = 1'b1;
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (mask[p%UNITS]) begin
        if (index != 7'd0) begin
          if (fc_delay[20*p+:20] < previous[20*p+:20] ||
              fc_delay[20*p+:20] > previous[20*p+:20] + 20'd16) begin
            steps_ok = 1'b0;
          end
        end else if (!tile0 && place_valid[place]) begin
          if (fc_delay[20*p+:20] < last_by_place[place][20*p+:20] ||
              fc_delay[20*p+:20] > last_by_place[place][20*p+:20] + 20'd16) begin
            steps_ok = 1'b0;
          end
        end
      end else if (fc_delay[20*p+:20] != 20'd0) begin
        steps_ok = 1'b0;
      end
    end
  end

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n || drop_hit) fc_take |-> header_known);
  a_first_delay :
  assert property (@(posedge clk) disable iff (!rst_n || drop_hit)
      fc_take && header_known |-> first_matches);
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n || drop_hit)
      fc_take && header_known |-> last_ok);
  a_monotone :
  assert property (@(posedge clk) disable iff (!rst_n || drop_hit)
      fc_take && header_known |-> steps_ok);

  always @(posedge clk) begin
    if (!rst_n || drop_hit) begin
      event_open  <= 1'b0;
      queue_write <= 4'd0;
      queue_read  <= 4'd0;
      queue_count <= 5'd0;
      index       <= 7'd0;
      place_valid <= 64'd0;
    end else begin
      if (fb_take) begin
        event_open <= 1'b1;
        open_tag <= fb_context[1:0];
        context_queue[queue_write] <= fb_context;
        first_queue[queue_write] <= fb_first_delay;
        queue_write <= queue_write + 4'd1;
      end
      if (fc_take && header_known) begin
        previous <= fc_delay;
        if (fc_last) begin
          index <= 7'd0;
          queue_read <= queue_read + 4'd1;
          last_by_place[place] <= fc_delay;
          place_valid[place] <= !block_context[25];
          if (block_context[25]) begin
            place_valid <= 64'd0;
            event_open  <= fb_take;
          end
        end else begin
          index <= index + 7'd1;
        end
      end
      queue_count <= queue_count + {4'd0, fb_take} - {4'd0, fc_take && header_known && fc_last};
    end
  end

endmodule

bind dwd_focus dwd_focus_checker #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_focus_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .tbl_ready     (tbl_ready),
    .fb_valid      (fb_valid),
    .fb_ready      (fb_ready),
    .fb_context    (fb_context),
    .fb_first_delay(fb_first_delay),
    .fb_hold_sample(fb_hold_sample),
    .fc_valid      (fc_valid),
    .fc_ready      (fc_ready),
    .fc_delay      (fc_delay),
    .fc_last       (fc_last),
    .drop_valid    (drop_valid),
    .drop_tag      (drop_tag)
);
