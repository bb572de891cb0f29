// Flop FIFO of tagged entries that a drop purges. A drop kills every entry of
// its tag in the drop cycle, and the read pointer moves past a run of killed
// entries at the head in one step, so the entries behind them are offered
// from the second cycle after the drop. Entries offered with a dropped tag are
// taken and discarded.
module dwd_tag_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer PTR_W = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [3:0] dropped,
    input wire       drop_valid,
    input wire [1:0] drop_tag,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [      1:0] s_tag,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [      1:0] m_tag,
    output wire [WIDTH-1:0] m_data,

    output wire [PTR_W:0] level,
    output reg  [    3:0] held
);

  reg [WIDTH-1:0] storage[0:DEPTH-1];
  reg [1:0] tag_reg[0:DEPTH-1];
  reg [DEPTH-1:0] live_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W:0] level_reg;

  wire s_killed = dropped[s_tag] || (drop_valid && drop_tag == s_tag);
  wire push = s_valid && s_ready;
  wire store = push && !s_killed;
  wire pop = m_valid && m_ready;

  assign s_ready = (level_reg != DEPTH[PTR_W:0]);
  assign m_valid = live_reg[read_ptr_reg];
  assign m_tag   = tag_reg[read_ptr_reg];
  assign m_data  = storage[read_ptr_reg];
  assign level   = level_reg;

  // Killed entries at the head, up to the first live one
  reg [PTR_W:0] skip;
  reg skip_open;
  reg [PTR_W-1:0] head_slot;
  integer i;

  always @* begin
    skip = {(PTR_W + 1) {1'b0}};
    skip_open = 1'b1;
    for (i = 0; i < DEPTH; i = i + 1) begin
      head_slot = read_ptr_reg + i[PTR_W-1:0];
      if (skip_open && (i[PTR_W:0] < level_reg) && !live_reg[head_slot]) begin
        skip = skip + 1'b1;
      end else begin
        skip_open = 1'b0;
      end
    end
  end

  wire [PTR_W:0] leave = pop ? {{PTR_W{1'b0}}, 1'b1} : skip;

  always @(posedge clk) begin
    if (push) begin
      storage[write_ptr_reg] <= s_data;
      tag_reg[write_ptr_reg] <= s_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg      <= {DEPTH{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      level_reg     <= {(PTR_W + 1) {1'b0}};
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (drop_valid && tag_reg[i] == drop_tag) begin
          live_reg[i] <= 1'b0;
        end
        if (i[PTR_W:0] < leave) begin
          live_reg[read_ptr_reg+i[PTR_W-1:0]] <= 1'b0;
        end
      end
      if (push) begin
        live_reg[write_ptr_reg] <= store;
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      read_ptr_reg <= read_ptr_reg + leave[PTR_W-1:0];
      level_reg <= level_reg + {{PTR_W{1'b0}}, push} - leave;
    end
  end

  // Tags with a live entry
  always @* begin
    held = 4'd0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (live_reg[i]) begin
        held[tag_reg[i]] = 1'b1;
      end
    end
  end

endmodule
