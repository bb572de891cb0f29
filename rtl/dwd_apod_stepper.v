// Plan slots and per-output stepping of the apodization weights. The planner
// fills the slots in turn, one per block, each slot's header is offered on
// ab_* in the same order, and the stepper copies the oldest ready slot into its
// working registers when the block starts. Each output then adds the weight
// increment per pair and the aperture bound increments per beam, compares the
// output index with the pair's two acceptance limits, and steps the transmit
// weight per beam.

`include "dwd_defs.vh"

module dwd_apod_stepper #(
    parameter integer LANES  = 16,
    parameter integer UNITS  = 8,
    parameter integer WAYS   = 4,
    parameter integer SLOTS  = 4,
    parameter integer SLOT_W = 2
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Slot filling
    output wire                                   fill_ready,
    output wire [                     SLOT_W-1:0] fill_slot,
    input  wire                                   fill_open,
    input  wire [                           33:0] fill_context,
    input  wire [                           15:0] fill_slope,
    input  wire                                   fill_accept_enable,
    input  wire                                   fill_close,
    input  wire [                     SLOT_W-1:0] fill_close_slot,
    input  wire [                       WAYS-1:0] pair_valid,
    input  wire [                WAYS*SLOT_W-1:0] pair_slot,
    input  wire [                     WAYS*8-1:0] pair_index,
    input  wire [                    WAYS*16-1:0] pair_weight0,
    input  wire [                    WAYS*17-1:0] pair_step0,
    input  wire [                    WAYS*17-1:0] pair_step1,
    input  wire [                     WAYS*7-1:0] pair_accept_limit1,
    input  wire [                     WAYS*7-1:0] pair_accept_limit2,
    input  wire [                       WAYS-1:0] pair_accept_falling1,
    input  wire [                       WAYS-1:0] pair_accept_falling2,
    input  wire [                    WAYS*26-1:0] pair_aperture,
    input  wire [                       WAYS-1:0] pair_active,
    input  wire [                       WAYS-1:0] beam_valid,
    input  wire [                WAYS*SLOT_W-1:0] beam_slot,
    input  wire [WAYS*((UNITS == 8) ? 3 : 2)-1:0] beam_unit,
    input  wire [                       WAYS-1:0] beam_present,
    input  wire [                    WAYS*27-1:0] beam_low,
    input  wire [                    WAYS*27-1:0] beam_high,
    input  wire [                  WAYS*4*36-1:0] beam_sums,
    input  wire [                    WAYS*16-1:0] beam_drift,
    input  wire [                    WAYS*48-1:0] beam_tx_weight,
    // Drop
    input  wire                                   drop_valid,
    input  wire [                            1:0] drop_tag,
    // Block headers
    output wire                                   ab_valid,
    input  wire                                   ab_ready,
    output wire [                           33:0] ab_context,
    output wire [                LANES*UNITS-1:0] ab_active,
    // Weights per output
    output wire                                   ac_valid,
    input  wire                                   ac_ready,
    output wire [  LANES*UNITS*`DWD_WEIGHT_W-1:0] ac_weight,
    output wire [                LANES*UNITS-1:0] ac_zero,
    output wire                                   ac_last,
    output wire [                            1:0] ac_tag,
    output wire [        UNITS*`DWD_WEIGHT_W-1:0] ac_tx_weight,
    // Tags with a slot, a running block or an offered beat
    output reg  [                            3:0] tag_busy
);

  `include "dwd_build.vh"

  localparam integer CONTEXT_W = 34;
  localparam integer INDEX_W = 8;
  localparam integer PAIR_W = LANE_W + UNIT_W;
  localparam integer COUNT_LSB = 16;
  localparam signed [35:0] BOUND_MAX = (1 << 26) - 1;
  localparam signed [35:0] BOUND_MIN = -(1 << 26);

  // Slot bookkeeping. Slots are opened, offered and loaded in ring order. A
  // drop can empty slots between the pointers, and the header and load
  // pointers step over such a slot in the cycle after. Each pointer counts the
  // slots opened ahead of it, which tells an empty ring from a full one, and a
  // slot is opened again only once both pointers have passed it.
  reg [SLOTS-1:0] used_reg;
  reg [SLOTS-1:0] ready_reg;
  reg [SLOTS-1:0] sent_reg;
  reg [SLOTS-1:0] loaded_reg;
  reg [SLOT_W-1:0] fill_pointer_reg;
  reg [SLOT_W-1:0] header_pointer_reg;
  reg [SLOT_W-1:0] load_pointer_reg;
  reg [SLOT_W:0] header_pending_reg;
  reg [SLOT_W:0] load_pending_reg;
  reg [CONTEXT_W-1:0] context_reg[0:SLOTS-1];
  reg [15:0] slope_reg[0:SLOTS-1];
  reg accept_enable_reg[0:SLOTS-1];
  reg [PAIRS-1:0] active_reg[0:SLOTS-1];

  wire [SLOT_W-1:0] free_slot = fill_pointer_reg;
  wire header_full = header_pending_reg == SLOTS[SLOT_W:0];
  wire load_full = load_pending_reg == SLOTS[SLOT_W:0];
  assign fill_ready = !used_reg[free_slot] && !header_full && !load_full;
  assign fill_slot  = free_slot;

  wire [SLOT_W-1:0] header_slot = header_pointer_reg;
  wire [SLOT_W-1:0] play_slot = load_pointer_reg;
  wire header_offer = used_reg[header_slot] && ready_reg[header_slot] && !sent_reg[header_slot];
  wire play_offer = used_reg[play_slot] && ready_reg[play_slot] && !loaded_reg[play_slot];
  wire header_skip = !used_reg[header_slot] && (header_pending_reg != {(SLOT_W + 1) {1'b0}});
  wire play_skip = !used_reg[play_slot] && (load_pending_reg != {(SLOT_W + 1) {1'b0}});

  wire [SLOTS-1:0] dropped;
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_drop
      assign dropped[slot] = drop_valid && used_reg[slot] && (context_reg[slot][1:0] == drop_tag);
    end
  endgenerate

  assign ab_valid   = header_offer && !dropped[header_slot];
  assign ab_context = context_reg[header_slot];
  assign ab_active  = active_reg[header_slot];

  // Working block
  reg running_reg;
  reg [6:0] position_reg;
  reg [6:0] count_reg;
  reg [1:0] tag_reg;
  reg accept_enable_run_reg;

  reg out_valid_reg;
  reg out_last_reg;
  reg [1:0] out_tag_reg;

  wire drop_running = drop_valid && running_reg && (tag_reg == drop_tag);
  wire drop_out = drop_valid && out_valid_reg && (out_tag_reg == drop_tag);
  wire advance = running_reg && !drop_running && (!out_valid_reg || ac_ready || drop_out);
  wire finishing = advance && (position_reg == count_reg - 7'd1);
  wire load = play_offer && !dropped[play_slot] && (!running_reg || finishing || drop_running);
  wire [6:0] load_count = context_reg[play_slot][COUNT_LSB+:7];
  wire header_advance = (ab_valid && ab_ready) || header_skip;
  wire play_advance = load || play_skip;
  integer slot_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {SLOTS{1'b0}};
      ready_reg <= {SLOTS{1'b0}};
      sent_reg <= {SLOTS{1'b0}};
      loaded_reg <= {SLOTS{1'b0}};
      fill_pointer_reg <= {SLOT_W{1'b0}};
      header_pointer_reg <= {SLOT_W{1'b0}};
      load_pointer_reg <= {SLOT_W{1'b0}};
      header_pending_reg <= {(SLOT_W + 1) {1'b0}};
      load_pending_reg <= {(SLOT_W + 1) {1'b0}};
    end else begin
      header_pending_reg <= header_pending_reg + {{SLOT_W{1'b0}}, fill_open}
          - {{SLOT_W{1'b0}}, header_advance};
      load_pending_reg <= load_pending_reg + {{SLOT_W{1'b0}}, fill_open}
          - {{SLOT_W{1'b0}}, play_advance};
      if (fill_open) begin
        used_reg[free_slot] <= 1'b1;
        ready_reg[free_slot] <= 1'b0;
        sent_reg[free_slot] <= 1'b0;
        loaded_reg[free_slot] <= 1'b0;
        fill_pointer_reg <= free_slot + 1'b1;
      end
      if (fill_close && used_reg[fill_close_slot]) begin
        ready_reg[fill_close_slot] <= 1'b1;
      end
      if (header_advance) begin
        sent_reg[header_slot] <= used_reg[header_slot];
        header_pointer_reg <= header_slot + 1'b1;
      end
      if (play_advance) begin
        loaded_reg[play_slot] <= used_reg[play_slot];
        load_pointer_reg <= play_slot + 1'b1;
      end
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        if (used_reg[slot_index] && ready_reg[slot_index] && sent_reg[slot_index]
            && loaded_reg[slot_index]) begin
          used_reg[slot_index]  <= 1'b0;
          ready_reg[slot_index] <= 1'b0;
        end
        if (dropped[slot_index]) begin
          used_reg[slot_index]  <= 1'b0;
          ready_reg[slot_index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fill_open) begin
      context_reg[free_slot] <= fill_context;
      slope_reg[free_slot] <= fill_slope;
      accept_enable_reg[free_slot] <= fill_accept_enable;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      position_reg <= 7'd0;
      count_reg <= 7'd0;
      tag_reg <= 2'd0;
      out_valid_reg <= 1'b0;
      out_last_reg <= 1'b0;
      out_tag_reg <= 2'd0;
      accept_enable_run_reg <= 1'b0;
    end else begin
      if (advance) begin
        position_reg  <= position_reg + 7'd1;
        out_valid_reg <= 1'b1;
        out_last_reg  <= finishing;
        out_tag_reg   <= tag_reg;
        if (finishing) begin
          running_reg <= 1'b0;
        end
      end else if (drop_out || (out_valid_reg && ac_ready)) begin
        out_valid_reg <= 1'b0;
      end
      if (drop_running) begin
        running_reg <= 1'b0;
      end
      if (load) begin
        running_reg <= 1'b1;
        position_reg <= 7'd0;
        count_reg <= load_count;
        tag_reg <= context_reg[play_slot][1:0];
        accept_enable_run_reg <= accept_enable_reg[play_slot];
      end
    end
  end

  assign ac_valid = out_valid_reg && !drop_out;
  assign ac_last  = out_last_reg;
  assign ac_tag   = out_tag_reg;

  always @* begin
    tag_busy = 4'd0;
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      if (used_reg[slot_index]) begin
        tag_busy[context_reg[slot_index][1:0]] = 1'b1;
      end
    end
    if (running_reg) begin
      tag_busy[tag_reg] = 1'b1;
    end
    if (out_valid_reg) begin
      tag_busy[out_tag_reg] = 1'b1;
    end
  end

  // Mask bits per pair
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_mask
      integer way;
      always @(posedge clk) begin
        for (way = 0; way < WAYS; way = way + 1) begin
          if (pair_valid[way] && used_reg[slot] && (pair_slot[way*SLOT_W+:SLOT_W] == slot)) begin
            active_reg[slot][pair_index[way*INDEX_W+:PAIR_W]] <= pair_active[way];
          end
        end
      end
    end
  endgenerate

  function signed [16:0] weight_step;
    input [15:0] next;
    input [15:0] current;
    begin
      weight_step = $signed({1'b0, next}) - $signed({1'b0, current});
    end
  endfunction

  // Beam terms per unit
  reg [UNITS*`DWD_WEIGHT_W-1:0] out_tx_weight_reg;
  reg signed [26:0] low_run_reg[0:UNITS-1];
  reg signed [26:0] high_run_reg[0:UNITS-1];
  reg present_run_reg[0:UNITS-1];

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      reg present_slot_reg[0:SLOTS-1];
      reg signed [26:0] low_slot_reg[0:SLOTS-1];
      reg signed [26:0] high_slot_reg[0:SLOTS-1];
      reg [4*36-1:0] sums_slot_reg[0:SLOTS-1];
      reg signed [15:0] drift_slot_reg[0:SLOTS-1];
      reg [15:0] tx_weight0_slot_reg[0:SLOTS-1];
      reg signed [16:0] tx_step0_slot_reg[0:SLOTS-1];
      reg signed [16:0] tx_step1_slot_reg[0:SLOTS-1];
      reg [20:0] tx_sum_reg;
      reg signed [16:0] tx_step0_reg;
      reg signed [16:0] tx_step1_reg;
      reg signed [17:0] drift_low_slot_reg[0:SLOTS-1];
      reg signed [17:0] drift_high_slot_reg[0:SLOTS-1];
      reg [4*19-1:0] ahead_slot_reg[0:SLOTS-1];
      reg [17:0] sum_high_reg[0:3];
      reg [17:0] sum_low_reg[0:3];
      reg [17:0] ahead_reg[0:3];
      reg [3:0] carry_reg;
      reg signed [15:0] drift_reg;
      reg signed [17:0] drift_low_reg;
      reg signed [17:0] drift_high_reg;
      integer way;
      integer term;

      always @(posedge clk) begin
        for (way = 0; way < WAYS; way = way + 1) begin
          if (beam_valid[way] && beam_unit[way*UNIT_W+:UNIT_W] == unit) begin
            present_slot_reg[beam_slot[way*SLOT_W+:SLOT_W]] <= beam_present[way];
            low_slot_reg[beam_slot[way*SLOT_W+:SLOT_W]] <= beam_low[way*27+:27];
            high_slot_reg[beam_slot[way*SLOT_W+:SLOT_W]] <= beam_high[way*27+:27];
            sums_slot_reg[beam_slot[way*SLOT_W+:SLOT_W]] <= beam_sums[way*144+:144];
            drift_slot_reg[beam_slot[way*SLOT_W+:SLOT_W]] <= beam_drift[way*16+:16];
            tx_weight0_slot_reg[beam_slot[way*SLOT_W+:SLOT_W]] <= beam_tx_weight[way*48+:16];
            tx_step0_slot_reg[beam_slot[way*SLOT_W+:SLOT_W]] <= weight_step(
                beam_tx_weight[way*48+16+:16], beam_tx_weight[way*48+:16]
            );
            tx_step1_slot_reg[beam_slot[way*SLOT_W+:SLOT_W]] <= weight_step(
                beam_tx_weight[way*48+32+:16], beam_tx_weight[way*48+16+:16]
            );
          end
        end
      end

      // Transmit weight, stepped between its anchors as the pair weights are
      wire signed [16:0] tx_step = (position_reg < 7'd32) ? tx_step0_reg : tx_step1_reg;

      always @(posedge clk) begin
        if (load) begin
          tx_sum_reg   <= {tx_weight0_slot_reg[play_slot], 5'b10000};
          tx_step0_reg <= tx_step0_slot_reg[play_slot];
          tx_step1_reg <= tx_step1_slot_reg[play_slot];
        end else if (advance) begin
          tx_sum_reg <= tx_sum_reg + {{4{tx_step[16]}}, tx_step};
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          out_tx_weight_reg[unit*16+:16] <= present_run_reg[unit] ? tx_sum_reg[20:5] : 16'd0;
        end
      end

      // The bound sums are 36 bits and their step at most 18, so we keep them
      // in two halves with the lower half one output ahead and its carry in a
      // register. The upper half then moves by -1, 0 or +1 per output without
      // waiting for the lower add. A plain 36-bit accumulate is built as a
      // ripple adder and missed 480 MHz in the flat top. The slot terms are
      // worked out from the beam write in two more cycles, long before the
      // slot can be loaded, and the slope is folded into the drift so that
      // each sum adds a single step per output.
      reg terms_valid_1_reg;
      reg [SLOT_W-1:0] terms_slot_1_reg;
      reg signed [15:0] terms_drift_1_reg;
      reg [15:0] terms_slope_1_reg;
      reg [4*18-1:0] terms_low_1_reg;
      reg terms_valid_2_reg;
      reg [SLOT_W-1:0] terms_slot_2_reg;
      reg signed [17:0] terms_drift_low_2_reg;
      reg signed [17:0] terms_drift_high_2_reg;
      reg [18:0] terms_ahead0_2_reg;
      reg [18:0] terms_ahead2_2_reg;
      reg [17:0] terms_low1_2_reg;
      reg [17:0] terms_low3_2_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          terms_valid_1_reg <= 1'b0;
          terms_valid_2_reg <= 1'b0;
        end else begin
          terms_valid_1_reg <= 1'b0;
          for (way = 0; way < WAYS; way = way + 1) begin
            if (beam_valid[way] && beam_unit[way*UNIT_W+:UNIT_W] == unit) begin
              terms_valid_1_reg <= 1'b1;
            end
          end
          terms_valid_2_reg <= terms_valid_1_reg;
        end
      end

      always @(posedge clk) begin
        for (way = 0; way < WAYS; way = way + 1) begin
          if (beam_valid[way] && beam_unit[way*UNIT_W+:UNIT_W] == unit) begin
            terms_slot_1_reg  <= beam_slot[way*SLOT_W+:SLOT_W];
            terms_drift_1_reg <= beam_drift[way*16+:16];
            terms_slope_1_reg <= slope_reg[beam_slot[way*SLOT_W+:SLOT_W]];
            for (term = 0; term < 4; term = term + 1) begin
              terms_low_1_reg[term*18+:18] <= beam_sums[way*144+term*36+:18];
            end
          end
        end
        terms_slot_2_reg <= terms_slot_1_reg;
        terms_drift_low_2_reg <= {{2{terms_drift_1_reg[15]}}, terms_drift_1_reg}
            - {2'b00, terms_slope_1_reg};
        terms_drift_high_2_reg <= {{2{terms_drift_1_reg[15]}}, terms_drift_1_reg}
            + {2'b00, terms_slope_1_reg};
        terms_ahead0_2_reg <= {1'b0, terms_low_1_reg[0+:18]}
            + {1'b0, {2{terms_drift_1_reg[15]}}, terms_drift_1_reg};
        terms_ahead2_2_reg <= {1'b0, terms_low_1_reg[36+:18]}
            + {1'b0, {2{terms_drift_1_reg[15]}}, terms_drift_1_reg};
        terms_low1_2_reg <= terms_low_1_reg[18+:18];
        terms_low3_2_reg <= terms_low_1_reg[54+:18];
        if (terms_valid_2_reg) begin
          drift_low_slot_reg[terms_slot_2_reg] <= terms_drift_low_2_reg;
          drift_high_slot_reg[terms_slot_2_reg] <= terms_drift_high_2_reg;
          ahead_slot_reg[terms_slot_2_reg] <= {
            {1'b0, terms_low3_2_reg} + {1'b0, terms_drift_high_2_reg},
            terms_ahead2_2_reg,
            {1'b0, terms_low1_2_reg} + {1'b0, terms_drift_low_2_reg},
            terms_ahead0_2_reg
          };
        end
      end

      wire [17:0] drift_step = {{2{drift_reg[15]}}, drift_reg};
      wire [4*18-1:0] steps = {drift_high_reg, drift_step, drift_low_reg, drift_step};
      wire signed [35:0] sum[0:3];
      wire [18:0] ahead_next[0:3];
      wire [17:0] high_next[0:3];

      genvar part;
      for (part = 0; part < 4; part = part + 1) begin : g_sum
        wire step_negative = steps[part*18+17];
        assign sum[part] = {sum_high_reg[part], sum_low_reg[part]};
        assign ahead_next[part] = {1'b0, ahead_reg[part]} + {1'b0, steps[part*18+:18]};
        assign high_next[part] = (carry_reg[part] && !step_negative) ? sum_high_reg[part] + 18'd1
            : (!carry_reg[part] && step_negative) ? sum_high_reg[part] - 18'd1 : sum_high_reg[part];
      end

      wire signed [35:0] low_sum = (sum[0] < sum[1]) ? sum[0] : sum[1];
      wire signed [35:0] high_sum = (sum[2] > sum[3]) ? sum[2] : sum[3];
      wire signed [35:0] low_shifted = low_sum >>> 4;
      wire signed [35:0] high_shifted = high_sum >>> 4;

      always @(posedge clk) begin
        if (load) begin
          present_run_reg[unit] <= present_slot_reg[play_slot];
          low_run_reg[unit] <= low_slot_reg[play_slot];
          high_run_reg[unit] <= high_slot_reg[play_slot];
          for (term = 0; term < 4; term = term + 1) begin
            sum_high_reg[term] <= sums_slot_reg[play_slot][term*36+18+:18];
            sum_low_reg[term] <= sums_slot_reg[play_slot][term*36+:18];
            ahead_reg[term] <= ahead_slot_reg[play_slot][term*19+:18];
            carry_reg[term] <= ahead_slot_reg[play_slot][term*19+18];
          end
          drift_reg <= drift_slot_reg[play_slot];
          drift_low_reg <= drift_low_slot_reg[play_slot];
          drift_high_reg <= drift_high_slot_reg[play_slot];
        end else if (advance) begin
          low_run_reg[unit] <= (low_shifted > BOUND_MAX) ? BOUND_MAX[26:0] :
              (low_shifted < BOUND_MIN) ? BOUND_MIN[26:0] : low_shifted[26:0];
          high_run_reg[unit] <= (high_shifted > BOUND_MAX) ? BOUND_MAX[26:0] :
              (high_shifted < BOUND_MIN) ? BOUND_MIN[26:0] : high_shifted[26:0];
          for (term = 0; term < 4; term = term + 1) begin
            sum_high_reg[term] <= high_next[term];
            sum_low_reg[term] <= ahead_reg[term];
            ahead_reg[term] <= ahead_next[term][17:0];
            carry_reg[term] <= ahead_next[term][18];
          end
        end
      end
    end
  endgenerate

  // Aperture coordinate per lane
  reg signed [25:0] aperture_run_reg[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg signed [25:0] aperture_slot_reg[0:SLOTS-1];
      integer way;

      always @(posedge clk) begin
        for (way = 0; way < WAYS; way = way + 1) begin
          if (pair_valid[way] && (pair_index[way*INDEX_W+:INDEX_W] >> UNIT_W) == lane) begin
            aperture_slot_reg[pair_slot[way*SLOT_W+:SLOT_W]] <= pair_aperture[way*26+:26];
          end
        end
      end

      always @(posedge clk) begin
        if (load) begin
          aperture_run_reg[lane] <= aperture_slot_reg[play_slot];
        end
      end
    end
  endgenerate

  // Pair steppers
  reg [PAIRS*`DWD_WEIGHT_W-1:0] out_weight_reg;
  reg [PAIRS-1:0] out_zero_reg;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam integer LANE = pair / UNITS;
      localparam integer UNIT = pair % UNITS;

      reg [15:0] weight0_slot_reg[0:SLOTS-1];
      reg signed [16:0] step0_slot_reg[0:SLOTS-1];
      reg signed [16:0] step1_slot_reg[0:SLOTS-1];
      reg [6:0] accept_limit1_slot_reg[0:SLOTS-1];
      reg [6:0] accept_limit2_slot_reg[0:SLOTS-1];
      reg accept_falling1_slot_reg[0:SLOTS-1];
      reg accept_falling2_slot_reg[0:SLOTS-1];

      reg [20:0] weight_sum_reg;
      reg signed [16:0] step0_reg;
      reg signed [16:0] step1_reg;
      reg [6:0] accept_limit1_reg;
      reg [6:0] accept_limit2_reg;
      reg accept_falling1_reg;
      reg accept_falling2_reg;
      integer way;

      always @(posedge clk) begin
        for (way = 0; way < WAYS; way = way + 1) begin
          if (pair_valid[way] && pair_index[way*INDEX_W+:INDEX_W] == pair) begin
            weight0_slot_reg[pair_slot[way*SLOT_W+:SLOT_W]] <= pair_weight0[way*16+:16];
            step0_slot_reg[pair_slot[way*SLOT_W+:SLOT_W]] <= pair_step0[way*17+:17];
            step1_slot_reg[pair_slot[way*SLOT_W+:SLOT_W]] <= pair_step1[way*17+:17];
            accept_limit1_slot_reg[pair_slot[way*SLOT_W+:SLOT_W]] <= pair_accept_limit1[way*7+:7];
            accept_limit2_slot_reg[pair_slot[way*SLOT_W+:SLOT_W]] <= pair_accept_limit2[way*7+:7];
            accept_falling1_slot_reg[pair_slot[way*SLOT_W+:SLOT_W]] <= pair_accept_falling1[way];
            accept_falling2_slot_reg[pair_slot[way*SLOT_W+:SLOT_W]] <= pair_accept_falling2[way];
          end
        end
      end

      wire signed [26:0] aperture_wide = {aperture_run_reg[LANE][25], aperture_run_reg[LANE]};
      wire in_aperture = (aperture_wide >= low_run_reg[UNIT]) && (aperture_wide <= high_run_reg[UNIT]);
      // Each acceptance sum turns at its limit, from rejected to accepted or
      // the other way round
      wire accepted1 = (position_reg >= accept_limit1_reg) ^ accept_falling1_reg;
      wire accepted2 = (position_reg >= accept_limit2_reg) ^ accept_falling2_reg;
      wire accepted = !accept_enable_run_reg || (accepted1 && accepted2);
      wire [15:0] weight = weight_sum_reg[20:5];
      wire contributes = present_run_reg[UNIT] && in_aperture && accepted && (weight != 16'd0);
      wire signed [16:0] step = (position_reg < 7'd32) ? step0_reg : step1_reg;

      always @(posedge clk) begin
        if (load) begin
          weight_sum_reg <= {weight0_slot_reg[play_slot], 5'b10000};
          step0_reg <= step0_slot_reg[play_slot];
          step1_reg <= step1_slot_reg[play_slot];
          accept_limit1_reg <= accept_limit1_slot_reg[play_slot];
          accept_limit2_reg <= accept_limit2_slot_reg[play_slot];
          accept_falling1_reg <= accept_falling1_slot_reg[play_slot];
          accept_falling2_reg <= accept_falling2_slot_reg[play_slot];
        end else if (advance) begin
          weight_sum_reg <= weight_sum_reg + {{4{step[16]}}, step};
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          out_weight_reg[pair*16+:16] <= contributes ? weight : 16'd0;
          out_zero_reg[pair] <= !contributes;
        end
      end
    end
  endgenerate

  assign ac_weight = out_weight_reg;
  assign ac_tx_weight = out_tx_weight_reg;
  assign ac_zero = out_zero_reg;

endmodule
