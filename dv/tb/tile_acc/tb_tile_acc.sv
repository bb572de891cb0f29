// Tile accumulator testbench with its own model of the pass sums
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

  // Event state seen by the header port
  logic [13:0] last_sample_of_tag[0:3];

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
      .drop_valid    (drop_valid),
      .drop_tag      (drop_tag),
      .hdr_tag       (hdr_tag),
      .hdr           (hdr),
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
  } expect_t;

  expect_t expected[$];
  int checked = 0;
  int errors = 0;
  int drops = 0;
  int ready_percent = 100;
  int ready_percent_list[3] = '{100, 50, 15};
  int groups_choice[3] = '{1, 2, 16};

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
              "output %0d: got tag %0d beam %0d sample %0d last %0d data %h, expected %0d %0d %0d %0d %h",
              checked, sm_tag, sm_beam, sm_sample, sm_line_last, sm_data, head.tag, head.beam,
              head.sample, head.line_last, head.data);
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

  // One event: N outputs, P passes, G groups, dropped at beat drop_at (-1 never)
  task automatic run_event(input int n, input int passes, input int groups, input int drop_at);
    int tiles;
    int beat_number;
    logic [1:0] tag;
    logic [27:0] sums[64];
    tag = next_tag;
    next_tag = next_tag + 2'd1;
    event_count++;
    last_sample_of_tag[tag] = n - 1;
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
            beat.data = 28'($signed($urandom_range(1 << 23)) - (1 << 22));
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
          item.data = sums[index];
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
    for (int tag = 0; tag < 4; tag++) last_sample_of_tag[tag] = '0;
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

    $display("tile_acc: %0d events, %0d drops, %0d outputs checked, %0d errors", event_count,
             drops, checked, errors);
    if ((errors == 0) && (checked > 0)) begin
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
