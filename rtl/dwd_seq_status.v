// Status writer of the sequencer. Once the head entry of the event table is
// complete, the write of its 16-byte record is handed to the AXI master as one
// single-beat burst. The record is taken from the live entry in the cycle the
// write first shows AWVALID, so an abort stays open until then. The write
// response advances the ring head and updates the broken bit of the event's
// compounding set, which later records of that set read as COMPOUND_BROKEN.

`include "dwd_defs.vh"

module dwd_seq_status (
    input wire clk,
    input wire rst_n,

    // ring registers
    input  wire        ring_clear,
    input  wire [12:0] ring_size,
    output reg  [11:0] ring_head,
    output wire [11:0] head_next,

    // head entry of the event table
    input wire                       head_ready,
    input wire [`DWD_ST_FLAGS_W-1:0] head_unit_flags,
    input wire                       head_invalid,
    input wire                       head_missed,
    input wire                       head_aborted,
    input wire                       head_compound,
    input wire [                1:0] head_set,
    input wire [               28:0] head_slot,
    input wire [               11:0] head_index,
    input wire [               31:0] head_spread,
    input wire [               15:0] head_samples,
    input wire [               31:0] head_fire_seq,

    // completion
    output wire                       stat_idle,
    output wire                       stat_done,
    output reg  [`DWD_ST_FLAGS_W-1:0] stat_flags,
    output reg                        stat_invalid,

    // write client 1 of the AXI master
    output reg                        stat_wq_valid,
    input  wire                       stat_wq_ready,
    output reg  [`DWD_AXI_ADDR_W-1:0] stat_wq_addr,
    output wire [                7:0] stat_wq_len,
    output reg                        stat_wd_valid,
    input  wire                       stat_wd_ready,
    output reg  [`DWD_AXI_DATA_W-1:0] stat_wd_data,
    output wire [               15:0] stat_wd_strb,
    output wire                       stat_wd_last,
    input  wire                       stat_wb_valid
);

  localparam integer FLAGS_W = `DWD_ST_FLAGS_W;
  localparam [FLAGS_W-1:0] FAIL_FLAGS = (1 << `DWD_ST_INVALID) | (1 << `DWD_ST_MISSED) |
      (1 << `DWD_ST_OVERRUN) | (1 << `DWD_ST_BUS_ERROR) | (1 << `DWD_ST_ABORTED);

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_ADDR = 3'd1;
  localparam [STATE_W-1:0] ST_ISSUE = 3'd2;
  localparam [STATE_W-1:0] ST_DATA = 3'd3;
  localparam [STATE_W-1:0] ST_RESP = 3'd4;

  reg [STATE_W-1:0] state_reg;
  reg compound_reg;
  reg [1:0] set_reg;
  reg [3:0] broken_reg;

  assign stat_idle = state_reg == ST_IDLE;
  assign stat_done = (state_reg == ST_RESP) && stat_wb_valid;

  // record flags
  reg [FLAGS_W-1:0] head_flags;

  always @(*) begin
    head_flags = head_unit_flags;
    head_flags[`DWD_ST_DONE] = 1'b1;
    head_flags[`DWD_ST_INVALID] = head_invalid;
    head_flags[`DWD_ST_MISSED] = head_missed;
    head_flags[`DWD_ST_ABORTED] = head_aborted;
    head_flags[`DWD_ST_COMPOUND_BROKEN] = broken_reg[head_set] && head_compound;
  end

  wire head_failed = |(head_flags & FAIL_FLAGS);

  assign stat_wq_len  = 8'd0;
  assign stat_wd_strb = 16'hFFFF;
  assign stat_wd_last = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      stat_wq_valid <= 1'b0;
      stat_wq_addr <= {`DWD_AXI_ADDR_W{1'b0}};
      stat_wd_valid <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (head_ready) begin
            stat_wq_valid <= 1'b1;
            stat_wq_addr <= {head_slot, 11'd0} | `DWD_STATUS_OFFSET;
            state_reg <= ST_ADDR;
          end
        end
        ST_ADDR: begin
          if (stat_wq_ready) begin
            stat_wq_valid <= 1'b0;
            state_reg <= ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          stat_wd_valid <= 1'b1;
          state_reg <= ST_DATA;
        end
        ST_DATA: begin
          if (stat_wd_ready) begin
            stat_wd_valid <= 1'b0;
            state_reg <= ST_RESP;
          end
        end
        default: begin
          if (stat_wb_valid) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // The master raises AWVALID in the cycle after its grant, which is ST_ISSUE.
  // We take the record there, so an abort seen before that cycle marks it
  // ABORTED, and W data could not leave any earlier anyway.
  wire record_take = state_reg == ST_ISSUE;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_wd_data <= {`DWD_AXI_DATA_W{1'b0}};
      stat_flags <= {FLAGS_W{1'b0}};
      stat_invalid <= 1'b0;
      compound_reg <= 1'b0;
      set_reg <= 2'd0;
    end else if (record_take) begin
      stat_wd_data <= {
        head_fire_seq,
        16'd0,
        head_samples,
        head_spread,
        4'd0,
        head_index,
        {(16 - FLAGS_W) {1'b0}},
        head_flags
      };
      stat_flags <= head_flags;
      stat_invalid <= head_invalid;
      compound_reg <= head_compound ? (broken_reg[head_set] || head_failed) : head_failed;
      set_reg <= head_set;
    end
  end

  // ring head and broken bits of the compounding sets
  wire [12:0] head_plus = {1'b0, ring_head} + 13'd1;
  assign head_next = (head_plus >= ring_size) ? 12'd0 : head_plus[11:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_head  <= 12'd0;
      broken_reg <= 4'd0;
    end else begin
      if (ring_clear) begin
        ring_head <= 12'd0;
      end else if (stat_done) begin
        ring_head <= head_next;
      end
      if (stat_done) begin
        broken_reg[set_reg] <= compound_reg;
      end
    end
  end

endmodule
