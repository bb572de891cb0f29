// Simulation copy of the tile accumulator properties proved in dv/formal
`include "dwd_defs.vh"

// Tile accumulator: the drain stream against reference passes built from the
// group sums that reach the accumulator. Every index is checked here, where
// the proof watches one free index for all of them.
module dwd_tile_acc_properties #(
    parameter integer UNITS = 8,
    parameter integer UNIT  = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic [                   1:0] in_tag,
    input logic [                   7:0] in_tile,
    input logic [                   1:0] in_pass,
    input logic [                   6:0] in_count,
    input logic                          in_first_group,
    input logic                          in_last_group,
    input logic [                   5:0] in_index,
    input logic                          in_last,
    input logic [                  27:0] in_data,
    input logic                          drop_valid,
    input logic [                   1:0] drop_tag,
    input logic [                   1:0] state0,
    input logic [                   1:0] state1,
    input logic [                   1:0] tag0,
    input logic [                   1:0] tag1,
    input logic                          fill_buffer_reg,
    input logic                          add_valid_reg,
    input logic                          add_live,
    input logic                          add_first_reg,
    input logic [                   6:0] add_entry_reg,
    input logic [                   1:0] add_tag_reg,
    input logic [                  27:0] add_old_reg,
    input logic [                  27:0] add_result,
    input logic                          m_sm_valid,
    input logic                          m_sm_ready,
    input logic [                   1:0] m_sm_tag,
    input logic [`DWD_BEAM_W(UNITS)-1:0] m_sm_beam,
    input logic [                  13:0] m_sm_sample,
    input logic [                  27:0] m_sm_data
);

  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);
  localparam integer QUEUE = 3;
  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_FILL = 2'd1;

  wire in_live = in_valid && !(drop_valid && (drop_tag == in_tag));
  wire in_opening = in_first_group && (in_index == 6'd0);
  wire in_complete = in_live && in_last_group && in_last;

  // The pass filling and the complete passes waiting to drain
  logic [27:0] fill_sum   [0:63];
  logic [ 1:0] fill_tag;
  logic [ 7:0] fill_tile;
  logic [ 1:0] fill_pass;
  logic [ 6:0] fill_count;

  logic        queue_valid[0:QUEUE-1];
  logic [ 1:0] queue_tag  [0:QUEUE-1];
  logic [ 7:0] queue_tile [0:QUEUE-1];
  logic [ 1:0] queue_pass [0:QUEUE-1];
  logic [ 6:0] queue_count[0:QUEUE-1];
  logic [27:0] queue_sum  [0:QUEUE-1][0:63];
  logic [ 5:0] out_index;

  wire out_take = m_sm_valid && m_sm_ready;
  wire head_done = out_take && ({1'b0, out_index} == queue_count[0] - 7'd1);
  wire [27:0] in_sum = in_first_group ? in_data : fill_sum[in_index] + in_data;
  wire [BEAM_W-1:0] head_beam = queue_pass[0] * UNITS[BEAM_W-1:0] + UNIT[BEAM_W-1:0];
  wire [13:0] head_sample = {queue_tile[0], out_index};

  // Queue update, in the order of the proof's reference: pop, push, drop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < QUEUE; slot++) queue_valid[slot] <= 1'b0;
      out_index <= 6'd0;
    end else begin
      logic        valid [0:QUEUE-1];
      logic [ 1:0] tag   [0:QUEUE-1];
      logic [ 7:0] tile  [0:QUEUE-1];
      logic [ 1:0] pass  [0:QUEUE-1];
      logic [ 6:0] count [0:QUEUE-1];
      logic [27:0] sums  [0:QUEUE-1][0:63];
      logic [ 5:0] index;
      logic        placed;

      for (int slot = 0; slot < QUEUE; slot++) begin
        valid[slot] = queue_valid[slot];
        tag[slot]   = queue_tag[slot];
        tile[slot]  = queue_tile[slot];
        pass[slot]  = queue_pass[slot];
        count[slot] = queue_count[slot];
        sums[slot]  = queue_sum[slot];
      end
      index = out_take ? out_index + 6'd1 : out_index;

      if (head_done) begin
        for (int slot = 0; slot < QUEUE - 1; slot++) begin
          valid[slot] = valid[slot+1];
          tag[slot]   = tag[slot+1];
          tile[slot]  = tile[slot+1];
          pass[slot]  = pass[slot+1];
          count[slot] = count[slot+1];
          sums[slot]  = sums[slot+1];
        end
        valid[QUEUE-1] = 1'b0;
        index = 6'd0;
      end

      placed = 1'b0;
      for (int slot = 0; slot < QUEUE; slot++) begin
        if (in_complete && !placed && !valid[slot]) begin
          placed      = 1'b1;
          valid[slot] = 1'b1;
          tag[slot]   = in_opening ? in_tag : fill_tag;
          tile[slot]  = in_opening ? in_tile : fill_tile;
          pass[slot]  = in_opening ? in_pass : fill_pass;
          count[slot] = in_opening ? in_count : fill_count;
          sums[slot]  = fill_sum;
          sums[slot][in_index] = in_sum;
        end
      end

      if (drop_valid) begin
        if (valid[0] && (tag[0] == drop_tag)) index = 6'd0;
        for (int slot = 0; slot < QUEUE; slot++) begin
          if (valid[slot] && (tag[slot] == drop_tag)) valid[slot] = 1'b0;
        end
        for (int round = 0; round < QUEUE - 1; round++) begin
          for (int slot = 0; slot < QUEUE - 1; slot++) begin
            if (!valid[slot] && valid[slot+1]) begin
              valid[slot]   = 1'b1;
              tag[slot]     = tag[slot+1];
              tile[slot]    = tile[slot+1];
              pass[slot]    = pass[slot+1];
              count[slot]   = count[slot+1];
              sums[slot]    = sums[slot+1];
              valid[slot+1] = 1'b0;
            end
          end
        end
      end

      for (int slot = 0; slot < QUEUE; slot++) begin
        queue_valid[slot] <= valid[slot];
        queue_tag[slot]   <= tag[slot];
        queue_tile[slot]  <= tile[slot];
        queue_pass[slot]  <= pass[slot];
        queue_count[slot] <= count[slot];
        queue_sum[slot]   <= sums[slot];
      end
      out_index <= index;
    end
  end

  always_ff @(posedge clk) begin
    if (in_live) begin
      fill_sum[in_index] <= in_sum;
      if (in_opening) begin
        fill_tag   <= in_tag;
        fill_tile  <= in_tile;
        fill_pass  <= in_pass;
        fill_count <= in_count;
      end
    end
  end

  // Drain stream
  drain_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> queue_valid[0])
  else $error("tile_acc unit %0d: output with no complete pass", UNIT);

  drain_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> m_sm_tag == queue_tag[0])
  else $error("tile_acc unit %0d: output of tag %0d, pass of tag %0d", UNIT, m_sm_tag, queue_tag[0]);

  drain_beam :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> m_sm_beam == head_beam)
  else $error("tile_acc unit %0d: output of beam %0d, pass of beam %0d", UNIT, m_sm_beam, head_beam);

  drain_sample_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> m_sm_sample == head_sample)
  else $error("tile_acc unit %0d: sample %0d, expected %0d", UNIT, m_sm_sample, head_sample);

  drain_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take |-> m_sm_data == queue_sum[0][out_index])
  else $error("tile_acc unit %0d: sample %0d sum %h, expected %h", UNIT, m_sm_sample, m_sm_data,
              queue_sum[0][out_index]);

  complete_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_complete |-> !queue_valid[QUEUE-1] || head_done)
  else $error("tile_acc unit %0d: a fourth complete pass", UNIT);

  // Forwarding on every live add, first groups included, once its entry has
  // been written since reset
  logic [ 27:0] committed      [0:127];
  logic [127:0] committed_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_known <= '0;
    end else if (add_live) begin
      committed[add_entry_reg]       <= add_result;
      committed_known[add_entry_reg] <= 1'b1;
    end
  end

  wire add_dropped = drop_valid && (drop_tag == add_tag_reg);

  forwarding_entry_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg && !add_dropped && !add_first_reg |-> committed_known[add_entry_reg])
  else $error("tile_acc unit %0d: later group adds to entry %0d before any write", UNIT,
              add_entry_reg);

  forwarding_sees_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg && !add_dropped && committed_known[add_entry_reg] |->
      add_old_reg == committed[add_entry_reg])
  else $error("tile_acc unit %0d: entry %0d read %h, committed %h", UNIT, add_entry_reg,
              add_old_reg, committed[add_entry_reg]);

  // Buffer ownership
  wire [1:0] fill_state = fill_buffer_reg ? state1 : state0;
  wire [1:0] fill_owner = fill_buffer_reg ? tag1 : tag0;
  wire [1:0] add_state = add_entry_reg[6] ? state1 : state0;
  wire [1:0] add_owner = add_entry_reg[6] ? tag1 : tag0;

  one_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((state0 == STATE_FILL) && (state1 == STATE_FILL)))
  else $error("tile_acc unit %0d: both buffers filling", UNIT);

  add_on_busy_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg |-> (add_state != STATE_FREE) && (add_owner == add_tag_reg))
  else $error("tile_acc unit %0d: add to entry %0d of a buffer it does not own", UNIT,
              add_entry_reg);

  beat_on_filling_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_opening |-> (fill_state == STATE_FILL) && (fill_owner == in_tag))
  else $error("tile_acc unit %0d: beat of tag %0d outside its filling buffer", UNIT, in_tag);

