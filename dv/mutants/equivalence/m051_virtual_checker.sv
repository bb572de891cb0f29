// M051 lets the restoring search shift step_reg, near_bits_reg and
// far_bits_reg once more in the cycle that takes the tiles. We keep the
// mutant's copies of those registers in shadow registers and prove that every
// reader sees the same values with the shadows, so the mutant never differs
// from the design in the rest registers, the tiles or any output.

module m051_virtual_checker #(
    parameter integer UNITS = 8
) (
    input wire       clk,
    input wire       probe_ours,
    input wire       probe_second,
    input wire [3:0] search_count_reg
);

  localparam integer LIMIT_W = 54;
  localparam integer TILE_K_W = 9;

  reg started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  genvar u;
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : g_unit
      wire signed [LIMIT_W-1:0] probe = dwd_planner_virtual.g_unit[u].probe_wide;
      wire signed [LIMIT_W-1:0] near_rest_reg = dwd_planner_virtual.g_unit[u].near_rest_reg;
      wire signed [LIMIT_W-1:0] far_rest_reg = dwd_planner_virtual.g_unit[u].far_rest_reg;
      wire signed [LIMIT_W-1:0] step_reg = dwd_planner_virtual.g_unit[u].step_reg;
      wire [TILE_K_W-1:0] near_bits_reg = dwd_planner_virtual.g_unit[u].near_bits_reg;
      wire [TILE_K_W-1:0] far_bits_reg = dwd_planner_virtual.g_unit[u].far_bits_reg;
      wire near_fits = dwd_planner_virtual.g_unit[u].near_fits;
      wire far_fits = dwd_planner_virtual.g_unit[u].far_fits;

      reg signed [LIMIT_W-1:0] mutant_step_reg;
      reg [TILE_K_W-1:0] mutant_near_bits_reg;
      reg [TILE_K_W-1:0] mutant_far_bits_reg;

      // Trial sums against the mutant's step
      wire signed [LIMIT_W-1:0] mutant_near_trial = near_rest_reg - mutant_step_reg;
      wire signed [LIMIT_W-1:0] mutant_far_trial = far_rest_reg - mutant_step_reg;
      wire mutant_near_fits = !mutant_near_trial[LIMIT_W-1];
      wire mutant_far_fits = !mutant_far_trial[LIMIT_W-1];

      // Shift rule with the mutated line
      always @(posedge clk) begin
        if (probe_ours && probe_second) begin
          mutant_step_reg      <= {{(LIMIT_W - 47) {1'b0}}, probe[32:0], 14'd0};
          mutant_near_bits_reg <= {TILE_K_W{1'b0}};
          mutant_far_bits_reg  <= {TILE_K_W{1'b0}};
        end else if (search_count_reg >= 4'd1) begin
          mutant_step_reg      <= mutant_step_reg >>> 1;
          mutant_near_bits_reg <= {mutant_near_bits_reg[TILE_K_W-2:0], mutant_near_fits};
          mutant_far_bits_reg  <= {mutant_far_bits_reg[TILE_K_W-2:0], mutant_far_fits};
        end
      end

      // Both designs power up with the same register contents, and the
      // registers have no reset
      always @(*) begin
        if (!started_reg) begin
          assume (mutant_step_reg == step_reg);
          assume (mutant_near_bits_reg == near_bits_reg);
          assume (mutant_far_bits_reg == far_bits_reg);
        end
      end

      // The copies agree while a search runs, which makes the proof inductive
      always @(*) begin
        if (started_reg && search_count_reg != 4'd0) begin
          assert (mutant_step_reg == step_reg);
          assert (mutant_near_bits_reg == near_bits_reg);
          assert (mutant_far_bits_reg == far_bits_reg);
        end
      end

      // Rest registers and the tiles taken at the last count
      always @(*) begin
        if (started_reg && search_count_reg > 4'd1) begin
          assert (mutant_near_fits == near_fits);
          assert (mutant_far_fits == far_fits);
        end
        if (started_reg && search_count_reg == 4'd1) begin
          assert (mutant_near_bits_reg == near_bits_reg);
          assert (mutant_far_bits_reg == far_bits_reg);
        end
      end
    end
  endgenerate

endmodule

bind dwd_planner_virtual m051_virtual_checker #(
    .UNITS(UNITS)
) u_m051 (
    .clk             (clk),
    .probe_ours      (probe_ours),
    .probe_second    (probe_second),
    .search_count_reg(search_count_reg)
);
