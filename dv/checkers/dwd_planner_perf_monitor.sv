// Planner time of the focusing generator per event and per block, bound into dwd_block_planner

module dwd_planner_perf_monitor #(
    parameter integer LANES = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               event_start,
    input logic [        1:0] event_tag,
    input logic               next_idle,
    input logic               next_loading,
    input logic               next_rounds,
    input logic               next_issue,
    input logic               next_ready,
    input logic [        1:0] next_tag,
    input logic               plan_start,
    input logic               event_active,
    input logic               idle,
    input logic               block_state,
    input logic               block_offered,
    input logic               block_taken,
    input logic               loading,
    input logic               round_state,
    input logic               round_issue,
    input logic               round_full,
    input logic               block_done,
    input logic [        1:0] tag,
    input logic [        7:0] tile,
    input logic [        1:0] pass,
    input logic [        3:0] group,
    input logic               skin,
    input logic [5*LANES-1:0] lane_last
);

  // Lanes that hold a near pair in this block
  logic [4:0] near_lanes;

  always_comb begin
    near_lanes = '0;
    for (int k = 0; k < LANES; k++) begin
      if (lane_last[5*k+:5] > 5'd2) near_lanes = near_lanes + 5'd1;
    end
  end

  // Where a planner cycle of the current event goes, first match wins
  localparam integer KINDS = 8;
  localparam integer KIND_LOADS = 0;
  localparam integer KIND_FULL = 1;
  localparam integer KIND_NEAR = 2;
  localparam integer KIND_STORE = 3;
  localparam integer KIND_HANDOFF = 4;
  localparam integer KIND_STEPPERS = 5;
  localparam integer KIND_NEAR_ROW = 6;
  localparam integer KIND_IDLE = 7;

  bit shown;

  initial begin
    int minimum;
    shown = $value$plusargs("min_utilization=%d", minimum) && minimum > 0;
  end

  integer kind;

  always_comb begin
    if (idle || !event_active) kind = KIND_IDLE;
    else if (block_state && block_taken) kind = KIND_HANDOFF;
    else if (block_state) kind = block_offered ? KIND_STEPPERS : KIND_NEAR_ROW;
    else if (loading) kind = KIND_LOADS;
    else if (round_state && !round_issue) kind = KIND_STORE;
    else if (round_state && round_full) kind = KIND_FULL;
    else if (round_state) kind = KIND_NEAR;
    else kind = KIND_IDLE;
  end

  function automatic string kind_list(longint loads, longint full, longint near, longint store,
                                      longint handoff, longint steppers, longint near_row);
    return $sformatf(
        "loads %0d, full rounds %0d, near rounds %0d, store full %0d, handoff %0d, steppers busy %0d, near row %0d",
        loads,
        full,
        near,
        store,
        handoff,
        steppers,
        near_row
    );
  endfunction

  longint now;
  longint hold_start_at;
  longint ready_at;
  longint idle_before;
  longint hold_loads;
  longint hold_rounds;
  longint hold_waits;
  longint cycles        [KINDS];
  logic   in_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      hold_start_at <= -1;
      ready_at = -1;
      idle_before = 0;
      hold_loads  = 0;
      hold_rounds = 0;
      hold_waits  = 0;
      in_hold <= 1'b0;
      for (int k = 0; k < KINDS; k++) cycles[k] = 0;
    end else begin
      now <= now + 1;

      // The next event's hold pass, from intake to its last evaluation. The
      // pool is taken by the current event in its waits.
      if (event_start) begin
        hold_start_at <= now;
        if (shown)
          $display(
              "focus tag %0d planner: event taken after %0d idle cycles", event_tag, idle_before
          );
        idle_before = 0;
        hold_loads  = 0;
        hold_rounds = 0;
        hold_waits  = 0;
      end else if (next_idle) begin
        idle_before = idle_before + 1;
      end else if (next_loading) begin
        hold_loads = hold_loads + 1;
      end else if (next_rounds && next_issue) begin
        hold_rounds = hold_rounds + 1;
      end else if (next_rounds) begin
        hold_waits = hold_waits + 1;
      end
      if (in_hold && next_ready) begin
        ready_at = now;
        if (shown)
          $display(
              "focus tag %0d planner hold pass: %0d cycles, loads %0d, full rounds %0d, pool busy %0d",
              next_tag,
              now - hold_start_at,
              hold_loads,
              hold_rounds,
              hold_waits
          );
      end
      in_hold <= !next_idle && !next_ready;

      // Blocks of the current event
      if (plan_start) begin
        if (shown)
          $display(
              "focus tag %0d planner: current after %0d cycles waiting behind the last event",
              next_tag,
              now - ready_at
          );
        for (int k = 0; k < KINDS; k++) cycles[k] = 0;
      end else if (kind != KIND_IDLE) begin
        cycles[kind] = cycles[kind] + 1;
      end

      if (block_done) begin
        if (shown)
          $display(
              "focus tag %0d planner block tile %0d pass %0d group %0d: %0s, %0d near lanes, %s",
              tag,
              tile,
              pass,
              group,
              skin ? "near skin" : "normal",
              near_lanes,
              kind_list(
                  cycles[0], cycles[1], cycles[2], cycles[3], cycles[4], cycles[5], cycles[6]
              )
          );
        for (int k = 0; k < KINDS; k++) cycles[k] = 0;
      end
    end
  end

endmodule

bind dwd_block_planner dwd_planner_perf_monitor #(
    .LANES(LANES)
) u_planner_perf_monitor (
    .clk          (clk),
    .rst_n        (rst_n),
    .event_start  (intake),
    .event_tag    (evt_tag),
    .next_idle    (next_state_reg == N_IDLE),
    .next_loading ((next_state_reg == N_BEAMS) || (next_state_reg == N_ELEMS)),
    .next_rounds  ((next_state_reg == N_ROUND) || (next_state_reg == N_SOURCE)),
    .next_issue   (next_issue),
    .next_ready   (next_state_reg == N_READY),
    .next_tag     (next_tag_reg),
    .plan_start   (promote),
    .event_active (event_active),
    .idle         (state_reg == S_IDLE),
    .block_state  (state_reg == S_BLOCK),
    .block_offered(blk_valid),
    .block_taken  (blk_valid && blk_ready),
    .loading      ((state_reg == S_BEAMS) || (state_reg == S_BLOCK && load_reg < 4'd2 &&
        (!elems_loaded_reg || loaded_group_reg != group_reg))),
    .round_state  (state_reg == S_ROUND),
    .round_issue  (round_issue),
    .round_full   (round_reg <= NORMAL_LAST),
    .block_done   (round_issue && lane_step_last && (round_reg == rounds_m1)),
    .tag          (tag_reg),
    .tile         (tile_reg),
    .pass         (pass_reg),
    .group        (group_reg),
    .skin         (block_last_reg > 5'd2),
    .lane_last    (lane_last_reg)
);
