// Output staging of the DMA in eight banks of 256-bit words, and the sender
// that reads them back as 16-byte beats. Word w of a slot sits in bank
// (w + rotation) mod 8 with its read-back word four banks on, the rotation
// taken from the slot's beam so that beams draining in step use different
// banks. Only whole words are written, so a lower half waits in its beam's
// residue register until the upper half comes or the line ends. The sender
// requests words ahead of the bus, up to two per bank, and takes them back in
// request order.
module dwd_dma_stage #(
    parameter integer SLOT_W = 6,
    parameter integer BEAMS  = 32,
    parameter integer BEAM_W = 5
) (
    input wire clk,
    input wire rst_n,

    // new 16-byte words
    input  wire              new_valid,
    output wire              new_ready,
    input  wire [SLOT_W-1:0] new_slot,
    input  wire [BEAM_W-1:0] new_beam,
    input  wire [       6:0] new_word,
    input  wire              new_line_last,
    input  wire [     127:0] new_data,

    // beats read back from frame memory
    input wire              old_valid,
    input wire [SLOT_W-1:0] old_slot,
    input wire [       2:0] old_rotation,
    input wire [       6:0] old_word,
    input wire              old_last,
    input wire [     127:0] old_data,

    // burst to send
    input  wire              send_valid,
    output wire              send_ready,
    input  wire [SLOT_W-1:0] send_slot,
    input  wire [       2:0] send_rotation,
    input  wire [       6:0] send_first,
    input  wire [       6:0] send_last,
    input  wire [      15:0] send_last_strb,
    input  wire              send_accumulate,
    output wire              send_slot_read,
    output wire [SLOT_W-1:0] send_read_slot,

    // write data to the AXI master
    output wire         m_wd_valid,
    input  wire         m_wd_ready,
    output wire [127:0] m_wd_data,
    output wire [ 15:0] m_wd_strb,
    output wire         m_wd_last
);

  localparam integer BANKS = 8;
  localparam integer BANK_ADDR_W = 1 + SLOT_W + 3;
  localparam integer RETURN_DEPTH = 2;
  localparam integer WORDS_AHEAD = 16;
  localparam integer TICKET_W = SLOT_W + 3 + 4 + 16;
  localparam integer BEAT_W = 128 + 16 + 1;
  localparam integer BEAT_DEPTH = 4;

  // Bank ports
  wire [      BANKS-1:0] bank_new_valid;
  wire [      BANKS-1:0] bank_new_room;
  wire [      BANKS-1:0] bank_old_valid;
  wire [      BANKS-1:0] bank_read_valid;
  wire [      BANKS-1:0] bank_return_valid;
  wire [      BANKS-1:0] bank_return_pop;
  wire [  256*BANKS-1:0] bank_return_data;
  wire [BANK_ADDR_W-1:0] old_address;
  wire [          255:0] old_full_word;
  wire [BANK_ADDR_W-1:0] read_new_address;
  wire [BANK_ADDR_W-1:0] read_old_address;

  // ------------------------------------------------------------------
  // New words
  // ------------------------------------------------------------------
  reg  [          127:0] residue_reg                               [0:BEAMS-1];

  // A word is written at its upper half, or at its lower half when the line
  // ends there
  wire                   new_writes = new_word[0] || new_line_last;
  wire [            2:0] new_bank = new_word[3:1] + new_beam[2:0];

  // A whole word is registered on its way to its bank. Stage B waits unless
  // every bank's queue has room for two words, the registered one and its own,
  // which keeps the word's bank select off its ready path.
  reg                    new_push_reg;
  reg  [            2:0] new_bank_reg;
  reg  [BANK_ADDR_W-1:0] new_address_reg;
  reg  [          255:0] new_full_word_reg;

  assign new_ready = &bank_new_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      new_push_reg <= 1'b0;
    end else begin
      new_push_reg <= new_valid && new_writes;
    end
  end

  always @(posedge clk) begin
    if (new_valid && new_writes) begin
      new_bank_reg      <= new_bank;
      new_address_reg   <= {1'b0, new_slot, new_word[6:4]};
      new_full_word_reg <= new_word[0] ? {new_data, residue_reg[new_beam]} : {128'd0, new_data};
    end
  end

  always @(posedge clk) begin
    if (new_valid && !new_writes) begin
      residue_reg[new_beam] <= new_data;
    end
  end

  // ------------------------------------------------------------------
  // Read-back words
  // ------------------------------------------------------------------
  reg               old_valid_reg;
  reg  [SLOT_W-1:0] old_slot_reg;
  reg  [       2:0] old_rotation_reg;
  reg  [       6:0] old_word_reg;
  reg               old_last_reg;
  reg  [     127:0] old_data_reg;
  reg  [     127:0] old_residue_reg;

  wire              old_writes = old_word_reg[0] || old_last_reg;
  wire [       2:0] old_bank = old_word_reg[3:1] + old_rotation_reg + 3'd4;

  always @(posedge clk) begin
    if (!rst_n) begin
      old_valid_reg <= 1'b0;
    end else begin
      old_valid_reg <= old_valid;
    end
  end

  always @(posedge clk) begin
    if (old_valid) begin
      old_slot_reg     <= old_slot;
      old_rotation_reg <= old_rotation;
      old_word_reg     <= old_word;
      old_last_reg     <= old_last;
      old_data_reg     <= old_data;
    end
    if (old_valid_reg && !old_writes) begin
      old_residue_reg <= old_data_reg;
    end
  end


  assign old_address = {1'b1, old_slot_reg, old_word_reg[6:4]};
  assign old_full_word = old_word_reg[0] ? {old_data_reg, old_residue_reg} : {128'd0, old_data_reg};

  // ------------------------------------------------------------------
  // Send reads
  // ------------------------------------------------------------------
  reg busy_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [2:0] rotation_reg;
  reg [6:0] word_reg;
  reg [6:0] last_reg;
  reg [15:0] last_strb_reg;
  reg accumulate_reg;
  reg [1:0] credit_reg[0:BANKS-1];

  wire [2:0] issue_bank = word_reg[3:1] + rotation_reg;
  wire [2:0] issue_old_bank = issue_bank + 3'd4;
  wire issue_last = (word_reg[6:1] == last_reg[6:1]);
  wire issue_lower = !word_reg[0];
  wire issue_upper = !issue_last || last_reg[0];
  wire ticket_room;
  wire              issue = busy_reg && ticket_room &&
      (credit_reg[issue_bank] != RETURN_DEPTH[1:0]) &&
      (!accumulate_reg || (credit_reg[issue_old_bank] != RETURN_DEPTH[1:0]));

  // The next burst may start as the last word of this one is requested
  assign send_ready = !busy_reg || (issue && issue_last);
  assign read_new_address = {1'b0, slot_reg, word_reg[6:4]};
  assign read_old_address = {1'b1, slot_reg, word_reg[6:4]};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      slot_reg       <= {SLOT_W{1'b0}};
      rotation_reg   <= 3'd0;
      word_reg       <= 7'd0;
      last_reg       <= 7'd0;
      last_strb_reg  <= 16'd0;
      accumulate_reg <= 1'b0;
    end else if (send_valid && send_ready) begin
      busy_reg       <= 1'b1;
      slot_reg       <= send_slot;
      rotation_reg   <= send_rotation;
      word_reg       <= send_first;
      last_reg       <= send_last;
      last_strb_reg  <= send_last_strb;
      accumulate_reg <= send_accumulate;
    end else if (issue) begin
      word_reg <= {word_reg[6:1] + 6'd1, 1'b0};
      if (issue_last) begin
        busy_reg <= 1'b0;
      end
    end
  end

  // Tickets of requested words, in request order
  wire                ticket_valid;
  wire [TICKET_W-1:0] ticket;
  wire                take;

  dwd_fifo #(
      .WIDTH  (TICKET_W),
      .DEPTH  (WORDS_AHEAD),
      .LEVEL_W(5)
  ) u_tickets (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(issue),
      .s_ready(ticket_room),
      .s_data({
        last_strb_reg, accumulate_reg, issue_last, issue_upper, issue_lower, issue_bank, slot_reg
      }),
      .m_valid(ticket_valid),
      .m_ready(take),
      .m_data(ticket),
      .level()
  );

  wire [SLOT_W-1:0] ticket_slot = ticket[SLOT_W-1:0];
  wire [       2:0] ticket_bank = ticket[SLOT_W+:3];
  wire [       2:0] ticket_old_bank = ticket_bank + 3'd4;
  wire              ticket_lower = ticket[SLOT_W+3];
  wire              ticket_upper = ticket[SLOT_W+4];
  wire              ticket_last = ticket[SLOT_W+5];
  wire              ticket_accumulate = ticket[SLOT_W+6];
  wire [      15:0] ticket_strb = ticket[SLOT_W+7+:16];

  // ------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign bank_new_valid[bank] = new_push_reg && (new_bank_reg == bank);
      assign bank_old_valid[bank] = old_valid_reg && old_writes && (old_bank == bank);
      assign bank_read_valid[bank] = issue && ((issue_bank == bank) ||
          (accumulate_reg && (issue_old_bank == bank)));
      assign bank_return_pop[bank] = take && ((ticket_bank == bank) ||
          (ticket_accumulate && (ticket_old_bank == bank)));

      dwd_dma_bank #(
          .ADDR_W      (BANK_ADDR_W),
          .NEW_DEPTH   (4),
          .RETURN_DEPTH(RETURN_DEPTH)
      ) u_bank (
          .clk         (clk),
          .rst_n       (rst_n),
          .new_valid   (bank_new_valid[bank]),
          .new_room_two(bank_new_room[bank]),
          .new_addr    (new_address_reg),
          .new_data    (new_full_word_reg),
          .old_valid   (bank_old_valid[bank]),
          .old_addr    (old_address),
          .old_data    (old_full_word),
          .read_valid  (bank_read_valid[bank]),
          .read_addr   ((issue_bank == bank) ? read_new_address : read_old_address),
          .return_valid(bank_return_valid[bank]),
          .return_pop  (bank_return_pop[bank]),
          .return_data (bank_return_data[256*bank+:256])
      );

      // words requested and not yet taken
      always @(posedge clk) begin
        if (!rst_n) begin
          credit_reg[bank] <= 2'd0;
        end else if (bank_read_valid[bank] && !bank_return_pop[bank]) begin
          credit_reg[bank] <= credit_reg[bank] + 2'd1;
        end else if (!bank_read_valid[bank] && bank_return_pop[bank]) begin
          credit_reg[bank] <= credit_reg[bank] - 2'd1;
        end
      end
    end
  endgenerate

  // ------------------------------------------------------------------
  // Word take
  // ------------------------------------------------------------------
  reg word_valid_reg;
  reg [255:0] word_new_reg;
  reg [255:0] word_old_reg;
  reg word_lower_reg;
  reg word_upper_reg;
  reg word_last_reg;
  reg word_accumulate_reg;
  reg [15:0] word_strb_reg;

  wire split_free;
  wire word_advance = word_valid_reg && split_free;
  wire word_free = !word_valid_reg || split_free;
  wire         ticket_ready = bank_return_valid[ticket_bank] &&
      (!ticket_accumulate || bank_return_valid[ticket_old_bank]);

  assign take = ticket_valid && ticket_ready && word_free;
  assign send_slot_read = take && ticket_last;
  assign send_read_slot = ticket_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else if (take) begin
      word_valid_reg <= 1'b1;
    end else if (word_advance) begin
      word_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      word_new_reg        <= bank_return_data[256*ticket_bank+:256];
      word_old_reg        <= bank_return_data[256*ticket_old_bank+:256];
      word_lower_reg      <= ticket_lower;
      word_upper_reg      <= ticket_upper;
      word_last_reg       <= ticket_last;
      word_accumulate_reg <= ticket_accumulate;
      word_strb_reg       <= ticket_strb;
    end
  end

  // Compounding add, 32-bit saturating per sample word. Flat synthesis of
  // the large top built a plain add here as a ripple chain (-176 ps), so
  // the carry of the lower half only selects between two upper sums.
  wire [255:0] word_sum;

  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_add
      wire [31:0] new_value = word_new_reg[32*lane+:32];
      wire [31:0] old_value = word_old_reg[32*lane+:32];
      wire [32:0] sum;

      dwd_add_select #(
          .W(33)
      ) u_add (
          .a  ({new_value[31], new_value}),
          .b  ({old_value[31], old_value}),
          .sum(sum)
      );

      assign word_sum[32*lane+:32] = (sum[32] != sum[31]) ? {sum[32], {31{!sum[32]}}} : sum[31:0];
    end
  endgenerate

  // ------------------------------------------------------------------
  // Beat split
  // ------------------------------------------------------------------
  // The whole summed word is registered before its halves are picked. With
  // the half select in front of the adders, flat synthesis shared the adders
  // between the halves and ran the select, the add and the beat FIFO's write
  // into one path.
  reg split_valid_reg;
  reg [255:0] split_data_reg;
  reg split_lower_reg;
  reg split_upper_reg;
  reg split_last_reg;
  reg [15:0] split_strb_reg;

  wire beat_room;
  wire emit = split_valid_reg && beat_room;
  wire emit_final = !split_lower_reg || !split_upper_reg;

  assign split_free = !split_valid_reg || (emit && emit_final);

  always @(posedge clk) begin
    if (!rst_n) begin
      split_valid_reg <= 1'b0;
      split_lower_reg <= 1'b0;
      split_upper_reg <= 1'b0;
    end else if (word_advance) begin
      split_valid_reg <= 1'b1;
      split_lower_reg <= word_lower_reg;
      split_upper_reg <= word_upper_reg;
    end else if (emit) begin
      if (emit_final) begin
        split_valid_reg <= 1'b0;
      end
      if (split_lower_reg) begin
        split_lower_reg <= 1'b0;
      end else begin
        split_upper_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (word_advance) begin
      split_data_reg <= word_accumulate_reg ? word_sum : word_new_reg;
      split_last_reg <= word_last_reg;
      split_strb_reg <= word_strb_reg;
    end
  end

  wire [     127:0] beat_data = split_lower_reg ? split_data_reg[127:0] : split_data_reg[255:128];
  wire              beat_last = split_last_reg && emit_final;

  wire [BEAT_W-1:0] beat_out;

  dwd_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH  (BEAT_DEPTH),
      .LEVEL_W(3)
  ) u_beats (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit),
      .s_ready(beat_room),
      .s_data ({beat_last, beat_last ? split_strb_reg : 16'hffff, beat_data}),
      .m_valid(m_wd_valid),
      .m_ready(m_wd_ready),
      .m_data (beat_out),
      .level  ()
  );

  assign m_wd_data = beat_out[127:0];
  assign m_wd_strb = beat_out[143:128];
  assign m_wd_last = beat_out[144];

endmodule
