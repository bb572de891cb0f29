// Window storage and refill of one lane. The active window is a shift register
// of samples from the window base with its refill buffer behind it. Two
// prefetch windows fill for the next two blocks, each only as far as its block
// can reach. At a block's first output the first prefetch window is copied
// into the active one and the second moves up into the first. All three fill
// from the lane's channel memory port in age order, and only with words the
// capture has already landed.

`include "dwd_defs.vh"

module dwd_window_lane #(
    parameter integer LANES = 16
) (
    input wire clk,
    input wire rst_n,

    // Advance, with the output that leaves the front
    input wire        go,
    input wire        first,
    input wire        step,
    input wire [15:0] c_min,
    input wire        end_known,
    input wire [15:0] end_samples,

    // Active window
    input wire                           w_live,
    input wire                           w_fetch,
    input wire [                    2:0] w_id,
    input wire [         `DWD_TAG_W-1:0] w_tag,
    input wire [`DWD_GROUP_W(LANES)-1:0] w_group,
    input wire [                    6:0] w_reach,

    // Prefetch windows, the first one next to start. A header loads the
    // first free one, and the second moves up when the first is released.
    input wire [                   16:0] p_start,
    input wire                           p_shift,
    input wire                           p0_load,
    input wire                           p0_live,
    input wire                           p0_fetch,
    input wire [                    2:0] p0_id,
    input wire [         `DWD_TAG_W-1:0] p0_tag,
    input wire [`DWD_GROUP_W(LANES)-1:0] p0_group,
    input wire [                    6:0] p0_count,
    input wire                           p1_load,
    input wire                           p1_live,
    input wire                           p1_fetch,
    input wire [                    2:0] p1_id,
    input wire [         `DWD_TAG_W-1:0] p1_tag,
    input wire [`DWD_GROUP_W(LANES)-1:0] p1_group,
    input wire [                    6:0] p1_count,

    // Capture progress
    input wire [          15:0] landed_samples,
    input wire [`DWD_TAG_W-1:0] landed_tag,
    input wire [           3:0] ended,

    // Drop of a tag, whose answers still in flight are then thrown away
    input wire                  drop_valid,
    input wire [`DWD_TAG_W-1:0] drop_tag,

    // Channel memory port
    output wire                           rq_valid,
    input  wire                           rq_ready,
    output wire [         `DWD_TAG_W-1:0] rq_tag,
    output wire [`DWD_GROUP_W(LANES)-1:0] rq_group,
    output wire [                   15:0] rq_word,
    input  wire                           rs_valid,
    input  wire [        `DWD_WORD_W-1:0] rs_data,
    input  wire [                    1:0] rs_status,

    output wire [`DWD_WINDOW_SAMPLES*`DWD_SAMPLE_W-1:0] window,
    output wire [              `DWD_WINDOW_SAMPLES-1:0] late,
    output wire [                                  2:0] w_level,
    output wire [                                  1:0] p_level,
    output wire                                         p_full_next,
    output wire                                         overrun,
    output wire [                       `DWD_TAG_W-1:0] overrun_tag
);

  localparam integer GROUP_W = `DWD_GROUP_W(LANES);
  localparam integer SAMPLE_W = `DWD_SAMPLE_W;
  localparam integer WINDOW = `DWD_WINDOW_SAMPLES;
  localparam integer TAG_W = `DWD_TAG_W;
  // Window plus four words of refill buffer
  localparam integer DEPTH = 48;
  localparam integer POS_W = 8;
  localparam [3:0] QUEUE = 4'd8;
  localparam signed [POS_W-1:0] ROOM_LIMIT = 8'sd44;
  localparam signed [POS_W-1:0] LEVEL_0 = 8'sd32;
  localparam signed [POS_W-1:0] LEVEL_1 = 8'sd33;
  localparam signed [POS_W-1:0] LEVEL_2 = 8'sd34;
  localparam signed [POS_W-1:0] LEVEL_LAST_WORD = 8'sd28;

  // Active window
  reg [SAMPLE_W*DEPTH-1:0] w_sample_reg;
  reg [         DEPTH-1:0] w_late_reg;
  reg [         POS_W-1:0] w_wpos_reg;
  reg [         POS_W-1:0] w_rpos_reg;
  reg [              15:0] w_word_reg;

  // Prefetch windows
  reg [SAMPLE_W*DEPTH-1:0] p0_sample_reg;
  reg [         DEPTH-1:0] p0_late_reg;
  reg [         POS_W-1:0] p0_wpos_reg;
  reg [         POS_W-1:0] p0_rpos_reg;
  reg [              15:0] p0_word_reg;
  reg [SAMPLE_W*DEPTH-1:0] p1_sample_reg;
  reg [         DEPTH-1:0] p1_late_reg;
  reg [         POS_W-1:0] p1_wpos_reg;
  reg [         POS_W-1:0] p1_rpos_reg;
  reg [              15:0] p1_word_reg;

  // Request register
  reg                      rq_valid_reg;
  reg [         TAG_W-1:0] rq_tag_reg;
  reg [       GROUP_W-1:0] rq_group_reg;
  reg [              15:0] rq_word_reg;

  // Destination of every request in flight, answered in order
  reg [           3*8-1:0] queue_id_reg;
  reg [       TAG_W*8-1:0] queue_tag_reg;
  reg [           4*8-1:0] queue_mask_reg;
  reg [               7:0] queue_live_reg;
  reg [               2:0] queue_head_reg;
  reg [               2:0] queue_tail_reg;
  reg [               3:0] queue_count_reg;

  // Registered answer
  reg                      answer_valid_reg;
  reg [   `DWD_WORD_W-1:0] answer_data_reg;
  reg [               1:0] answer_status_reg;

  reg [        WINDOW-1:0] late_reg;

  // Landed test: the last sample of word w of a group with phase ph is
  // 4w + 3 - ph, so the word has landed once 4w + 4 - ph samples have
  function landed_ok;
    input [TAG_W-1:0] tag;
    input [1:0] phase;
    input [15:0] word;
    input [3:0] tag_ended;
    input [TAG_W-1:0] current_tag;
    input [15:0] current_samples;
    reg signed [18:0] need;
    begin
      need = $signed({word[15], word, 2'b00}) + 19'sd4 - $signed({17'd0, phase});
      landed_ok = tag_ended[tag] ||
          ((current_tag == tag) && (need <= $signed({3'd0, current_samples})));
    end
  endfunction

  // Positions that hold samples at or after capture sample 0
  function [3:0] after_start;
    input [1:0] phase;
    input [15:0] word;
    begin
      if (word[15]) after_start = 4'b0000;
      else if (word == 16'd0) after_start = 4'b1111 << phase;
      else after_start = 4'b1111;
    end
  endfunction

  // A block of c outputs moves its base by at most c - 1, so its windows
  // never show a position past 30 + c
  function room_ok;
    input [POS_W-1:0] position;
    input [6:0] count;
    reg signed [POS_W:0] reach;
    begin
      reach = $signed({2'd0, count}) + 9'sd30;
      room_ok = ($signed(position) <= ROOM_LIMIT) &&
          ($signed({position[POS_W-1], position}) <= reach);
    end
  endfunction

  wire [1:0] w_phase = ~w_group[1:0];
  wire [1:0] p0_phase = ~p0_group[1:0];
  wire [1:0] p1_phase = ~p1_group[1:0];

  // Answer at the head of the queue
  wire [2:0] head_id = queue_id_reg[queue_head_reg*3+:3];
  wire [TAG_W-1:0] head_tag = queue_tag_reg[queue_head_reg*TAG_W+:TAG_W];
  wire [3:0] head_mask = queue_mask_reg[queue_head_reg*4+:4];
  wire head_live = queue_live_reg[queue_head_reg];
  wire answer_outside = (answer_status_reg == `DWD_RD_OUTSIDE);
  wire answer_lost = (answer_status_reg == `DWD_RD_OVERWRITTEN);
  wire [3:0] answer_late = answer_outside ? head_mask : 4'b0000;
  wire swap = go && first;
  wire shift = go && !first && step;
  // A dropped block can leave answers in flight after its id is reused, and
  // the tag tells them apart from another event's block. A drop also marks
  // its tag's entries dead, because a new event can take the tag and the id
  // again before a held request of the old one is answered.
  wire head_to = answer_valid_reg && head_live;
  wire to_p0 = head_to && p0_live && (head_id == p0_id) && (head_tag == p0_tag);
  wire to_p1 = head_to && p1_live && (head_id == p1_id) && (head_tag == p1_tag);
  wire to_w = head_to && w_live && (head_id == w_id) && (head_tag == w_tag) && !swap;

  // Request choice, oldest window first
  wire load_rq = !rq_valid_reg || rq_ready;
  wire queue_space = (queue_count_reg < QUEUE);
  // The active window stops at the last sample its block can still reach, so
  // the refill slots near the end of a block go to the prefetch windows
  wire [8:0] w_reach_limit = {2'd0, w_reach} + 9'd32;
  wire [8:0] w_position = {w_rpos_reg[POS_W-1], w_rpos_reg};
  wire w_reach_ok = $signed(w_position) < $signed(w_reach_limit);
  wire w_room = ($signed(w_rpos_reg) <= ROOM_LIMIT) && w_reach_ok;
  wire w_can = w_fetch && w_room && queue_space && landed_ok(
      w_tag, w_phase, w_word_reg, ended, landed_tag, landed_samples
  );
  wire p0_room = room_ok(p0_rpos_reg, p0_count);
  wire p1_room = room_ok(p1_rpos_reg, p1_count);
  wire p0_can = p0_fetch && p0_room && queue_space && landed_ok(
      p0_tag, p0_phase, p0_word_reg, ended, landed_tag, landed_samples
  );
  wire p1_can = p1_fetch && p1_room && queue_space && landed_ok(
      p1_tag, p1_phase, p1_word_reg, ended, landed_tag, landed_samples
  );
  wire w_issue = load_rq && w_can;
  wire p0_issue = load_rq && !w_can && p0_can;
  wire p1_issue = load_rq && !w_can && !p0_can && p1_can;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_reg <= 1'b0;
    end else if (load_rq) begin
      rq_valid_reg <= w_issue || p0_issue || p1_issue;
    end
  end

  always @(posedge clk) begin
    if (w_issue) begin
      rq_tag_reg   <= w_tag;
      rq_group_reg <= w_group;
      rq_word_reg  <= w_word_reg;
    end else if (p0_issue) begin
      rq_tag_reg   <= p0_tag;
      rq_group_reg <= p0_group;
      rq_word_reg  <= p0_word_reg;
    end else if (p1_issue) begin
      rq_tag_reg   <= p1_tag;
      rq_group_reg <= p1_group;
      rq_word_reg  <= p1_word_reg;
    end
  end

  // Queue of destinations
  wire push = w_issue || p0_issue || p1_issue;
  wire pop = answer_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg  <= 3'd0;
      queue_tail_reg  <= 3'd0;
      queue_count_reg <= 4'd0;
    end else begin
      if (push) queue_tail_reg <= queue_tail_reg + 3'd1;
      if (pop) queue_head_reg <= queue_head_reg + 3'd1;
      queue_count_reg <= queue_count_reg + {3'd0, push} - {3'd0, pop};
    end
  end

  // Entries of a dropped tag, the one pushed in the drop cycle included
  wire [TAG_W-1:0] push_tag = w_issue ? w_tag : (p0_issue ? p0_tag : p1_tag);
  reg [7:0] queue_live_next;
  integer entry;

  always @* begin
    queue_live_next = queue_live_reg;
    if (push) queue_live_next[queue_tail_reg] = 1'b1;
    for (entry = 0; entry < 8; entry = entry + 1) begin
      if (drop_valid && (queue_tag_reg[entry*TAG_W+:TAG_W] == drop_tag)) begin
        queue_live_next[entry] = 1'b0;
      end
    end
    if (push && drop_valid && (push_tag == drop_tag)) queue_live_next[queue_tail_reg] = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_live_reg <= 8'd0;
    end else begin
      queue_live_reg <= queue_live_next;
    end
  end

  always @(posedge clk) begin
    if (w_issue) begin
      queue_id_reg[queue_tail_reg*3+:3]          <= w_id;
      queue_tag_reg[queue_tail_reg*TAG_W+:TAG_W] <= w_tag;
      queue_mask_reg[queue_tail_reg*4+:4]        <= after_start(w_phase, w_word_reg);
    end else if (p0_issue) begin
      queue_id_reg[queue_tail_reg*3+:3]          <= p0_id;
      queue_tag_reg[queue_tail_reg*TAG_W+:TAG_W] <= p0_tag;
      queue_mask_reg[queue_tail_reg*4+:4]        <= after_start(p0_phase, p0_word_reg);
    end else if (p1_issue) begin
      queue_id_reg[queue_tail_reg*3+:3]          <= p1_id;
      queue_tag_reg[queue_tail_reg*TAG_W+:TAG_W] <= p1_tag;
      queue_mask_reg[queue_tail_reg*4+:4]        <= after_start(p1_phase, p1_word_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_reg <= 1'b0;
    end else begin
      answer_valid_reg <= rs_valid;
    end
  end

  always @(posedge clk) begin
    answer_data_reg   <= rs_data;
    answer_status_reg <= rs_status;
  end

  // Prefetch windows next state
  reg [SAMPLE_W*DEPTH-1:0] p0_sample_next;
  reg [         DEPTH-1:0] p0_late_next;
  reg [SAMPLE_W*DEPTH-1:0] p1_sample_next;
  reg [         DEPTH-1:0] p1_late_next;
  reg [         POS_W-1:0] p_target;
  reg [         POS_W-1:0] w_target;

  always @(*) begin : prefetch_next
    integer i;
    integer k;

    p0_sample_next = p0_sample_reg;
    p0_late_next   = p0_late_reg;
    p1_sample_next = p1_sample_reg;
    p1_late_next   = p1_late_reg;
    p_target       = {POS_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (k = 0; k < 4; k = k + 1) begin
        p_target = i[POS_W-1:0] - k[POS_W-1:0];
        if (to_p0 && (p0_wpos_reg == p_target)) begin
          p0_sample_next[i*SAMPLE_W+:SAMPLE_W] = answer_data_reg[k*SAMPLE_W+:SAMPLE_W];
          p0_late_next[i] = answer_late[k];
        end
        if (to_p1 && (p1_wpos_reg == p_target)) begin
          p1_sample_next[i*SAMPLE_W+:SAMPLE_W] = answer_data_reg[k*SAMPLE_W+:SAMPLE_W];
          p1_late_next[i] = answer_late[k];
        end
      end
    end
  end

  wire [POS_W-1:0] p0_wpos_next = p0_wpos_reg + (to_p0 ? 8'd4 : 8'd0);
  wire [POS_W-1:0] p0_rpos_next = p0_rpos_reg + (p0_issue ? 8'd4 : 8'd0);
  wire [15:0] p0_word_next = p0_word_reg + {15'd0, p0_issue};
  wire [POS_W-1:0] p1_wpos_next = p1_wpos_reg + (to_p1 ? 8'd4 : 8'd0);
  wire [POS_W-1:0] p1_rpos_next = p1_rpos_reg + (p1_issue ? 8'd4 : 8'd0);
  wire [15:0] p1_word_next = p1_word_reg + {15'd0, p1_issue};

  // The second window moves up in the cycle the first one is released
  always @(posedge clk) begin
    if (p_shift) begin
      p0_sample_reg <= p1_sample_next;
      p0_late_reg   <= p1_late_next;
    end else begin
      p0_sample_reg <= p0_sample_next;
      p0_late_reg   <= p0_late_next;
    end
    p1_sample_reg <= p1_sample_next;
    p1_late_reg   <= p1_late_next;
  end

  // The first word of a prefetch starts at the base, so its samples before
  // the base land at negative positions and are dropped
  always @(posedge clk) begin
    if (!rst_n) begin
      p0_wpos_reg <= 8'd0;
      p0_rpos_reg <= 8'd0;
      p0_word_reg <= 16'd0;
    end else if (p0_load) begin
      p0_wpos_reg <= -{6'd0, p_start[1:0]};
      p0_rpos_reg <= -{6'd0, p_start[1:0]};
      p0_word_reg <= {p_start[16], p_start[16:2]};
    end else if (p_shift) begin
      p0_wpos_reg <= p1_wpos_next;
      p0_rpos_reg <= p1_rpos_next;
      p0_word_reg <= p1_word_next;
    end else begin
      p0_wpos_reg <= p0_wpos_next;
      p0_rpos_reg <= p0_rpos_next;
      p0_word_reg <= p0_word_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_wpos_reg <= 8'd0;
      p1_rpos_reg <= 8'd0;
      p1_word_reg <= 16'd0;
    end else if (p1_load) begin
      p1_wpos_reg <= -{6'd0, p_start[1:0]};
      p1_rpos_reg <= -{6'd0, p_start[1:0]};
      p1_word_reg <= {p_start[16], p_start[16:2]};
    end else begin
      p1_wpos_reg <= p1_wpos_next;
      p1_rpos_reg <= p1_rpos_next;
      p1_word_reg <= p1_word_next;
    end
  end

  // Active window next state: copy at a block start, else shift by the step
  // and append answers behind the window only
  reg [SAMPLE_W*DEPTH-1:0] w_sample_next;
  reg [         DEPTH-1:0] w_late_next;
  reg [         POS_W-1:0] w_fill;

  always @(*) begin : window_next
    integer i;
    integer k;

    w_fill   = w_wpos_reg - {7'd0, shift};
    w_target = {POS_W{1'b0}};
    if (swap) begin
      w_sample_next = p0_sample_next;
      w_late_next   = p0_late_next;
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (shift && (i < DEPTH - 1)) begin
          w_sample_next[i*SAMPLE_W+:SAMPLE_W] = w_sample_reg[(i+1)*SAMPLE_W+:SAMPLE_W];
          w_late_next[i] = w_late_reg[i+1];
        end else if (shift) begin
          w_sample_next[i*SAMPLE_W+:SAMPLE_W] = {SAMPLE_W{1'b0}};
          w_late_next[i] = 1'b0;
        end else begin
          w_sample_next[i*SAMPLE_W+:SAMPLE_W] = w_sample_reg[i*SAMPLE_W+:SAMPLE_W];
          w_late_next[i] = w_late_reg[i];
        end
        for (k = 0; k < 4; k = k + 1) begin
          w_target = i[POS_W-1:0] - k[POS_W-1:0];
          if (to_w && (i >= WINDOW) && (w_fill == w_target)) begin
            w_sample_next[i*SAMPLE_W+:SAMPLE_W] = answer_data_reg[k*SAMPLE_W+:SAMPLE_W];
            w_late_next[i] = answer_late[k];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    w_sample_reg <= w_sample_next;
    w_late_reg   <= w_late_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_wpos_reg <= 8'd0;
      w_rpos_reg <= 8'd0;
      w_word_reg <= 16'd0;
    end else if (swap) begin
      w_wpos_reg <= p0_wpos_next;
      w_rpos_reg <= p0_rpos_next;
      w_word_reg <= p0_word_next;
    end else begin
      w_wpos_reg <= w_fill + (to_w ? 8'd4 : 8'd0);
      w_rpos_reg <= w_rpos_reg - {7'd0, shift} + (w_issue ? 8'd4 : 8'd0);
      w_word_reg <= w_word_reg + {15'd0, w_issue};
    end
  end

  // Late samples of the output that leaves: stored from outside answers, or
  // at or past the capture end once it is known
  reg signed [17:0] remaining;
  reg [WINDOW-1:0] late_next;

  always @(*) begin : late_marks
    integer i;

    remaining = $signed({2'd0, end_samples}) + 18'sd3 - $signed({2'd0, c_min});
    for (i = 0; i < WINDOW; i = i + 1) begin
      late_next[i] = w_late_next[i] || (end_known && (remaining <= $signed({13'd0, i[4:0]})));
    end
  end

  always @(posedge clk) begin
    if (go) late_reg <= late_next;
  end

  assign rq_valid    = rq_valid_reg;
  assign rq_tag      = rq_tag_reg;
  assign rq_group    = rq_group_reg;
  assign rq_word     = rq_word_reg;
  assign window      = w_sample_reg[0+:WINDOW*SAMPLE_W];
  assign late        = late_reg;
  assign w_level[0]  = ($signed(w_wpos_reg) >= LEVEL_0);
  assign w_level[1]  = ($signed(w_wpos_reg) >= LEVEL_1);
  assign w_level[2]  = ($signed(w_wpos_reg) >= LEVEL_2);
  assign p_level[0]  = ($signed(p0_wpos_reg) >= LEVEL_0);
  assign p_level[1]  = ($signed(p0_wpos_reg) >= LEVEL_1);
  assign p_full_next = p_level[0] || (to_p0 && ($signed(p0_wpos_reg) >= LEVEL_LAST_WORD));
  assign overrun     = answer_lost && (to_p0 || to_p1 || to_w);
  assign overrun_tag = head_tag;

endmodule
