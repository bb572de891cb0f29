// Tile accumulator and drain weight testbench with its own model of the pass
// sums and the weighted outputs
`timescale 1ns / 1ps
`include "dwd_defs.vh"

module tb_tile_acc;

  parameter integer UNITS = 8;
  parameter integer UNIT = 1;
  // Lane and sum stages between the front and the accumulator
  localparam integer DELAY = 8;
  localparam integer BEAM_W = `DWD_BEAM_W(UNITS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Front of the beam unit, driven at the falling edge
  typedef struct packed {
    logic        valid;
    logic        claim;
    logic [1:0]  tag;
    logic [7:0]  tile;
    logic [1:0]  pass;
    logic [6:0]  count;
    logic        first_group;
    logic        last_group;
    logic [5:0]  index;
    logic        last;
    logic [27:0] data;
    logic [15:0] weight;
  } beat_t;

  beat_t front;
  beat_t pipe[0:DELAY-1];
  logic drop_valid;
  logic [1:0] drop_tag;
  logic sm_ready;
  logic [3:0] claim_cancel;
  logic acc_free;
  logic [1:0] hdr_tag;
  logic [767:0] hdr;
  logic sm_valid;
  logic [1:0] sm_tag;
  logic [BEAM_W-1:0] sm_beam;
  logic [13:0] sm_sample;
  logic sm_line_last;
  logic [27:0] sm_data;
  logic acc_valid;
  logic acc_ready;
  logic [1:0] acc_tag;
  logic [BEAM_W-1:0] acc_beam;
  logic [13:0] acc_sample;
  logic acc_line_last;
  logic [27:0] acc_data;
  logic [15:0] acc_tx_weight;

  // Event state seen by the header port and the weight stage
  logic [13:0] last_sample_of_tag[0:3];
  logic virtual_of_tag[0:3];

  always_comb begin
    hdr = '0;
    hdr[32*2+:14] = last_sample_of_tag[hdr_tag];
  end

  dwd_tile_acc #(
      .UNITS(UNITS),
      .UNIT (UNIT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .claim         (front.claim),
      .claim_cancel  (claim_cancel),
      .acc_free      (acc_free),
      .in_valid      (pipe[DELAY-1].valid),
      .in_tag        (pipe[DELAY-1].tag),
      .in_tile       (pipe[DELAY-1].tile),
      .in_pass       (pipe[DELAY-1].pass),
      .in_count      (pipe[DELAY-1].count),
      .in_first_group(pipe[DELAY-1].first_group),
      .in_last_group (pipe[DELAY-1].last_group),
      .in_index      (pipe[DELAY-1].index),
      .in_last       (pipe[DELAY-1].last),
      .in_data       (pipe[DELAY-1].data),
      .in_tx_weight  (pipe[DELAY-1].weight),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .hdr_tag       (hdr_tag),
      .hdr           (hdr),
      .m_sm_valid    (acc_valid),
      .m_sm_ready    (acc_ready),
      .m_sm_tag      (acc_tag),
      .m_sm_beam     (acc_beam),
      .m_sm_sample   (acc_sample),
      .m_sm_line_last(acc_line_last),
      .m_sm_data     (acc_data),
      .m_sm_tx_weight(acc_tx_weight)
  );

  dwd_drain_weight #(
      .UNITS(UNITS)
  ) weight_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .s_sm_valid    (acc_valid),
      .s_sm_ready    (acc_ready),
      .s_sm_tag      (acc_tag),
      .s_sm_beam     (acc_beam),
      .s_sm_sample   (acc_sample),
      .s_sm_line_last(acc_line_last),
      .s_sm_data     (acc_data),
      .s_sm_tx_weight(acc_tx_weight),
      .s_sm_virtual  (virtual_of_tag[acc_tag]),
      .m_sm_valid    (sm_valid),
      .m_sm_ready    (sm_ready),
      .m_sm_tag      (sm_tag),
      .m_sm_beam     (sm_beam),
      .m_sm_sample   (sm_sample),
      .m_sm_line_last(sm_line_last),
      .m_sm_data     (sm_data)
  );

  // Pipeline of the beam unit, cleared for a dropped tag
  always_comb begin
    claim_cancel = 4'd0;
    for (int stage = 0; stage < DELAY; stage++) begin
      if (drop_valid && pipe[stage].valid && pipe[stage].claim && (pipe[stage].tag == drop_tag)) begin
        claim_cancel = claim_cancel + 4'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) pipe[stage] <= '0;
    end else begin
      pipe[0] <= front;
      for (int stage = 1; stage < DELAY; stage++) begin
        pipe[stage] <= pipe[stage-1];
        if (drop_valid && (pipe[stage-1].tag == drop_tag)) pipe[stage].valid <= 1'b0;
      end
    end
  end

  // Expected drain stream
  typedef struct {
    logic [1:0]          tag;
    logic [BEAM_W-1:0]   beam;
    logic [13:0] sample;
    logic                line_last;
    logic [27:0]         data;
    logic                weighted;
    logic [27:0]         sum;
    logic [15:0]         weight;
  } expect_t;

  expect_t expected[$];
  int checked = 0;
  int errors = 0;
  int drops = 0;
  int ready_percent = 100;
  int ready_percent_list[3] = '{100, 50, 15};
  int groups_choice[3] = '{1, 2, 16};

  // Weighted outputs, and which pairs of an extreme sum and a special weight
  // left the unit weighted
  int weighted_checked = 0;
  int bypass_checked = 0;
  logic [27:0] extreme_sums[6] = '{28'h8000000, 28'h7FFFFFF, 28'hFFFFFFF, 28'h0000000, 28'h0000001,
                                   28'h8000001};
  logic [15:0] special_weights[4] = '{16'd0, 16'd1, 16'd32768, 16'd65535};
  logic [23:0] extremes_seen = '0;

  // Written with 64-bit integers, apart from the design's split product
  function automatic logic [27:0] weighted_sum(input logic [27:0] sum, input logic [15:0] weight);
    longint product;
    product = longint'($signed(sum)) * longint'(weight);
    weighted_sum = 28'((product + 64'sd32768) >>> 16);
  endfunction

  always @(posedge clk) begin
    if (rst_n && sm_valid && sm_ready) begin
      if (expected.size() == 0) begin
        errors++;
        $error("unexpected output tag %0d beam %0d sample %0d", sm_tag, sm_beam, sm_sample);
      end else begin
        expect_t head;
        head = expected.pop_front();
        checked++;
        if ({sm_tag, sm_beam, sm_sample, sm_line_last, sm_data} !==
            {head.tag, head.beam, head.sample, head.line_last, head.data}) begin
          errors++;
          $error(
              "output %0d: got tag %0d beam %0d sample %0d last %0d data %h, expected %0d %0d %0d %0d %h (sum %h, weight %0d, weighted %0d)",
              checked, sm_tag, sm_beam, sm_sample, sm_line_last, sm_data, head.tag, head.beam,
              head.sample, head.line_last, head.data, head.sum, head.weight, head.weighted);
        end else if (head.weighted) begin
          weighted_checked++;
          foreach (extreme_sums[e]) begin
            foreach (special_weights[w]) begin
              if ((head.sum == extreme_sums[e]) && (head.weight == special_weights[w])) begin
                extremes_seen[4*e+w] = 1'b1;
              end
            end
          end
        end else begin
          bypass_checked++;
        end
      end
    end
    if (rst_n && drop_valid) begin
      expected = expected.find(item) with (item.tag != drop_tag);
    end
  end

  always @(negedge clk) begin
    sm_ready <= ($urandom_range(99) < ready_percent);
  end

  // Stimulus
  int gap_percent = 0;
  int event_count = 0;
  logic [1:0] next_tag = 2'd0;

  task automatic idle();
    front <= '0;
    drop_valid <= 1'b0;
    @(negedge clk);
  endtask

  function automatic bit tag_pending(input logic [1:0] tag);
    foreach (expected[item]) begin
      if (expected[item].tag == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [15:0] random_weight();
    int choice;
    choice = $urandom_range(9);
    return (choice < 4) ? special_weights[choice] : 16'($urandom);
  endfunction

  function automatic logic [27:0] random_data();
    int choice;
    choice = $urandom_range(19);
    case (choice)
      0: return 28'h8000000;
      1: return 28'h7FFFFFF;
      2, 3: return 28'($urandom);
      default: return 28'($signed($urandom_range(1 << 23)) - (1 << 22));
    endcase
  endfunction

  // One event: N outputs, P passes, G groups, dropped at beat drop_at (-1
  // never). A pattern event is weighted and walks every extreme sum against
  // every special weight, with later groups adding zero.
  task automatic run_event(input int n, input int passes, input int groups, input int drop_at,
                           input bit pattern = 1'b0);
    int tiles;
    int beat_number;
    logic [1:0] tag;
    logic [27:0] sums[64];
    logic [15:0] weights[64];
    bit same_weights;
    tag = next_tag;
    next_tag = next_tag + 2'd1;
    event_count++;

    // A tag comes back only once its last event has left the unit
    while (tag_pending(tag)) idle();
    last_sample_of_tag[tag] = n - 1;
    virtual_of_tag[tag] = pattern || ($urandom_range(1) == 1);
    same_weights = pattern || ($urandom_range(1) == 1);
    tiles = (n + 63) / 64;
    beat_number = 0;
    for (int tile = 0; tile < tiles; tile++) begin
      int count;
      count = (tile == tiles - 1) ? n - 64 * tile : 64;
      for (int pass = 0; pass < passes; pass++) begin
        for (int group = 0; group < groups; group++) begin
          for (int index = 0; index < count; index++) begin
            beat_t beat;
            // A pass starts only with a free buffer
            if ((group == 0) && (index == 0)) begin
              while (!acc_free) idle();
            end
            while ($urandom_range(99) < gap_percent) idle();
            if (beat_number == drop_at) begin
              front <= '0;
              drop_valid <= 1'b1;
              drop_tag <= tag;
              drops++;
              @(negedge clk);
              drop_valid <= 1'b0;
              return;
            end
            beat.valid = 1'b1;
            beat.claim = (group == 0) && (index == 0);
            beat.tag = tag;
            beat.tile = tile[7:0];
            beat.pass = pass[1:0];
            beat.count = count[6:0];
            beat.first_group = (group == 0);
            beat.last_group = (group == groups - 1);
            beat.index = index[5:0];
            beat.last = (index == count - 1);
            if (pattern) begin
              beat.data = (group == 0) ? extreme_sums[index%6] : 28'd0;
              if (group == 0) weights[index] = special_weights[(index/6)%4];
            end else begin
              beat.data = random_data();
              if (group == 0) weights[index] = random_weight();
            end

            // Later groups may carry another weight, which must not be kept
            beat.weight = ((group == 0) || same_weights) ? weights[index] : 16'($urandom);
            sums[index] = (group == 0) ? beat.data : sums[index] + beat.data;
            front <= beat;
            drop_valid <= 1'b0;
            beat_number++;
            @(negedge clk);
          end
        end
        for (int index = 0; index < count; index++) begin
          expect_t item;
          item.tag = tag;
          item.beam = BEAM_W'(pass * UNITS + UNIT);
          item.sample = 14'(64 * tile + index);
          item.line_last = (64 * tile + index == n - 1);
          item.sum = sums[index];
          item.weight = weights[index];
          item.weighted = virtual_of_tag[tag];
          item.data = item.weighted ? weighted_sum(item.sum, item.weight) : item.sum;
          expected.push_back(item);
        end
      end
    end
  endtask

  task automatic settle();
    int wait_cycles;
    front <= '0;
    drop_valid <= 1'b0;
    wait_cycles = 0;
    while (((expected.size() != 0) || sm_valid) && (wait_cycles < 100000)) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (DELAY + 4) @(negedge clk);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d outputs never drained", expected.size());
    end
  endtask

  initial begin
    front = '0;
    drop_valid = 1'b0;
    drop_tag = 2'd0;
    sm_ready = 1'b1;
    for (int tag = 0; tag < 4; tag++) begin
      last_sample_of_tag[tag] = '0;
      virtual_of_tag[tag] = 1'b0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!acc_free) begin
      errors++;
      $error("no free buffer after reset");
    end

    // Short tiles, back-to-back group switches
    foreach (ready_percent_list[r]) begin
      ready_percent = ready_percent_list[r];
      run_event(24, 1, 1, -1, 1'b1);
      run_event(24, 2, 2, -1, 1'b1);
      for (int count = 1; count <= 3; count++) begin
        run_event(count, 4, 1, -1);
        run_event(count, 3, 2, -1);
        run_event(count, 2, 16, -1);
      end
      run_event(64, 2, 1, -1);
      run_event(64, 1, 2, -1);
      run_event(64, 4, 16, -1);
      run_event(65, 2, 2, -1);
      run_event(130, 3, 1, -1);
    end
    settle();

    // Random blocks with gaps and random ready
    for (int trial = 0; trial < 60; trial++) begin
      ready_percent = $urandom_range(100, 10);
      gap_percent   = $urandom_range(30);
      run_event($urandom_range(200, 1), $urandom_range(4, 1), groups_choice[$urandom_range(2)], -1);
    end
    settle();

    // Drops in mid-pass, with later events running behind them
    for (int trial = 0; trial < 40; trial++) begin
      int n;
      int passes;
      int groups;
      n = $urandom_range(150, 1);
      passes = $urandom_range(4, 1);
      groups = groups_choice[$urandom_range(2)];
      ready_percent = $urandom_range(100, 20);
      gap_percent = $urandom_range(20);
      run_event(n, passes, groups, $urandom_range(n * passes * groups - 1));
      run_event($urandom_range(100, 1), $urandom_range(4, 1), groups_choice[$urandom_range(2)], -1);
    end
    settle();

    if (extremes_seen != '1) begin
      errors++;
      $error("extreme sums against special weights not all seen: %b", extremes_seen);
    end
    $display(
        "tile_acc: %0d events, %0d drops, %0d outputs checked (%0d weighted, %0d bypassed), %0d errors",
        event_count, drops, checked, weighted_checked, bypass_checked, errors);
    if ((errors == 0) && (weighted_checked > 0) && (bypass_checked > 0)) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "tile_acc testbench failed");
    end
    $finish;
  end

  initial begin
    #5000000;
    $fatal(1, "tile_acc testbench timed out");
  end

endmodule
