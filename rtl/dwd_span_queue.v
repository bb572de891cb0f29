// Span queue of one delay stepper: converted spans in order, in a short shift
// register and a head register. A span enters the head already stepped once,
// with the rounded value of its first output, so the stepper loads it at the
// span start without an adder in between. An entry carries its tag and a dead
// mark that sticks once the tag is dropped.
module dwd_span_queue #(
    parameter integer DEPTH = 4,
    parameter integer D0_W  = 54,
    parameter integer DN_W  = 44
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] dropped,

    input wire                   push,
    input wire [D0_W+5*DN_W-1:0] push_diffs,
    input wire [            6:0] push_end,
    input wire [            1:0] push_tag,
    input wire                   push_dead,
    input wire                   pop,

    // Head: differences after the span's first output, and that output
    // rounded to 1/16 (22 bits, before the clamp to 20 bits)
    output reg                    head_valid,
    output wire                   head_dead,
    output reg  [            6:0] head_end,
    output reg  [D0_W+5*DN_W-1:0] head_step,
    output reg  [           21:0] head_whole,
    output wire                   full,
    output wire [            2:0] count,
    output reg  [            3:0] busy
);

  localparam integer DIFF_W = D0_W + 5 * DN_W;
  localparam integer BODY = DEPTH - 1;
  localparam integer ENTRY_W = DIFF_W + 7 + 2;
  localparam integer COUNT_W = 3;

  reg [1:0] head_tag_reg;
  reg head_dead_reg;
  reg [ENTRY_W-1:0] body_reg[0:BODY-1];
  reg [BODY-1:0] body_dead_reg;
  reg [COUNT_W-1:0] body_count_reg;

  // Spans enter the body and move into the head from there, which keeps the
  // adders below on a path from a register
  wire body_empty = (body_count_reg == {COUNT_W{1'b0}});
  wire take_body = (pop || !head_valid) && !body_empty;
  wire [COUNT_W-1:0] push_slot = take_body ? body_count_reg - 1'b1 : body_count_reg;

  assign head_dead = head_dead_reg || dropped[head_tag_reg];
  assign count = body_count_reg + {{(COUNT_W - 1) {1'b0}}, head_valid};
  assign full = (count == DEPTH[COUNT_W-1:0]);

  // First step of the span at the body's front
  wire [DIFF_W-1:0] front = body_reg[0][ENTRY_W-1-:DIFF_W];
  wire [DIFF_W-1:0] front_step;
  wire [21:0] front_whole;

  dwd_span_step #(
      .D0_W(D0_W),
      .DN_W(DN_W)
  ) u_step (
      .diffs  (front),
      .stepped(front_step),
      .whole  (front_whole)
  );

  // Dead marks of the entries held
  reg [BODY-1:0] body_dead;
  integer e;

  always @* begin
    for (e = 0; e < BODY; e = e + 1) begin
      body_dead[e] = body_dead_reg[e] || dropped[body_reg[e][1:0]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid     <= 1'b0;
      head_dead_reg  <= 1'b0;
      body_dead_reg  <= {BODY{1'b0}};
      body_count_reg <= {COUNT_W{1'b0}};
    end else begin
      head_dead_reg <= head_dead;
      if (take_body) begin
        head_valid    <= 1'b1;
        head_dead_reg <= body_dead[0];
      end else if (pop) begin
        head_valid <= 1'b0;
      end
      for (e = 0; e < BODY; e = e + 1) begin
        if (push && (push_slot == e[COUNT_W-1:0])) begin
          body_dead_reg[e] <= push_dead;
        end else if (take_body) begin
          body_dead_reg[e] <= (e + 1 < BODY) ? body_dead[(e+1)%BODY] : 1'b0;
        end else begin
          body_dead_reg[e] <= body_dead[e];
        end
      end
      body_count_reg <= body_count_reg + {{(COUNT_W - 1) {1'b0}}, push} -
          {{(COUNT_W - 1) {1'b0}}, take_body};
    end
  end

  always @(posedge clk) begin
    if (take_body) begin
      head_step    <= front_step;
      head_whole   <= front_whole;
      head_end     <= body_reg[0][8:2];
      head_tag_reg <= body_reg[0][1:0];
    end
    for (e = 0; e < BODY; e = e + 1) begin
      if (push && (push_slot == e[COUNT_W-1:0])) begin
        body_reg[e] <= {push_diffs, push_end, push_tag};
      end else if (take_body && (e + 1 < BODY)) begin
        body_reg[e] <= body_reg[(e+1)%BODY];
      end
    end
  end

  // Tags with live spans here
  integer t;

  always @* begin
    for (t = 0; t < 4; t = t + 1) begin
      busy[t] = head_valid && !head_dead && (head_tag_reg == t[1:0]);
      for (e = 0; e < BODY; e = e + 1) begin
        if ((e < body_count_reg) && !body_dead[e] && (body_reg[e][1:0] == t[1:0])) begin
          busy[t] = 1'b1;
        end
      end
    end
  end

endmodule
