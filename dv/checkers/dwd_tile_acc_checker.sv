// Tile accumulator invariants, bound into every dwd_tile_acc
`include "dwd_defs.vh"

module dwd_tile_acc_checker #(
    parameter integer UNITS = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          opening,
    input logic                          alloc_ok,
    input logic [                   3:0] pending_reg,
    input logic                          acc_free,
    input logic [                   1:0] state0,
    input logic [                   1:0] state1,
    input logic [                   6:0] count0,
    input logic [                   6:0] count1,
    input logic                          out_load,
    input logic                          drain_buffer,
    input logic                          drain_last,
    input logic [                   1:0] buffer_dropped,
    input logic                          add_valid_reg,
    input logic                          add_live,
    input logic                          add_first_reg,
    input logic                          first_write_reg,
    input logic [                   6:0] add_entry_reg,
    input logic [                  27:0] add_old_reg,
    input logic [                  27:0] add_data_reg,
    input logic [                  27:0] add_result,
    input logic                          drop_valid,
    input logic [                   1:0] drop_tag,
    input logic [                   1:0] add_tag_reg,
    input logic                          m_sm_valid,
    input logic                          m_sm_ready,
    input logic [                   1:0] m_sm_tag,
    input logic [`DWD_BEAM_W(UNITS)-1:0] m_sm_beam,
    input logic [                  13:0] m_sm_sample,
    input logic                          m_sm_line_last,
    input logic [                  27:0] m_sm_data,
    input logic [                  15:0] m_sm_tx_weight
);

  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_DONE = 2'd2;
  // Ready cycles a complete buffer may wait: the older buffer and its own
  localparam integer DRAIN_BOUND = 2 * `DWD_TILE_OUTPUTS;

  // The first cycle after a reset still samples the cycle before it, so the
  // checks that use $past, $stable or $rose skip it. A disable condition reads
  // current values, in which the register has already moved on, hence $sampled.
  logic reset_last;

  always_ff @(posedge clk) reset_last <= !rst_n;

  // Every committed sum, to compare the forwarded reads against
  logic [27:0] shadow[0:127];
  logic [127:0] shadow_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_known <= '0;
    end else if (add_live) begin
      shadow[add_entry_reg] <= add_result;
      shadow_known[add_entry_reg] <= 1'b1;
    end
  end

  wire add_dropped = drop_valid && (drop_tag == add_tag_reg);

  // Reads see the latest sum, written or still in the add stage
  always_ff @(posedge clk) begin
    if (rst_n && add_valid_reg && !add_first_reg && !add_dropped) begin
      assert (shadow_known[add_entry_reg] && (add_old_reg == shadow[add_entry_reg]))
      else
        $error(
            "tile_acc: entry %0d read %h, latest sum %h",
            add_entry_reg,
            add_old_reg,
            shadow[add_entry_reg]
        );
    end
  end

  forwarding_seen_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg && !add_first_reg && !add_dropped |-> add_old_reg == shadow[add_entry_reg]);

  first_group_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_reg && add_first_reg |-> add_result == add_data_reg);

  // The transmit weight is written by first groups only
  weight_write_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_write_reg == (add_valid_reg && add_first_reg));

  // A pass opens only on a free buffer, and acc_free promises one
  open_on_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> alloc_ok);

  acc_free_is_real :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_free |-> (state0 == STATE_FREE) || (state1 == STATE_FREE));

  claims_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pending_reg <= 4'd2);

  // Drain stream holds until taken, unless its event is dropped
  wire sm_dropped = drop_valid && (drop_tag == m_sm_tag);

  sm_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sm_valid && !m_sm_ready && !sm_dropped |=> m_sm_valid);

  sm_payload_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
      m_sm_valid && !m_sm_ready && !sm_dropped |=>
      $stable(
      {m_sm_tag, m_sm_beam, m_sm_sample, m_sm_line_last, m_sm_data, m_sm_tx_weight}
  ));

  // Every complete buffer loads exactly its count of outputs, is freed only
  // by its last load or a drop, and drains within a bound of ready cycles
  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      wire [1:0] state = (buffer == 0) ? state0 : state1;
      wire [6:0] count = (buffer == 0) ? count0 : count1;
      wire load = out_load && (drain_buffer == buffer);
      logic [6:0] loaded;
      logic [7:0] ready_cycles;

      always_ff @(posedge clk) begin
        if (!rst_n || (state != STATE_DONE)) begin
          loaded       <= 7'd0;
          ready_cycles <= 8'd0;
        end else begin
          if (load) loaded <= loaded + 7'd1;
          if (m_sm_ready) ready_cycles <= ready_cycles + 8'd1;
        end
      end

      drain_only_done :
      assert property (@(posedge clk) disable iff (!rst_n) load |-> state == STATE_DONE);

      drain_count_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) state == STATE_DONE |-> loaded < count);

      drain_last_is_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          load && drain_last |-> loaded + 7'd1 == count);

      freed_after_drain :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(reset_last))
          state == STATE_DONE ##1 state == STATE_FREE |->
          $past(load && drain_last) || $past(buffer_dropped[buffer]));

      drain_within_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          state == STATE_DONE |-> ready_cycles < DRAIN_BOUND);
    end
  endgenerate

  // Drain order: outputs of a buffer leave by increasing index
  logic                          last_known;
  logic [                   1:0] last_tag;
  logic [`DWD_BEAM_W(UNITS)-1:0] last_beam;
  logic [                  13:0] last_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_known <= 1'b0;
    end else begin
      if (m_sm_valid && m_sm_ready) begin
        if (m_sm_sample[5:0] != 6'd0) begin
          assert (last_known && (last_tag == m_sm_tag) && (last_beam == m_sm_beam) &&
                  (last_sample + 14'd1 == m_sm_sample))
          else $error("tile_acc: sample %0d of beam %0d out of order", m_sm_sample, m_sm_beam);
        end
        last_known  <= 1'b1;
        last_tag    <= m_sm_tag;
        last_beam   <= m_sm_beam;
        last_sample <= m_sm_sample;
      end
      if (drop_valid && (drop_tag == last_tag)) begin
        last_known <= 1'b0;
      end
    end
  end

endmodule

bind dwd_tile_acc dwd_tile_acc_checker #(
    .UNITS(UNITS)
) u_tile_acc_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .opening        (opening),
    .alloc_ok       (alloc_ok),
    .pending_reg    (pending_reg),
    .acc_free       (acc_free),
    .state0         (state_reg[0]),
    .state1         (state_reg[1]),
    .count0         (count_reg[0]),
    .count1         (count_reg[1]),
    .out_load       (out_load),
    .drain_buffer   (drain_buffer),
    .drain_last     (drain_last),
    .buffer_dropped (buffer_dropped),
    .add_valid_reg  (add_valid_reg),
    .add_live       (add_live),
    .add_first_reg  (add_first_reg),
    .first_write_reg(first_write_reg),
    .add_entry_reg  (add_entry_reg),
    .add_old_reg    (add_old_reg),
    .add_data_reg   (add_data_reg),
    .add_result     (add_result),
    .drop_valid     (drop_valid),
    .drop_tag       (drop_tag),
    .add_tag_reg    (add_tag_reg),
    .m_sm_valid     (m_sm_valid),
    .m_sm_ready     (m_sm_ready),
    .m_sm_tag       (m_sm_tag),
    .m_sm_beam      (m_sm_beam),
    .m_sm_sample    (m_sm_sample),
    .m_sm_line_last (m_sm_line_last),
    .m_sm_data      (m_sm_data),
    .m_sm_tx_weight (m_sm_tx_weight)
);
