// Pipelined signed multiplier for the focusing pool, fixed latency of 6, for
// products of up to 72 bits. The bit products form a Baugh-Wooley array
// whose rows a tree of carry-save adders reduces to two, over two stages, and
// the last three stages add those 24 bits at a time. With SQUARE set the unit
// squares a and leaves b unused, and each cross product enters once at twice
// its weight.
module dwd_focus_mult #(
    parameter integer A_W = 16,
    parameter integer B_W = 16,
    parameter integer SQUARE = 0
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output wire signed [A_W+B_W-1:0] product
);

  localparam integer P_W = A_W + B_W;
  localparam integer ROWS = (SQUARE != 0) ? A_W : B_W + 1;
  localparam integer MAGNITUDE_W = A_W - 1;
  localparam integer LEVELS = tree_levels(ROWS);
  localparam integer EARLY_LEVELS = (LEVELS + 1) / 2;
  localparam integer MIDDLE_ROWS = rows_after(ROWS, EARLY_LEVELS);
  localparam integer SEGMENT_W = 24;
  localparam integer SEGMENTS = 3;
  localparam integer PAD_W = SEGMENTS * SEGMENT_W;

  // Rows left after some levels of 3:2 compression
  function integer rows_after;
    input integer rows;
    input integer levels;
    integer l;
    begin
      rows_after = rows;
      for (l = 0; l < levels; l = l + 1) begin
        rows_after = 2 * (rows_after / 3) + rows_after % 3;
      end
    end
  endfunction

  function integer tree_levels;
    input integer rows;
    integer count;
    begin
      tree_levels = 0;
      count = rows;
      while (count > 2) begin
        count = 2 * (count / 3) + count % 3;
        tree_levels = tree_levels + 1;
      end
    end
  endfunction

  reg [            A_W-1:0] a_reg;
  reg [            B_W-1:0] b_reg;
  reg [P_W*MIDDLE_ROWS-1:0] middle_reg;
  reg [            P_W-1:0] sum_reg;
  reg [            P_W-1:0] carry_reg;

  always @(posedge clk) begin
    a_reg <= a;
    b_reg <= b;
  end

  // Bit products
  reg     [P_W*ROWS-1:0] array_rows;
  integer                i;
  integer                j;

  generate
    if (SQUARE != 0) begin : g_square
      // With s the sign and f = a ^ s, a^2 = f^2 + 2sf + s
      wire [MAGNITUDE_W-1:0] folded = a_reg[MAGNITUDE_W-1:0] ^ {MAGNITUDE_W{a_reg[A_W-1]}};

      always @* begin
        array_rows = {P_W * ROWS{1'b0}};
        for (i = 0; i < MAGNITUDE_W; i = i + 1) begin
          array_rows[P_W*i+2*i] = folded[i];
          for (j = i + 1; j < MAGNITUDE_W; j = j + 1) begin
            array_rows[P_W*i+i+j+1] = folded[i] & folded[j];
          end
        end
        array_rows[P_W*MAGNITUDE_W] = a_reg[A_W-1];
        for (i = 0; i < MAGNITUDE_W; i = i + 1) begin
          array_rows[P_W*MAGNITUDE_W+i+1] = a_reg[A_W-1] & folded[i];
        end
      end
    end else begin : g_product
      // A product of exactly one sign bit enters inverted, and the last row
      // holds the constant 2^(P_W-1) + 2^(A_W-1) + 2^(B_W-1) that this
      // leaves out.
      localparam [P_W-1:0] ONE = {{(P_W - 1) {1'b0}}, 1'b1};
      localparam [P_W-1:0] CORRECTION = (ONE << (P_W - 1)) + (ONE << (A_W - 1)) + (ONE << (B_W - 1));

      always @* begin
        array_rows = {P_W * ROWS{1'b0}};
        for (j = 0; j < B_W; j = j + 1) begin
          for (i = 0; i < A_W; i = i + 1) begin
            array_rows[P_W*j+i+j] = (a_reg[i] & b_reg[j]) ^ ((i == A_W - 1) != (j == B_W - 1));
          end
        end
        array_rows[P_W*B_W+:P_W] = CORRECTION;
      end
    end
  endgenerate

  // Carry-save tree, levels flattened into one vector each
  genvar level;
  genvar group;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer IN_ROWS = rows_after(ROWS, level);
      localparam integer OUT_ROWS = rows_after(ROWS, level + 1);
      localparam integer GROUPS = IN_ROWS / 3;

      wire [ P_W*IN_ROWS-1:0] in_rows;
      wire [P_W*OUT_ROWS-1:0] out_rows;

      if (level == 0) begin : g_first
        assign in_rows = array_rows;
      end else if (level == EARLY_LEVELS) begin : g_middle
        assign in_rows = middle_reg;
      end else begin : g_next
        assign in_rows = g_level[level-1].out_rows;
      end

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [P_W-1:0] x = in_rows[P_W*(3*group)+:P_W];
        wire [P_W-1:0] y = in_rows[P_W*(3*group+1)+:P_W];
        wire [P_W-1:0] z = in_rows[P_W*(3*group+2)+:P_W];
        assign out_rows[P_W*(2*group)+:P_W] = x ^ y ^ z;
        assign out_rows[P_W*(2*group+1)+:P_W] = {
          (x[P_W-2:0] & y[P_W-2:0]) | (x[P_W-2:0] & z[P_W-2:0]) | (y[P_W-2:0] & z[P_W-2:0]), 1'b0
        };
      end

      if (IN_ROWS > 3 * GROUPS) begin : g_pass
        assign out_rows[P_W*OUT_ROWS-1:P_W*2*GROUPS] = in_rows[P_W*IN_ROWS-1:P_W*3*GROUPS];
      end
    end
  endgenerate

  always @(posedge clk) begin
    middle_reg <= g_level[EARLY_LEVELS-1].out_rows;
    sum_reg    <= g_level[LEVELS-1].out_rows[P_W-1:0];
    carry_reg  <= g_level[LEVELS-1].out_rows[2*P_W-1:P_W];
  end

  // Final sum, one segment per stage with the carry between them in a
  // register. Synthesis trades spare time for area, and a single adder
  // across the whole width came out just short of the clock.
  reg [PAD_W-1:0] segment_sum_reg[0:SEGMENTS-1];
  reg [PAD_W-1:0] segment_carry_reg[0:SEGMENTS-1];
  reg [SEGMENTS-1:0] carry_out_reg;

  reg [PAD_W-1:0] segment_sum_next[0:SEGMENTS-1];
  reg [PAD_W-1:0] segment_carry_next[0:SEGMENTS-1];
  reg [SEGMENTS-1:0] carry_out_next;
  reg [SEGMENT_W:0] segment_total;
  reg carry_in;
  integer t;
  integer k;

  always @* begin
    for (t = 0; t < SEGMENTS; t = t + 1) begin
      for (k = 0; k < PAD_W; k = k + 1) begin
        if (t == 0) begin
          segment_sum_next[t][k]   = (k < P_W) ? sum_reg[k] : 1'b0;
          segment_carry_next[t][k] = (k < P_W) ? carry_reg[k] : 1'b0;
        end else begin
          segment_sum_next[t][k]   = segment_sum_reg[t-1][k];
          segment_carry_next[t][k] = segment_carry_reg[t-1][k];
        end
      end
      carry_in = (t == 0) ? 1'b0 : carry_out_reg[t-1];
      segment_total = {1'b0, segment_sum_next[t][t*SEGMENT_W+:SEGMENT_W]} +
          {1'b0, segment_carry_next[t][t*SEGMENT_W+:SEGMENT_W]} + {{SEGMENT_W{1'b0}}, carry_in};
      segment_sum_next[t][t*SEGMENT_W+:SEGMENT_W] = segment_total[SEGMENT_W-1:0];
      segment_carry_next[t][t*SEGMENT_W+:SEGMENT_W] = {SEGMENT_W{1'b0}};
      carry_out_next[t] = segment_total[SEGMENT_W];
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < SEGMENTS; t = t + 1) begin
      segment_sum_reg[t]   <= segment_sum_next[t];
      segment_carry_reg[t] <= segment_carry_next[t];
    end
    carry_out_reg <= carry_out_next;
  end

  assign product = segment_sum_reg[SEGMENTS-1][P_W-1:0];

endmodule
