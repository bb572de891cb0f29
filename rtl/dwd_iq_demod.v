// IQ demodulator of one beam unit. RF beats are scaled and saturated. In IQ
// mode each beat is mixed with the NCO, pushed into its beam's FIR history,
// and every D-th beat opens a FIR job whose 16 taps are summed MACS at a time.
// Beats are accepted only while the output FIFO has room for every result in
// flight and the FIR engine is free for a new job, so the pipeline never stalls.

`include "dwd_defs.vh"

module dwd_iq_demod #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // Tile accumulator drain
    input  wire                           s_sm_valid,
    output wire                           s_sm_ready,
    input  wire [         `DWD_TAG_W-1:0] s_sm_tag,
    input  wire [ `DWD_BEAM_W(UNITS)-1:0] s_sm_beam,
    input  wire [`DWD_OUTPUT_INDEX_W-1:0] s_sm_sample,
    input  wire                           s_sm_line_last,
    input  wire [         `DWD_SUM_W-1:0] s_sm_data,

    // Fields of every event, entry t at [W*t +: W]
    input wire [                    `DWD_EVENTS-1:0] iq_by_tag,
    input wire [                  3*`DWD_EVENTS-1:0] decimation_by_tag,
    input wire [                    `DWD_EVENTS-1:0] bank_by_tag,
    input wire [`DWD_OUTPUT_INDEX_W*`DWD_EVENTS-1:0] count_by_tag,
    input wire [                 32*`DWD_EVENTS-1:0] nco_by_tag,
    input wire [                 16*`DWD_EVENTS-1:0] gain_by_tag,

    // Both banks of the IQ FIR table
    input wire [2*`DWD_IQ_TAPS*`DWD_COEF_W-1:0] iq_coef,

    input wire                  drop_valid,
    input wire [`DWD_TAG_W-1:0] drop_tag,

    // To the DMA
    output wire                           m_ot_valid,
    input  wire                           m_ot_ready,
    output wire [         `DWD_TAG_W-1:0] m_ot_tag,
    output wire [ `DWD_BEAM_W(UNITS)-1:0] m_ot_beam,
    output wire [`DWD_OUTPUT_INDEX_W-1:0] m_ot_sample,
    output wire                           m_ot_line_last,
    output wire [                   63:0] m_ot_data
);

  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);
  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer SAMPLE_W = `DWD_OUTPUT_INDEX_W;
  localparam integer SUM_W = `DWD_SUM_W;
  localparam integer TAPS = `DWD_IQ_TAPS;
  localparam integer COEF_W = `DWD_COEF_W;
  localparam integer OUT_W = `DWD_OUT_W;
  localparam integer MIX_W = SUM_W + COEF_W;
  localparam integer TAP_PRODUCT_W = SUM_W + COEF_W;
  localparam integer FIR_W = TAP_PRODUCT_W + 4;
  localparam integer TRIM_W = FIR_W - 15;
  localparam integer SCALED_W = TRIM_W + 17;
  localparam integer SHIFTED_W = SCALED_W - 8;
  localparam integer HISTORY_W = (TAPS - 1) * SUM_W;

  // Taps per cycle: twice the build's demand at decimation 1
  localparam integer MACS = (LANES == 16) ? 4 : 8;
  localparam integer SLICES = TAPS / MACS;
  localparam integer LEVELS = (MACS == 8) ? 2 : 1;
  localparam integer SLICE_W = (SLICES > 2) ? 2 : 1;

  localparam integer FIFO_DEPTH = 16;
  localparam integer F_IQ = 0;
  localparam integer F_LINE_LAST = 1;
  localparam integer F_TAG = 2;
  localparam integer F_BEAM = F_TAG + TAG_W;
  localparam integer F_SAMPLE = F_BEAM + BEAM_W;
  localparam integer F_I = F_SAMPLE + SAMPLE_W;
  localparam integer F_Q = F_I + OUT_W;
  localparam integer FIFO_W = F_Q + OUT_W;

  // ---------------------------------------------------------------------------
  // Accept

  wire                iq_mode;
  wire [         2:0] decimation_m1;
  wire                bank;
  wire [SAMPLE_W-1:0] last_sample;
  wire [        31:0] nco_step;
  wire [        15:0] gain;
  wire [         1:0] slot;
  wire                line_start;
  wire [        31:0] phase_now;
  wire [         2:0] decimation_now;
  wire [SAMPLE_W-1:0] out_index_now;
  wire                produces;
  wire                accept_ok;
  wire                accept;
  wire                iq_line_last;

  reg  [        31:0] phase_reg       [0:3];
  reg  [         2:0] decimation_reg  [0:3];
  reg  [SAMPLE_W-1:0] out_index_reg   [0:3];
  reg  [         4:0] outstanding_reg;
  reg  [         1:0] engine_wait_reg;

  // Fields of the beat's event
  assign iq_mode = iq_by_tag[s_sm_tag];
  assign decimation_m1 = decimation_by_tag[3*s_sm_tag+:3];
  assign bank = bank_by_tag[s_sm_tag];
  assign last_sample = count_by_tag[SAMPLE_W*s_sm_tag+:SAMPLE_W];
  assign nco_step = nco_by_tag[32*s_sm_tag+:32];
  assign gain = gain_by_tag[16*s_sm_tag+:16];

  // Per-beam state restarts at the first sample of a line
  assign slot = s_sm_beam[BEAM_W-1-:2];
  assign line_start = (s_sm_sample == {SAMPLE_W{1'b0}});
  assign phase_now = line_start ? 32'd0 : phase_reg[slot];
  assign decimation_now = line_start ? 3'd0 : decimation_reg[slot];
  assign out_index_now = line_start ? {SAMPLE_W{1'b0}} : out_index_reg[slot];
  assign produces = !iq_mode || (decimation_now == 3'd0);
  assign iq_line_last = ({1'b0, s_sm_sample} + {12'd0, decimation_m1}) >= {1'b0, last_sample};

  assign accept_ok      = !produces ||
      ((outstanding_reg < FIFO_DEPTH[4:0]) && (engine_wait_reg == 2'd0));
  assign s_sm_ready = accept_ok;
  assign accept = s_sm_valid && accept_ok;

  integer beam_slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (beam_slot = 0; beam_slot < 4; beam_slot = beam_slot + 1) begin
        phase_reg[beam_slot]      <= 32'd0;
        decimation_reg[beam_slot] <= 3'd0;
        out_index_reg[beam_slot]  <= {SAMPLE_W{1'b0}};
      end
    end else if (accept) begin
      phase_reg[slot]      <= phase_now + nco_step;
      decimation_reg[slot] <= (decimation_now == decimation_m1) ? 3'd0 : decimation_now + 3'd1;
      if (produces) begin
        out_index_reg[slot] <= out_index_now + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mix: table read, products, rounding

  reg                 mix_valid_reg    [1:3];
  reg                 mix_dead_reg     [1:3];
  reg                 mix_produces_reg [1:3];
  reg                 mix_iq_reg       [1:3];
  reg                 mix_start_reg    [1:3];
  reg                 mix_bank_reg     [1:3];
  reg  [         1:0] mix_slot_reg     [1:3];
  reg  [   TAG_W-1:0] mix_tag_reg      [1:3];
  reg  [  BEAM_W-1:0] mix_beam_reg     [1:3];
  reg  [SAMPLE_W-1:0] mix_sample_reg   [1:3];
  reg                 mix_line_last_reg[1:3];
  reg  [        15:0] mix_gain_reg     [1:3];
  reg  [   SUM_W-1:0] mix_data_reg     [1:2];

  reg  [   MIX_W-1:0] mix_i_reg;
  reg  [   MIX_W-1:0] mix_q_reg;
  reg  [   SUM_W-1:0] base_i_reg;
  reg  [   SUM_W-1:0] base_q_reg;

  wire [        15:0] nco_cos;
  wire [        15:0] nco_sin;
  // The mixed sample fits 28 bits, and the low 15 bits fall away in the shift
  // verilator lint_off UNUSEDSIGNAL
  wire [   MIX_W-1:0] rounded_i;
  wire [   MIX_W-1:0] rounded_q;
  // verilator lint_on UNUSEDSIGNAL
  wire [         3:1] mix_killed;

  dwd_sine_table u_sine_table (
      .clk     (clk),
      .in_index(phase_now[31:22]),
      .out_cos (nco_cos),
      .out_sin (nco_sin)
  );

  genvar stage;
  generate
    for (stage = 1; stage <= 3; stage = stage + 1) begin : g_mix_kill
      assign mix_killed[stage] = drop_valid && (drop_tag == mix_tag_reg[stage]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      mix_valid_reg[1] <= 1'b0;
      mix_valid_reg[2] <= 1'b0;
      mix_valid_reg[3] <= 1'b0;
    end else begin
      mix_valid_reg[1] <= accept;
      mix_valid_reg[2] <= mix_valid_reg[1];
      mix_valid_reg[3] <= mix_valid_reg[2];
    end
  end

  always @(posedge clk) begin
    mix_dead_reg[1]      <= drop_valid && (drop_tag == s_sm_tag);
    mix_produces_reg[1]  <= produces;
    mix_iq_reg[1]        <= iq_mode;
    mix_start_reg[1]     <= line_start;
    mix_bank_reg[1]      <= bank;
    mix_slot_reg[1]      <= slot;
    mix_tag_reg[1]       <= s_sm_tag;
    mix_beam_reg[1]      <= s_sm_beam;
    mix_sample_reg[1]    <= iq_mode ? out_index_now : s_sm_sample;
    mix_line_last_reg[1] <= iq_mode ? iq_line_last : s_sm_line_last;
    mix_gain_reg[1]      <= gain;
    mix_data_reg[1]      <= s_sm_data;

    mix_dead_reg[2]      <= mix_dead_reg[1] || mix_killed[1];
    mix_dead_reg[3]      <= mix_dead_reg[2] || mix_killed[2];
    mix_produces_reg[2]  <= mix_produces_reg[1];
    mix_produces_reg[3]  <= mix_produces_reg[2];
    mix_iq_reg[2]        <= mix_iq_reg[1];
    mix_iq_reg[3]        <= mix_iq_reg[2];
    mix_start_reg[2]     <= mix_start_reg[1];
    mix_start_reg[3]     <= mix_start_reg[2];
    mix_bank_reg[2]      <= mix_bank_reg[1];
    mix_bank_reg[3]      <= mix_bank_reg[2];
    mix_slot_reg[2]      <= mix_slot_reg[1];
    mix_slot_reg[3]      <= mix_slot_reg[2];
    mix_tag_reg[2]       <= mix_tag_reg[1];
    mix_tag_reg[3]       <= mix_tag_reg[2];
    mix_beam_reg[2]      <= mix_beam_reg[1];
    mix_beam_reg[3]      <= mix_beam_reg[2];
    mix_sample_reg[2]    <= mix_sample_reg[1];
    mix_sample_reg[3]    <= mix_sample_reg[2];
    mix_line_last_reg[2] <= mix_line_last_reg[1];
    mix_line_last_reg[3] <= mix_line_last_reg[2];
    mix_gain_reg[2]      <= mix_gain_reg[1];
    mix_gain_reg[3]      <= mix_gain_reg[2];
    mix_data_reg[2]      <= mix_data_reg[1];

    // Products in stage 2, rounding in stage 3
    mix_i_reg            <= $signed(mix_data_reg[1]) * $signed(nco_cos);
    mix_q_reg            <= $signed(mix_data_reg[1]) * $signed(nco_sin);
    base_i_reg           <= mix_iq_reg[2] ? rounded_i[15+:SUM_W] : mix_data_reg[2];
    base_q_reg           <= rounded_q[15+:SUM_W];
  end

  assign rounded_i = mix_i_reg + {{(MIX_W - 15) {1'b0}}, 15'h4000};
  assign rounded_q = {{(MIX_W - 15) {1'b0}}, 15'h4000} - mix_q_reg;

  // ---------------------------------------------------------------------------
  // History and FIR jobs

  reg  [  HISTORY_W-1:0] history_i_reg     [0:3];
  reg  [  HISTORY_W-1:0] history_q_reg     [0:3];

  reg  [ TAPS*SUM_W-1:0] job_i_reg;
  reg  [ TAPS*SUM_W-1:0] job_q_reg;
  reg  [TAPS*COEF_W-1:0] job_coef_reg;
  reg                    job_dead_reg;
  reg                    job_iq_reg;
  reg  [      TAG_W-1:0] job_tag_reg;
  reg  [     BEAM_W-1:0] job_beam_reg;
  reg  [   SAMPLE_W-1:0] job_sample_reg;
  reg                    job_line_last_reg;
  reg  [           15:0] job_gain_reg;
  reg                    issue_reg;
  reg  [            1:0] issue_index_reg;

  wire [  HISTORY_W-1:0] before_i;
  wire [  HISTORY_W-1:0] before_q;
  wire                   job_load;
  wire                   job_killed;
  wire                   issue_last;
  wire [    SLICE_W-1:0] issue_slice;

  assign before_i   = mix_start_reg[3] ? {HISTORY_W{1'b0}} : history_i_reg[mix_slot_reg[3]];
  assign before_q   = mix_start_reg[3] ? {HISTORY_W{1'b0}} : history_q_reg[mix_slot_reg[3]];
  assign job_load   = mix_valid_reg[3] && mix_produces_reg[3];
  assign job_killed = drop_valid && (drop_tag == job_tag_reg);
  assign issue_last = !job_iq_reg || (issue_index_reg == SLICES[1:0] - 2'd1);

  always @(posedge clk) begin
    if (mix_valid_reg[3] && mix_iq_reg[3]) begin
      history_i_reg[mix_slot_reg[3]] <= {before_i[HISTORY_W-SUM_W-1:0], base_i_reg};
      history_q_reg[mix_slot_reg[3]] <= {before_q[HISTORY_W-SUM_W-1:0], base_q_reg};
    end
  end

  always @(posedge clk) begin
    if (job_load) begin
      job_i_reg         <= {before_i, base_i_reg};
      job_q_reg         <= {before_q, base_q_reg};
      job_coef_reg      <= iq_coef[TAPS*COEF_W*mix_bank_reg[3]+:TAPS*COEF_W];
      job_dead_reg      <= mix_dead_reg[3] || mix_killed[3];
      job_iq_reg        <= mix_iq_reg[3];
      job_tag_reg       <= mix_tag_reg[3];
      job_beam_reg      <= mix_beam_reg[3];
      job_sample_reg    <= mix_sample_reg[3];
      job_line_last_reg <= mix_line_last_reg[3];
      job_gain_reg      <= mix_gain_reg[3];
    end else if (job_killed) begin
      job_dead_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg       <= 1'b0;
      issue_index_reg <= 2'd0;
    end else if (job_load) begin
      issue_reg       <= 1'b1;
      issue_index_reg <= 2'd0;
    end else if (issue_reg) begin
      issue_reg       <= !issue_last;
      issue_index_reg <= issue_index_reg + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // FIR engine: products, carry-save sum, accumulate

  reg     [MACS*TAP_PRODUCT_W-1:0] product_i_reg;
  reg     [MACS*TAP_PRODUCT_W-1:0] product_q_reg;
  reg     [             FIR_W-1:0] tree_sum_i_reg;
  reg     [             FIR_W-1:0] tree_carry_i_reg;
  reg     [             FIR_W-1:0] tree_sum_q_reg;
  reg     [             FIR_W-1:0] tree_carry_q_reg;
  reg     [             FIR_W-1:0] acc_i_reg;
  reg     [             FIR_W-1:0] acc_q_reg;

  // Engine meta per stage: products, tree, accumulator, trim, scale
  reg                              eng_valid_reg    [       1:5];
  reg                              eng_first_reg    [       1:2];
  reg                              eng_last_reg     [       1:2];
  reg                              eng_dead_reg     [       1:5];
  reg                              eng_iq_reg       [       1:5];
  reg     [             TAG_W-1:0] eng_tag_reg      [       1:5];
  reg     [            BEAM_W-1:0] eng_beam_reg     [       1:5];
  reg     [          SAMPLE_W-1:0] eng_sample_reg   [       1:5];
  reg                              eng_line_last_reg[       1:5];
  reg     [                  15:0] eng_gain_reg     [       1:4];
  reg     [             SUM_W-1:0] eng_rf_reg       [       1:3];

  reg     [            TRIM_W-1:0] trim_i_reg;
  reg     [            TRIM_W-1:0] trim_q_reg;
  reg     [          SCALED_W-1:0] scaled_i_reg;
  reg     [          SCALED_W-1:0] scaled_q_reg;

  wire    [             FIR_W-1:0] vector_i         [0:2*MACS-1];
  wire    [             FIR_W-1:0] vector_q         [0:2*MACS-1];
  wire    [             FIR_W-1:0] acc_base_i;
  wire    [             FIR_W-1:0] acc_base_q;
  // The low 15 bits of the rounded FIR sums fall away in the shift
  // verilator lint_off UNUSEDSIGNAL
  wire    [             FIR_W-1:0] fir_round_i;
  wire    [             FIR_W-1:0] fir_round_q;
  // verilator lint_on UNUSEDSIGNAL
  wire    [                   5:1] eng_killed;

  integer                          mac;

  // The products load every cycle, also while the engine is idle and the index
  // has run one past the last slice, so the slice is taken from the low bits.
  assign issue_slice = issue_index_reg[SLICE_W-1:0];

  always @(posedge clk) begin
    for (mac = 0; mac < MACS; mac = mac + 1) begin
      product_i_reg[TAP_PRODUCT_W*mac+:TAP_PRODUCT_W] <= $signed(
          job_coef_reg[COEF_W*(MACS*issue_slice+mac)+:COEF_W]
      ) * $signed(
          job_i_reg[SUM_W*(MACS*issue_slice+mac)+:SUM_W]
      );
      product_q_reg[TAP_PRODUCT_W*mac+:TAP_PRODUCT_W] <= $signed(
          job_coef_reg[COEF_W*(MACS*issue_slice+mac)+:COEF_W]
      ) * $signed(
          job_q_reg[SUM_W*(MACS*issue_slice+mac)+:SUM_W]
      );
    end
  end

  // Carry-save tree of one slice, vectors of level l from 2*MACS - (2*MACS >> l)
  genvar lane;
  genvar level;
  genvar group;
  generate
    for (lane = 0; lane < MACS; lane = lane + 1) begin : g_extend
      assign vector_i[lane] = {
        {(FIR_W - TAP_PRODUCT_W) {product_i_reg[TAP_PRODUCT_W*lane+TAP_PRODUCT_W-1]}},
        product_i_reg[TAP_PRODUCT_W*lane+:TAP_PRODUCT_W]
      };
      assign vector_q[lane] = {
        {(FIR_W - TAP_PRODUCT_W) {product_q_reg[TAP_PRODUCT_W*lane+TAP_PRODUCT_W-1]}},
        product_q_reg[TAP_PRODUCT_W*lane+:TAP_PRODUCT_W]
      };
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (group = 0; group < (MACS >> level) / 4; group = group + 1) begin : g_group
        dwd_compressor_4to2 #(
            .WIDTH(FIR_W)
        ) u_tree_i (
            .in_a     (vector_i[2*MACS-(2*MACS>>level)+4*group]),
            .in_b     (vector_i[2*MACS-(2*MACS>>level)+4*group+1]),
            .in_c     (vector_i[2*MACS-(2*MACS>>level)+4*group+2]),
            .in_d     (vector_i[2*MACS-(2*MACS>>level)+4*group+3]),
            .out_sum  (vector_i[2*MACS-(MACS>>level)+2*group]),
            .out_carry(vector_i[2*MACS-(MACS>>level)+2*group+1])
        );

        dwd_compressor_4to2 #(
            .WIDTH(FIR_W)
        ) u_tree_q (
            .in_a     (vector_q[2*MACS-(2*MACS>>level)+4*group]),
            .in_b     (vector_q[2*MACS-(2*MACS>>level)+4*group+1]),
            .in_c     (vector_q[2*MACS-(2*MACS>>level)+4*group+2]),
            .in_d     (vector_q[2*MACS-(2*MACS>>level)+4*group+3]),
            .out_sum  (vector_q[2*MACS-(MACS>>level)+2*group]),
            .out_carry(vector_q[2*MACS-(MACS>>level)+2*group+1])
        );
      end
    end

    for (stage = 1; stage <= 5; stage = stage + 1) begin : g_eng_kill
      assign eng_killed[stage] = drop_valid && (drop_tag == eng_tag_reg[stage]);
    end
  endgenerate

  assign acc_base_i = eng_first_reg[2] ? {FIR_W{1'b0}} : acc_i_reg;
  assign acc_base_q = eng_first_reg[2] ? {FIR_W{1'b0}} : acc_q_reg;

  always @(posedge clk) begin
    tree_sum_i_reg   <= vector_i[2*MACS-(2*MACS>>LEVELS)];
    tree_carry_i_reg <= vector_i[2*MACS-(2*MACS>>LEVELS)+1];
    tree_sum_q_reg   <= vector_q[2*MACS-(2*MACS>>LEVELS)];
    tree_carry_q_reg <= vector_q[2*MACS-(2*MACS>>LEVELS)+1];
    if (eng_valid_reg[2]) begin
      acc_i_reg <= acc_base_i + tree_sum_i_reg + tree_carry_i_reg;
      acc_q_reg <= acc_base_q + tree_sum_q_reg + tree_carry_q_reg;
    end
  end

  // Engine meta, the accumulator stage passes only the last slice on
  always @(posedge clk) begin
    if (!rst_n) begin
      eng_valid_reg[1] <= 1'b0;
      eng_valid_reg[2] <= 1'b0;
      eng_valid_reg[3] <= 1'b0;
      eng_valid_reg[4] <= 1'b0;
      eng_valid_reg[5] <= 1'b0;
    end else begin
      eng_valid_reg[1] <= issue_reg;
      eng_valid_reg[2] <= eng_valid_reg[1];
      eng_valid_reg[3] <= eng_valid_reg[2] && eng_last_reg[2];
      eng_valid_reg[4] <= eng_valid_reg[3];
      eng_valid_reg[5] <= eng_valid_reg[4];
    end
  end

  always @(posedge clk) begin
    eng_first_reg[1]     <= (issue_index_reg == 2'd0);
    eng_last_reg[1]      <= issue_last;
    eng_dead_reg[1]      <= job_dead_reg || job_killed;
    eng_iq_reg[1]        <= job_iq_reg;
    eng_tag_reg[1]       <= job_tag_reg;
    eng_beam_reg[1]      <= job_beam_reg;
    eng_sample_reg[1]    <= job_sample_reg;
    eng_line_last_reg[1] <= job_line_last_reg;
    eng_gain_reg[1]      <= job_gain_reg;
    eng_rf_reg[1]        <= job_i_reg[SUM_W-1:0];

    eng_first_reg[2]     <= eng_first_reg[1];
    eng_last_reg[2]      <= eng_last_reg[1];
    eng_rf_reg[2]        <= eng_rf_reg[1];
    eng_rf_reg[3]        <= eng_rf_reg[2];
    eng_gain_reg[2]      <= eng_gain_reg[1];
    eng_gain_reg[3]      <= eng_gain_reg[2];
    eng_gain_reg[4]      <= eng_gain_reg[3];
  end

  generate
    for (stage = 2; stage <= 5; stage = stage + 1) begin : g_eng_meta
      always @(posedge clk) begin
        eng_dead_reg[stage]      <= eng_dead_reg[stage-1] || eng_killed[stage-1];
        eng_iq_reg[stage]        <= eng_iq_reg[stage-1];
        eng_tag_reg[stage]       <= eng_tag_reg[stage-1];
        eng_beam_reg[stage]      <= eng_beam_reg[stage-1];
        eng_sample_reg[stage]    <= eng_sample_reg[stage-1];
        eng_line_last_reg[stage] <= eng_line_last_reg[stage-1];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Trim, gain, saturation

  assign fir_round_i = acc_i_reg + {{(FIR_W - 15) {1'b0}}, 15'h4000};
  assign fir_round_q = acc_q_reg + {{(FIR_W - 15) {1'b0}}, 15'h4000};

  always @(posedge clk) begin
    trim_i_reg   <= eng_iq_reg[3] ? fir_round_i[FIR_W-1:15] :
        {{(TRIM_W - SUM_W) {eng_rf_reg[3][SUM_W-1]}}, eng_rf_reg[3]};
    trim_q_reg <= eng_iq_reg[3] ? fir_round_q[FIR_W-1:15] : {TRIM_W{1'b0}};
    scaled_i_reg <= $signed(trim_i_reg) * $signed({1'b0, eng_gain_reg[4]});
    scaled_q_reg <= $signed(trim_q_reg) * $signed({1'b0, eng_gain_reg[4]});
  end

  // The bits below the rounding point fall away
  // verilator lint_off UNUSEDSIGNAL
  wire [SCALED_W-1:0] shift_i;
  wire [SCALED_W-1:0] shift_q;
  // verilator lint_on UNUSEDSIGNAL
  wire [   OUT_W-1:0] out_i;
  wire [   OUT_W-1:0] out_q;

  assign shift_i = scaled_i_reg + {{(SCALED_W - 8) {1'b0}}, 8'h80};
  assign shift_q = scaled_q_reg + {{(SCALED_W - 8) {1'b0}}, 8'h80};

  dwd_iq_saturate #(
      .IN_W (SHIFTED_W),
      .OUT_W(OUT_W)
  ) u_saturate_i (
      .in_value (shift_i[SCALED_W-1:8]),
      .out_value(out_i)
  );

  dwd_iq_saturate #(
      .IN_W (SHIFTED_W),
      .OUT_W(OUT_W)
  ) u_saturate_q (
      .in_value (shift_q[SCALED_W-1:8]),
      .out_value(out_q)
  );

  // ---------------------------------------------------------------------------
  // Output FIFO, with a live bit per entry so a drop can retire its results

  reg  [    FIFO_W-1:0] fifo_mem      [0:FIFO_DEPTH-1];
  reg  [FIFO_DEPTH-1:0] fifo_live_reg;
  reg  [           3:0] write_ptr_reg;
  reg  [           3:0] read_ptr_reg;
  reg  [           4:0] level_reg;

  wire                  push;
  wire                  push_live;
  wire                  head_live;
  wire                  pop;
  wire [    FIFO_W-1:0] head;

  assign push      = eng_valid_reg[5];
  assign push_live = !eng_dead_reg[5] && !eng_killed[5];
  assign head      = fifo_mem[read_ptr_reg];
  assign head_live = fifo_live_reg[read_ptr_reg];
  assign pop       = (level_reg != 5'd0) && (!head_live || m_ot_ready);

  always @(posedge clk) begin
    if (push) begin
      fifo_mem[write_ptr_reg] <= {
        out_q,
        out_i,
        eng_sample_reg[5],
        eng_beam_reg[5],
        eng_tag_reg[5],
        eng_line_last_reg[5],
        eng_iq_reg[5]
      };
    end
  end

  integer entry;
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_live_reg   <= {FIFO_DEPTH{1'b0}};
      write_ptr_reg   <= 4'd0;
      read_ptr_reg    <= 4'd0;
      level_reg       <= 5'd0;
      outstanding_reg <= 5'd0;
      engine_wait_reg <= 2'd0;
    end else begin
      for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin
        if (drop_valid && (fifo_mem[entry][F_TAG+:TAG_W] == drop_tag)) begin
          fifo_live_reg[entry] <= 1'b0;
        end
      end
      if (push) begin
        fifo_live_reg[write_ptr_reg] <= push_live;
        write_ptr_reg <= write_ptr_reg + 4'd1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 4'd1;
      end
      level_reg <= level_reg + {4'd0, push} - {4'd0, pop};

      // Results in flight or waiting, each holds a FIFO entry
      outstanding_reg <= outstanding_reg + {4'd0, accept && produces} - {4'd0, pop};

      if (accept && produces) begin
        engine_wait_reg <= iq_mode ? SLICES[1:0] - 2'd1 : 2'd0;
      end else if (engine_wait_reg != 2'd0) begin
        engine_wait_reg <= engine_wait_reg - 2'd1;
      end
    end
  end

  assign m_ot_valid = (level_reg != 5'd0) && head_live;
  assign m_ot_tag = head[F_TAG+:TAG_W];
  assign m_ot_beam = head[F_BEAM+:BEAM_W];
  assign m_ot_sample = head[F_SAMPLE+:SAMPLE_W];
  assign m_ot_line_last = head[F_LINE_LAST];
  assign m_ot_data = {
    {(32 - OUT_W) {head[F_IQ] && head[F_Q+OUT_W-1]}},
    head[F_IQ] ? head[F_Q+:OUT_W] : {OUT_W{1'b0}},
    {(32 - OUT_W) {head[F_I+OUT_W-1]}},
    head[F_I+:OUT_W]
  };

endmodule
