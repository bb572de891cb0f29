// Where each drop lands in the focusing generator, bound into dwd_focus. A case
// names up to four landings it was timed for, in order, each a mask of
// LANDING_* bits in one byte of the plusarg drop_landing. It fails at its end
// unless its drops, in order, met every landing, each by a drop of its own
// that had all the landing's bits.

module dwd_drop_monitor (
    input logic       clk,
    input logic       rst_n,
    input logic       drop_valid,
    input logic [1:0] drop_tag,
    input logic [3:0] dropped,
    input logic [3:0] pool_tags,
    input logic [3:0] downstream_tags,
    input logic [3:0] busy_tags,
    input logic       event_active,
    input logic [1:0] current_tag,
    input logic       current_rows,
    input logic [2:0] next_state,
    input logic       next_busy,
    input logic [1:0] next_tag,
    input logic       next_rows,
    input logic       hold_wait
);

  // Landing bits, in the testbench's order
  localparam integer LANDINGS = 7;
  localparam integer LANDING_POOL = 0;
  localparam integer LANDING_ROWS = 1;
  localparam integer LANDING_OWN_HOLD = 2;
  localparam integer LANDING_OTHER_HOLD = 3;
  localparam integer LANDING_CURRENT = 4;
  localparam integer LANDING_DOWNSTREAM = 5;
  localparam integer LANDING_IDLE = 6;
  localparam integer WANTS = 4;

  function automatic string landing_names(logic [LANDINGS-1:0] landing);
    string names;
    names = "";
    if (landing[LANDING_POOL]) names = {names, " pool"};
    if (landing[LANDING_ROWS]) names = {names, " rows"};
    if (landing[LANDING_OWN_HOLD]) names = {names, " own_hold"};
    if (landing[LANDING_OTHER_HOLD]) names = {names, " other_hold"};
    if (landing[LANDING_CURRENT]) names = {names, " current"};
    if (landing[LANDING_DOWNSTREAM]) names = {names, " downstream"};
    if (landing[LANDING_IDLE]) names = {names, " idle"};
    return names;
  endfunction

  logic [LANDINGS-1:0] wanted[WANTS];
  int unsigned wants;
  bit shown;

  initial begin
    int unsigned packed_wants;
    packed_wants = 0;
    wants = 0;
    shown = $value$plusargs("drop_landing=%d", packed_wants) && packed_wants != 0;
    for (int w = 0; w < WANTS; w++) begin
      wanted[w] = packed_wants[8*w+:LANDINGS];
      if (wanted[w] != '0) begin
        wants = w + 1;
        $display("drop landing: drop %0d of the case must land%s", w + 1, landing_names(wanted[w]));
      end
    end
  end

  // Landing of a drop in its own cycle. The next-event context runs its hold
  // pass from intake until it is ready to become current, and the pass stays
  // in the pool until its hold is out.
  localparam logic [2:0] NEXT_READY = 3'd5;

  wire [3:0] dropping = dropped | (drop_valid ? 4'd1 << drop_tag : 4'd0);
  wire next_hold = next_busy && next_state != NEXT_READY;
  wire [1:0] wait_tag = (next_busy && next_state == NEXT_READY) ? next_tag : current_tag;
  wire drop_current = event_active && current_tag == drop_tag;
  wire drop_next = next_busy && next_tag == drop_tag;
  logic [LANDINGS-1:0] landing;

  always_comb begin
    landing = '0;
    landing[LANDING_POOL] = pool_tags[drop_tag];
    landing[LANDING_ROWS] = (drop_current && current_rows) || (drop_next && next_rows);
    landing[LANDING_OWN_HOLD] = (next_hold && next_tag == drop_tag) ||
        (hold_wait && wait_tag == drop_tag);
    landing[LANDING_OTHER_HOLD] = (next_hold && !dropping[next_tag]) ||
        (hold_wait && !dropping[wait_tag]);
    landing[LANDING_CURRENT] = drop_current;
    landing[LANDING_DOWNSTREAM] = downstream_tags[drop_tag];
    landing[LANDING_IDLE] = !busy_tags[drop_tag];
  end

  function automatic string context_text();
    string text;
    if (!next_busy) text = "next context idle";
    else if (next_hold) text = $sformatf("next context in the hold pass of tag %0d", next_tag);
    else text = $sformatf("next context ready with tag %0d", next_tag);
    if (hold_wait) text = {text, ", hold pass waiting for its hold"};
    return text;
  endfunction

  // Drops seen and the landings met so far, in order
  longint unsigned cycle;
  int unsigned drops;
  int unsigned met;

  initial begin
    drops = 0;
    met   = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (drop_valid) begin
        drops <= drops + 1;
        if (met < wants && (landing & wanted[met]) == wanted[met]) met <= met + 1;
        if (shown) begin
          $display("drop landing: tag %0d, cycle %0d after reset:%s (%s)", drop_tag, cycle,
                   landing_names(landing), context_text());
        end
      end
    end
  end

  final begin
    if (met < wants) begin
      $error("drop landing: %0d drops met %0d of %0d landings, none after them landed%s", drops,
             met, wants, landing_names(wanted[met]));
    end
  end

  // Landings of the hold-pass cases
  drop_own_hold_pool :
  cover property (@(posedge clk) disable iff (!rst_n)
      drop_valid && landing[LANDING_POOL] && landing[LANDING_OWN_HOLD]);
  drop_own_hold_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      drop_valid && landing[LANDING_ROWS] && landing[LANDING_OWN_HOLD]);
  drop_other_hold_current :
  cover property (@(posedge clk) disable iff (!rst_n)
      drop_valid && landing[LANDING_CURRENT] && landing[LANDING_OTHER_HOLD]);
  drop_other_hold_downstream :
  cover property (@(posedge clk) disable iff (!rst_n)
      drop_valid && landing[LANDING_DOWNSTREAM] && landing[LANDING_OTHER_HOLD]);

endmodule

bind dwd_focus dwd_drop_monitor u_drop_monitor (
    .clk            (clk),
    .rst_n          (rst_n),
    .drop_valid     (drop_valid),
    .drop_tag       (drop_tag),
    .dropped        (dropped_reg),
    .pool_tags      (pool_tags),
    .downstream_tags(queue_tags | stepper_tags | header_tags | buffer_tags),
    .busy_tags      (busy_tags),
    .event_active   (u_planner.event_active),
    .current_tag    (u_planner.tag_reg),
    .current_rows   (u_planner.u_rows.rows_done_reg != u_planner.u_rows.rows_used_reg),
    .next_state     (u_planner.next_state_reg),
    .next_busy      (u_planner.next_busy),
    .next_tag       (u_planner.next_tag_reg),
    .next_rows      (u_planner.u_rows.next_rows_done_reg != '0),
    .hold_wait      (u_planner.hold_wait_reg)
);