endmodule

bind dwd_tile_acc dwd_tile_acc_properties #(
    .UNITS(UNITS),
    .UNIT (UNIT)
) u_tile_acc_properties (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_tag         (in_tag),
    .in_tile        (in_tile),
    .in_pass        (in_pass),
    .in_count       (in_count),
    .in_first_group (in_first_group),
    .in_last_group  (in_last_group),
    .in_index       (in_index),
    .in_last        (in_last),
    .in_data        (in_data),
    .drop_valid     (drop_valid),
    .drop_tag       (drop_tag),
    .state0         (state_reg[0]),
    .state1         (state_reg[1]),
    .tag0           (tag_reg[0]),
    .tag1           (tag_reg[1]),
    .fill_buffer_reg(fill_buffer_reg),
    .add_valid_reg  (add_valid_reg),
    .add_live       (add_live),
    .add_first_reg  (add_first_reg),
    .add_entry_reg  (add_entry_reg),
    .add_tag_reg    (add_tag_reg),
    .add_old_reg    (add_old_reg),
    .add_result     (add_result),
    .m_sm_valid     (m_sm_valid),
    .m_sm_ready     (m_sm_ready),
    .m_sm_tag       (m_sm_tag),
    .m_sm_beam      (m_sm_beam),
    .m_sm_sample    (m_sm_sample),
    .m_sm_data      (m_sm_data)
);
