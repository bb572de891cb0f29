// M010 sets window_reg instead of clearing it when a late close ends the
// capture. We keep the mutant's window_reg in a shadow register and prove that
// every signal reading window_reg has the same value with the shadow, so the
// mutant never differs from the design in state or outputs.

module m010_ingest_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        cut_reg,
    input wire        group_zero,
    input wire        close_late,
    input wire        wait_zero,
    input wire        beat,
    input wire        group_active,
    input wire        close_fire,
    input wire        expect_done,
    input wire        window_reg,
    input wire        stored_beat,
    input wire        sample_close
);

  reg mutant_window_reg;
  reg started_reg;

  initial started_reg = 1'b0;

  // window_reg update rule with the mutated line
  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n) begin
      mutant_window_reg <= 1'b0;
    end else if (cut_reg) begin
      mutant_window_reg <= 1'b0;
    end else if (group_zero) begin
      if (close_late) begin
        mutant_window_reg <= 1'b1;
      end else if (!wait_zero) begin
        mutant_window_reg <= 1'b0;
      end else begin
        mutant_window_reg <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (started_reg) begin
      assert (stored_beat == (beat && mutant_window_reg && group_active && !group_zero));
      assert (sample_close == ((group_zero || close_fire) && mutant_window_reg && !expect_done));
    end
  end

endmodule

bind dwd_ingest m010_ingest_checker u_m010 (
    .clk         (clk),
    .rst_n       (rst_n),
    .cut_reg     (cut_reg),
    .group_zero  (group_zero),
    .close_late  (close_late),
    .wait_zero   (wait_reg == 16'd0),
    .beat        (beat),
    .group_active(group_active),
    .close_fire  (close_fire),
    .expect_done (expect_reg == groups_reg),
    .window_reg  (window_reg),
    .stored_beat (stored_beat),
    .sample_close(sample_close)
);
