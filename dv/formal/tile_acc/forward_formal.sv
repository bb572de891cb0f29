// Unbounded proof of the tile accumulator's forwarding, unit 0 of the small build
`include "dwd_defs.vh"

// The inputs are free but for one rule, which the bounded harness proves
// against the beam unit's pass order and the simulation checks on every run
// (beat_on_filling_buffer): a live beat that does not open a pass belongs to
// the filling buffer and carries its owner's tag.
module forward_formal (
    input logic                  clk,
    input logic                  claim,
    input logic [           3:0] claim_cancel,
    input logic                  in_valid,
    input logic [           1:0] in_tag,
    input logic [           7:0] in_tile,
    input logic [           1:0] in_pass,
    input logic [           6:0] in_count,
    input logic                  in_first_group,
    input logic                  in_last_group,
    input logic [           5:0] in_index,
    input logic                  in_last,
    input logic [`DWD_SUM_W-1:0] in_data,
    input logic [          15:0] in_tx_weight,
    input logic                  drop_valid,
    input logic [           1:0] drop_tag,
    input logic                  sm_ready,
    input logic [         767:0] hdr,
    input logic [           6:0] entry_seed
);

  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_FILL = 2'd1;

  // Reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic                  acc_free;
  logic [           1:0] hdr_tag;
  logic                  sm_valid;
  logic [           1:0] sm_tag;
  logic [           3:0] sm_beam;
  logic [          13:0] sm_sample;
  logic                  sm_line_last;
  logic [`DWD_SUM_W-1:0] sm_data;
  logic [          15:0] sm_tx_weight;

  dwd_tile_acc #(
      .UNITS(4),
      .UNIT (0)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .claim         (claim),
      .claim_cancel  (claim_cancel),
      .acc_free      (acc_free),
      .in_valid      (in_valid),
      .in_tag        (in_tag),
      .in_tile       (in_tile),
      .in_pass       (in_pass),
      .in_count      (in_count),
      .in_first_group(in_first_group),
      .in_last_group (in_last_group),
      .in_index      (in_index),
      .in_last       (in_last),
      .in_data       (in_data),
      .in_tx_weight  (in_tx_weight),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .hdr_tag       (hdr_tag),
      .hdr           (hdr),
      .m_sm_valid    (sm_valid),
      .m_sm_ready    (sm_ready),
      .m_sm_tag      (sm_tag),
      .m_sm_beam     (sm_beam),
      .m_sm_sample   (sm_sample),
      .m_sm_line_last(sm_line_last),
      .m_sm_data     (sm_data),
      .m_sm_tx_weight(sm_tx_weight)
  );

  wire in_live = in_valid && !(drop_valid && (drop_tag == in_tag));
  wire in_opening = in_first_group && (in_index == 6'd0);
  wire [1:0] fill_state = dut.state_reg[dut.fill_buffer_reg];
  wire [1:0] fill_owner = dut.tag_reg[dut.fill_buffer_reg];

  always_comb begin
    if (rst_n && in_live && !in_opening) begin
      assume ((fill_state == STATE_FILL) && (fill_owner == in_tag));
    end
  end

  // One entry stands for all. Its committed value is taken from the memory
  // in reset and follows every add that is not dropped.
  logic [           6:0] watched_entry;
  logic [`DWD_SUM_W-1:0] committed;
  logic                  started = 1'b0;
  logic                  forwarded;

  wire [6:0] entry_now = rst_n ? watched_entry : entry_seed;
  wire [`DWD_SUM_W-1:0] committed_now = rst_n ? committed : dut.entry_mem[entry_seed];

  always_ff @(posedge clk) begin
    started   <= rst_n;
    forwarded <= dut.forward && dut.take && (dut.read_entry == entry_now);
    if (!rst_n) watched_entry <= entry_seed;
    committed <= (dut.add_live && (dut.add_entry_reg == entry_now)) ? dut.add_result : committed_now;
  end

  wire add_dropped = drop_valid && (drop_tag == dut.add_tag_reg);
  wire [1:0] add_state = dut.state_reg[dut.add_entry_reg[6]];
  wire [1:0] add_owner = dut.tag_reg[dut.add_entry_reg[6]];

  always_comb begin
    if (started) begin
      // Forwarding: a live add reads the entry's committed value, written or
      // still in the add stage
      if (dut.add_valid_reg && !add_dropped && (dut.add_entry_reg == watched_entry)) begin
        forwarding_sees_committed : assert (dut.add_old_reg == committed);
      end
      if (dut.add_valid_reg && dut.add_first_reg) begin
        first_group_writes : assert (dut.add_result == dut.add_data_reg);
      end

      // Strengthening invariants for the induction
      committed_in_memory : assert (committed == dut.entry_mem[watched_entry]);
      if (dut.add_valid_reg) begin
        add_on_busy_buffer : assert ((add_state != STATE_FREE) && (add_owner == dut.add_tag_reg));
      end
    end
  end

`ifdef COVER
  always_comb begin
    if (started) begin
      cover_forwarded_add : cover (forwarded && dut.add_valid_reg && !add_dropped &&
                                   !dut.add_first_reg && (dut.add_entry_reg == watched_entry));
      cover_dropped_add : cover (dut.add_valid_reg && add_dropped &&
                                 (dut.add_entry_reg == watched_entry));
      cover_read_after_drop : cover (dut.add_valid_reg && add_dropped && dut.forward && in_valid);
    end
  end
`endif

endmodule
