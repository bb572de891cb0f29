// Double-buffered tile accumulator of one beam unit. The first group of a pass
// writes its sums into a free buffer and later groups add to them by
// read-modify-write, with the add result forwarded to a read of the same entry
// in the cycle it is written. A buffer that has taken its last group drains in
// output order to the IQ demodulator and is freed after its last entry. The
// first group also stores the transmit weight of each output, which drains
// beside its sum.

`include "dwd_defs.vh"

module dwd_tile_acc #(
    parameter integer UNITS = 8,
    parameter integer UNIT  = 0
) (
    input wire clk,
    input wire rst_n,

    // Passes opened at the front of the beam unit
    input  wire       claim,
    input  wire [3:0] claim_cancel,
    output wire       acc_free,

    // Group sums
    input wire                         in_valid,
    input wire [       `DWD_TAG_W-1:0] in_tag,
    input wire [`DWD_TILE_INDEX_W-1:0] in_tile,
    input wire [      `DWD_PASS_W-1:0] in_pass,
    input wire [                  6:0] in_count,
    input wire                         in_first_group,
    input wire                         in_last_group,
    input wire [                  5:0] in_index,
    input wire                         in_last,
    input wire [       `DWD_SUM_W-1:0] in_data,
    input wire [    `DWD_WEIGHT_W-1:0] in_tx_weight,

    input wire                  drop_valid,
    input wire [`DWD_TAG_W-1:0] drop_tag,

    // Header of the draining buffer's event
    output wire [`DWD_TAG_W-1:0] hdr_tag,
    // Only the output count is used
    // verilator lint_off UNUSEDSIGNAL
    input  wire [     `DWD_HDR_W-1:0] hdr,
    // verilator lint_on UNUSEDSIGNAL

    // Drain
    output wire                           m_sm_valid,
    input  wire                           m_sm_ready,
    output wire [         `DWD_TAG_W-1:0] m_sm_tag,
    output wire [ `DWD_BEAM_W(UNITS)-1:0] m_sm_beam,
    output wire [`DWD_OUTPUT_INDEX_W-1:0] m_sm_sample,
    output wire                           m_sm_line_last,
    output wire [         `DWD_SUM_W-1:0] m_sm_data,
    output wire [      `DWD_WEIGHT_W-1:0] m_sm_tx_weight
);

  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);
  localparam integer SUM_W = `DWD_SUM_W;
  localparam integer WEIGHT_W = `DWD_WEIGHT_W;
  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer TILE_W = `DWD_TILE_INDEX_W;
  localparam integer SAMPLE_W = `DWD_OUTPUT_INDEX_W;
  localparam integer ENTRY_W = 7;
  localparam [1:0] STATE_FREE = 2'd0;
  localparam [1:0] STATE_FILL = 2'd1;
  localparam [1:0] STATE_DONE = 2'd2;

  reg  [      SUM_W-1:0] entry_mem        [0:127];
  reg  [   WEIGHT_W-1:0] weight_mem       [0:127];

  // Buffer state and the block context it holds
  reg  [            1:0] state_reg        [  0:1];
  reg  [      TAG_W-1:0] tag_reg          [  0:1];
  reg  [     TILE_W-1:0] tile_reg         [  0:1];
  reg  [`DWD_PASS_W-1:0] pass_reg         [  0:1];
  reg  [            6:0] count_reg        [  0:1];
  reg                    fill_buffer_reg;
  reg                    oldest_reg;
  reg  [            3:0] pending_reg;
  reg                    acc_free_reg;

  // Add stage
  reg                    add_valid_reg;
  reg  [    ENTRY_W-1:0] add_entry_reg;
  reg                    add_first_reg;
  reg                    add_complete_reg;
  reg  [      TAG_W-1:0] add_tag_reg;
  reg  [      SUM_W-1:0] add_old_reg;
  reg  [      SUM_W-1:0] add_data_reg;
  reg  [   WEIGHT_W-1:0] add_weight_reg;
  reg                    first_write_reg;

  // Drain
  reg  [            5:0] drain_index_reg;
  reg                    sm_valid_reg;
  reg  [      TAG_W-1:0] sm_tag_reg;
  reg  [     BEAM_W-1:0] sm_beam_reg;
  reg  [   SAMPLE_W-1:0] sm_sample_reg;
  reg                    sm_line_last_reg;
  reg  [      SUM_W-1:0] sm_data_reg;
  reg  [   WEIGHT_W-1:0] sm_weight_reg;


  wire                   in_live;
  wire                   opening;
  wire                   alloc_buffer;
  wire                   alloc_ok;
  wire                   write_buffer;
  wire                   take;
  wire [    ENTRY_W-1:0] read_entry;
  wire                   forward;
  wire [      SUM_W-1:0] read_value;
  wire                   add_live;
  wire [      SUM_W-1:0] add_result;
  wire                   weight_write;
  wire                   drain_buffer;
  wire                   drain_kill;
  wire                   drain_ready;
  wire                   out_load;
  wire                   drain_last;
  wire [   SAMPLE_W-1:0] drain_sample;
  wire [   SAMPLE_W-1:0] line_last_sample;
  wire [      SUM_W-1:0] drain_value;
  wire [            1:0] buffer_dropped;
  wire [            3:0] pending_next;
  wire [            3:0] free_next;
  wire                   busy_next0;
  wire                   busy_next1;

  // Read stage
  assign in_live      = in_valid && !(drop_valid && (drop_tag == in_tag));
  assign opening      = in_live && in_first_group && (in_index == 6'd0);
  assign alloc_buffer = (state_reg[0] == STATE_FREE) ? 1'b0 : 1'b1;
  assign alloc_ok     = (state_reg[alloc_buffer] == STATE_FREE);
  assign write_buffer = opening ? alloc_buffer : fill_buffer_reg;
  assign take         = in_live && (!opening || alloc_ok);
  assign read_entry   = {write_buffer, in_index};

  // A read of the entry being written takes the add result
  assign forward      = add_valid_reg && (add_entry_reg == read_entry);
  assign read_value   = forward ? add_result : entry_mem[read_entry];

  // Add stage
  assign add_live     = add_valid_reg && !(drop_valid && (drop_tag == add_tag_reg));
  assign add_result   = add_first_reg ? add_data_reg : add_old_reg + add_data_reg;

  always @(posedge clk) begin
    add_entry_reg    <= read_entry;
    add_first_reg    <= in_first_group;
    add_complete_reg <= in_last_group && in_last;
    add_tag_reg      <= in_tag;
    add_old_reg      <= read_value;
    add_data_reg     <= in_data;
    add_weight_reg   <= in_tx_weight;
  end

  always @(posedge clk) begin
    if (add_live) begin
      entry_mem[add_entry_reg] <= add_result;
    end
  end

  // Later groups carry the same weight, so only the first one writes it. The
  // write enable has a flop of its own to keep the store's fan-out off
  // add_first_reg, which is on the forwarding path.
  assign weight_write = first_write_reg && !(drop_valid && (drop_tag == add_tag_reg));

  always @(posedge clk) begin
    if (weight_write) begin
      weight_mem[add_entry_reg] <= add_weight_reg;
    end
  end

  // Drain of the oldest buffer
  assign drain_buffer     = oldest_reg;
  assign hdr_tag          = tag_reg[drain_buffer];
  assign drain_kill       = drop_valid && (drop_tag == tag_reg[drain_buffer]);
  assign drain_ready      = (state_reg[drain_buffer] == STATE_DONE) && !drain_kill;
  assign out_load         = drain_ready && (!sm_valid_reg || m_sm_ready);
  assign drain_last       = ({1'b0, drain_index_reg} == count_reg[drain_buffer] - 7'd1);
  assign drain_sample     = {tile_reg[drain_buffer], drain_index_reg};
  assign line_last_sample = hdr[32*`DWD_HDR_OUTPUT+:SAMPLE_W];
  assign drain_value      = entry_mem[{drain_buffer, drain_index_reg}];

  always @(posedge clk) begin
    if (out_load) begin
      sm_tag_reg       <= tag_reg[drain_buffer];
      sm_beam_reg      <= pass_reg[drain_buffer] * UNITS[BEAM_W-1:0] + UNIT[BEAM_W-1:0];
      sm_sample_reg    <= drain_sample;
      sm_line_last_reg <= (drain_sample == line_last_sample);
      sm_data_reg      <= drain_value;
      sm_weight_reg    <= weight_mem[{drain_buffer, drain_index_reg}];
    end
  end

  // Buffer states
  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      assign buffer_dropped[buffer] = drop_valid && (state_reg[buffer] != STATE_FREE) &&
          (tag_reg[buffer] == drop_tag);

      reg [1:0] state_next;

      always @(*) begin
        state_next = state_reg[buffer];
        if (buffer_dropped[buffer]) begin
          state_next = STATE_FREE;
        end else if (opening && alloc_ok && (alloc_buffer == buffer)) begin
          state_next = STATE_FILL;
        end else if (add_live && add_complete_reg && (add_entry_reg[ENTRY_W-1] == buffer)) begin
          state_next = STATE_DONE;
        end else if (out_load && drain_last && (drain_buffer == buffer)) begin
          state_next = STATE_FREE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[buffer] <= STATE_FREE;
        end else begin
          state_reg[buffer] <= state_next;
        end
      end

      always @(posedge clk) begin
        if (opening && alloc_ok && (alloc_buffer == buffer)) begin
          tag_reg[buffer]   <= in_tag;
          tile_reg[buffer]  <= in_tile;
          pass_reg[buffer]  <= in_pass;
          count_reg[buffer] <= in_count;
        end
      end
    end
  endgenerate

  // Free buffers not yet taken by a pass in the lane pipeline
  assign busy_next0   = (g_buffer[0].state_next != STATE_FREE);
  assign busy_next1   = (g_buffer[1].state_next != STATE_FREE);
  assign free_next    = 4'd2 - {3'd0, busy_next0} - {3'd0, busy_next1};
  assign pending_next = pending_reg + {3'd0, claim} - {3'd0, opening} - claim_cancel;

  always @(posedge clk) begin
    if (!rst_n) begin
      add_valid_reg   <= 1'b0;
      first_write_reg <= 1'b0;
      fill_buffer_reg <= 1'b0;
      oldest_reg      <= 1'b0;
      pending_reg     <= 4'd0;
      acc_free_reg    <= 1'b1;
      drain_index_reg <= 6'd0;
      sm_valid_reg    <= 1'b0;
    end else begin
      add_valid_reg   <= take;
      first_write_reg <= take && in_first_group;
      if (opening) begin
        fill_buffer_reg <= write_buffer;
      end

      // The older of two busy buffers drains first
      if (busy_next0 && busy_next1) begin
        if (!(state_reg[0] != STATE_FREE && state_reg[1] != STATE_FREE)) begin
          oldest_reg <= (state_reg[0] != STATE_FREE) ? 1'b0 : 1'b1;
        end
      end else if (busy_next0) begin
        oldest_reg <= 1'b0;
      end else if (busy_next1) begin
        oldest_reg <= 1'b1;
      end

      pending_reg  <= pending_next;
      acc_free_reg <= (free_next > pending_next);

      if (buffer_dropped[drain_buffer]) begin
        drain_index_reg <= 6'd0;
      end else if (out_load) begin
        drain_index_reg <= drain_last ? 6'd0 : drain_index_reg + 6'd1;
      end

      if (out_load) begin
        sm_valid_reg <= 1'b1;
      end else if (m_sm_ready || (drop_valid && (drop_tag == sm_tag_reg))) begin
        sm_valid_reg <= 1'b0;
      end
    end
  end

  assign acc_free       = acc_free_reg;
  assign m_sm_valid     = sm_valid_reg;
  assign m_sm_tag       = sm_tag_reg;
  assign m_sm_beam      = sm_beam_reg;
  assign m_sm_sample    = sm_sample_reg;
  assign m_sm_line_last = sm_line_last_reg;
  assign m_sm_data      = sm_data_reg;
  assign m_sm_tx_weight = sm_weight_reg;

endmodule
