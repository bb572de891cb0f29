// Output staging memory and write-data pipeline
//
// Staging holds 2 KiB slots of 128 words. New output words land in one
// bank and, in accumulate mode, the partial sums read back from frame memory
// land in a second bank at the same place. The sender reads both for each
// beat of a burst and adds them per 32-bit word with saturation, so the
// compounding add costs no extra memory pass.
module dwd_dma_stage #(
    parameter integer SLOT_W = 6
) (
    input wire clk,
    input wire rst_n,

    // New words from the assembly stage
    input wire              new_write,
    input wire [SLOT_W-1:0] new_slot,
    input wire [       6:0] new_word,
    input wire [     127:0] new_data,

    // Partial sums read back from frame memory
    input wire              old_write,
    input wire [SLOT_W-1:0] old_slot,
    input wire [       6:0] old_word,
    input wire [     127:0] old_data,

    // Burst to send
    input  wire              send_valid,
    output wire              send_ready,
    input  wire [SLOT_W-1:0] send_slot,
    input  wire [       6:0] send_first,
    input  wire [       6:0] send_last,
    input  wire [      15:0] send_last_strb,
    input  wire              send_accumulate,
    output wire              send_slot_read,

    // Write data to the AXI master
    output wire         m_wd_valid,
    input  wire         m_wd_ready,
    output wire [127:0] m_wd_data,
    output wire [ 15:0] m_wd_strb,
    output wire         m_wd_last
);

  localparam integer ADDR_W = SLOT_W + 7;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer BEAT_W = 128 + 16 + 1;
  localparam integer FIFO_DEPTH = 4;

  // Sender state
  reg               busy_reg;
  reg  [SLOT_W-1:0] slot_reg;
  reg  [       6:0] word_reg;
  reg  [       6:0] last_reg;
  reg  [      15:0] last_strb_reg;
  reg               accumulate_reg;

  // Read pipeline
  reg               read_valid_reg;
  reg               read_last_reg;
  reg  [      15:0] read_strb_reg;
  reg               read_accumulate_reg;
  reg  [       2:0] in_flight_reg;

  wire              read_issue;
  wire [     127:0] new_rd_data;
  wire [     127:0] old_rd_data;
  wire [     127:0] beat_data;
  wire              fifo_s_ready;
  wire [       2:0] fifo_level;
  wire [BEAT_W-1:0] fifo_m_data;

  // Staging banks
  dwd_ram_1r1w #(
      .WIDTH (128),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_new_bank (
      .clk    (clk),
      .rd_en  (read_issue),
      .rd_addr({slot_reg, word_reg}),
      .rd_data(new_rd_data),
      .wr_en  (new_write),
      .wr_addr({new_slot, new_word}),
      .wr_data(new_data)
  );

  dwd_ram_1r1w #(
      .WIDTH (128),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_old_bank (
      .clk    (clk),
      .rd_en  (read_issue),
      .rd_addr({slot_reg, word_reg}),
      .rd_data(old_rd_data),
      .wr_en  (old_write),
      .wr_addr({old_slot, old_word}),
      .wr_data(old_data)
  );

  // Issue one staging read per cycle while the beat FIFO has room
  assign read_issue = busy_reg && fifo_s_ready &&
      (({1'b0, fifo_level} + {1'b0, in_flight_reg}) < FIFO_DEPTH[3:0]);
  assign send_ready = !busy_reg;
  assign send_slot_read = read_issue && (word_reg == last_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      slot_reg       <= {SLOT_W{1'b0}};
      word_reg       <= 7'd0;
      last_reg       <= 7'd0;
      last_strb_reg  <= 16'd0;
      accumulate_reg <= 1'b0;
    end else if (send_valid && send_ready) begin
      busy_reg       <= 1'b1;
      slot_reg       <= send_slot;
      word_reg       <= send_first;
      last_reg       <= send_last;
      last_strb_reg  <= send_last_strb;
      accumulate_reg <= send_accumulate;
    end else if (read_issue) begin
      word_reg <= word_reg + 7'd1;
      if (word_reg == last_reg) begin
        busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg      <= 1'b0;
      read_last_reg       <= 1'b0;
      read_strb_reg       <= 16'd0;
      read_accumulate_reg <= 1'b0;
    end else begin
      read_valid_reg      <= read_issue;
      read_last_reg       <= read_issue && (word_reg == last_reg);
      read_strb_reg       <= (word_reg == last_reg) ? last_strb_reg : 16'hffff;
      read_accumulate_reg <= accumulate_reg;
    end
  end

  // Beats read but not yet in the FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= 3'd0;
    end else if (read_issue && !read_valid_reg) begin
      in_flight_reg <= in_flight_reg + 3'd1;
    end else if (!read_issue && read_valid_reg) begin
      in_flight_reg <= in_flight_reg - 3'd1;
    end
  end

  // Compounding add, 32-bit saturating per word
  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_add
      wire [31:0] new_word_value = new_rd_data[32*lane+:32];
      wire [31:0] old_word_value = old_rd_data[32*lane+:32];
      wire [32:0] sum = {new_word_value[31], new_word_value} + {old_word_value[31], old_word_value};
      wire [31:0] saturated = (sum[32] != sum[31]) ? {sum[32], {31{!sum[32]}}} : sum[31:0];
      assign beat_data[32*lane+:32] = read_accumulate_reg ? saturated : new_word_value;
    end
  endgenerate

  dwd_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH  (FIFO_DEPTH),
      .LEVEL_W(3)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_valid_reg),
      .s_ready(fifo_s_ready),
      .s_data ({read_last_reg, read_strb_reg, beat_data}),
      .m_valid(m_wd_valid),
      .m_ready(m_wd_ready),
      .m_data (fifo_m_data),
      .level  (fifo_level)
  );

  assign m_wd_data = fifo_m_data[127:0];
  assign m_wd_strb = fifo_m_data[143:128];
  assign m_wd_last = fifo_m_data[144];

endmodule
