// M004 changes only the reset value of commit_index. The sequencer reads
// commit_index only while commit is high, so we prove that commit never comes
// before a write of commit_index since the last reset.

module m004_fetch_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       commit,
    input wire [2:0] state_reg
);

  localparam [2:0] ST_CHECK = 3'd5;

  reg written_reg;
  reg started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n) begin
      written_reg <= 1'b0;
    end else if (state_reg == ST_CHECK) begin
      written_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (started_reg && rst_n && commit) begin
      assert (written_reg);
    end
  end

endmodule

bind dwd_seq_fetch m004_fetch_checker u_m004 (
    .clk      (clk),
    .rst_n    (rst_n),
    .commit   (commit),
    .state_reg(state_reg)
);
