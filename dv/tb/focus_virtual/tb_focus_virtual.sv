// Model 3 planner testbench: per-event fields, zone tile search and branches
// of dwd_planner_virtual against gen_vectors.py
`timescale 1ns / 1ps

module tb_focus_virtual #(
    parameter integer UNITS = 8
);

  localparam integer UNITS_MAX = 8;
  localparam integer PASSES = 4;
  localparam integer MAX_EVENTS = 4096;
  localparam integer FIELD_WORDS = 9;
  localparam integer EVENT_WORDS = FIELD_WORDS + 4 * PASSES * UNITS_MAX;
  localparam integer FIELDS_CYCLES = 20;
  // Both probes of a pass, then the search, with the planner's spacing
  localparam integer PROBE_GAP = 11;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                rst_n;
  logic                intake;
  logic                promote;
  logic [         1:0] model;
  logic [        19:0] focus;
  logic [        19:0] zone;
  logic [        25:0] scale;
  logic [        31:0] direction;
  logic [         7:0] tiles_m1;
  logic                probe_valid;
  logic [         1:0] probe_tag;
  logic                probe_second;
  logic [         1:0] probe_pass;
  logic [52*UNITS-1:0] probe_values;
  logic [         1:0] next_tag;
  logic [         1:0] next_pass;
  logic [         7:0] tile;
  logic [         1:0] pass;

  wire                 next_virtual_source;
  wire                 virtual_source;
  wire                 fields_ready;
  wire                 focus_term_valid;
  wire  [        47:0] focus_term;
  wire  [        31:0] next_start_x;
  wire  [        31:0] next_start_z;
  wire  [        31:0] start_x;
  wire  [        31:0] start_z;
  wire  [         3:0] searched;
  wire  [ 9*UNITS-1:0] next_near_tiles;
  wire  [ 9*UNITS-1:0] next_far_tiles;
  wire  [ 2*UNITS-1:0] next_branch;
  wire  [ 2*UNITS-1:0] branch;

  dwd_planner_virtual #(
      .UNITS(UNITS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake             (intake),
      .promote            (promote),
      .model              (model),
      .focus              (focus),
      .zone               (zone),
      .scale              (scale),
      .direction          (direction),
      .tiles_m1           (tiles_m1),
      .probe_valid        (probe_valid),
      .probe_tag          (probe_tag),
      .probe_second       (probe_second),
      .probe_pass         (probe_pass),
      .probe_values       (probe_values),
      .next_tag           (next_tag),
      .next_pass          (next_pass),
      .tile               (tile),
      .pass               (pass),
      .next_virtual_source(next_virtual_source),
      .virtual_source     (virtual_source),
      .fields_ready       (fields_ready),
      .focus_term_valid   (focus_term_valid),
      .focus_term         (focus_term),
      .next_start_x       (next_start_x),
      .next_start_z       (next_start_z),
      .start_x            (start_x),
      .start_z            (start_z),
      .searched           (searched),
      .next_near_tiles    (next_near_tiles),
      .next_far_tiles     (next_far_tiles),
      .next_branch        (next_branch),
      .branch             (branch)
  );

  logic [51:0] words[0:MAX_EVENTS*EVENT_WORDS-1];
  integer event_count = 0;
  integer errors = 0;
  integer checks = 0;
  logic [47:0] term_seen;
  bit term_pulsed;

  always @(posedge clk) begin
    if (focus_term_valid) begin
      term_seen   <= focus_term;
      term_pulsed <= 1'b1;
    end
  end

  task automatic read_events(input string path);
    integer handle;
    integer status;
    integer k;
    logic [51:0] value;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(handle)) begin
      for (k = 0; k < EVENT_WORDS; k = k + 1) begin
        status = $fscanf(handle, "%h", value);
        if (status != 1) begin
          if (k == 0) break;
          $fatal(1, "%s: event %0d is cut short", path, event_count);
        end
        words[event_count*EVENT_WORDS+k] = value;
      end
      if (status == 1) event_count = event_count + 1;
    end
    $fclose(handle);
    if (event_count == 0) $fatal(1, "%s holds no event", path);
  endtask

  function automatic logic [51:0] word(input integer ev, input integer index);
    return words[ev*EVENT_WORDS+index];
  endfunction

  function automatic logic [15:0] half(input logic [51:0] value);
    return value[15:0];
  endfunction

  function automatic integer place(input integer p, input integer u, input integer field);
    return FIELD_WORDS + 4 * (p * UNITS_MAX + u) + field;
  endfunction

  task automatic expect_equal(input string what, input integer ev, input logic [63:0] seen,
                              input logic [63:0] expected);
    checks = checks + 1;
    if (seen !== expected) begin
      errors = errors + 1;
      if (errors <= 20) $error("event %0d: %s %h, expected %h", ev, what, seen, expected);
    end
  endtask

  task automatic idle_inputs();
    intake       = 1'b0;
    promote      = 1'b0;
    probe_valid  = 1'b0;
    probe_second = 1'b0;
    probe_values = {(52 * UNITS) {1'b1}};
  endtask

  initial begin
    string  dir;
    integer ev;
    integer p;
    integer u;
    integer near;
    integer far;
    integer t;
    integer code;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=FOLDER is required");
    read_events({dir, "/events.hex"});

    idle_inputs();
    next_tag = 2'd1;
    next_pass = 2'd0;
    tile = 8'd0;
    pass = 2'd0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (ev = 0; ev < event_count; ev = ev + 1) begin
      // Intake, then the fields after their fixed wait
      @(negedge clk);
      intake = 1'b1;
      model = 2'd3;
      focus = word(ev, 0);
      zone = word(ev, 1);
      scale = word(ev, 2);
      direction = {half(word(ev, 4)), half(word(ev, 3))};
      tiles_m1 = word(ev, 5);
      term_pulsed = 1'b0;
      @(negedge clk);
      idle_inputs();
      model = $urandom;
      focus = $urandom;
      zone = $urandom;
      scale = $urandom;
      direction = $urandom;
      tiles_m1 = $urandom;
      repeat (FIELDS_CYCLES) @(negedge clk);
      expect_equal("fields ready", ev, fields_ready, 1'b1);
      expect_equal("model 3", ev, next_virtual_source, 1'b1);
      expect_equal("start x", ev, next_start_x, word(ev, 7));
      expect_equal("start z", ev, next_start_z, word(ev, 8));
      // The focal term pulses as the fields become ready
      @(negedge clk);
      expect_equal("focal term pulse", ev, term_pulsed, 1'b1);
      expect_equal("focal term", ev, term_seen, {word(ev, 6), 11'd0});

      // Two probes per pass, the passes in random order of arrival times
      for (p = 0; p < PASSES; p = p + 1) begin
        probe_valid  = 1'b1;
        probe_tag    = next_tag;
        probe_pass   = p;
        probe_second = 1'b0;
        for (u = 0; u < UNITS; u = u + 1) probe_values[52*u+:52] = word(ev, place(p, u, 0));
        @(negedge clk);
        idle_inputs();
        repeat ($urandom % 3) @(negedge clk);
        probe_valid  = 1'b1;
        probe_tag    = next_tag;
        probe_pass   = p;
        probe_second = 1'b1;
        for (u = 0; u < UNITS; u = u + 1) begin
          probe_values[52*u+:52] = word(ev, place(p, u, 1));
        end
        @(negedge clk);
        idle_inputs();
        // A probe of another tag changes nothing
        probe_valid = 1'b1;
        probe_tag = next_tag + 2'd1;
        probe_second = $urandom;
        probe_pass = $urandom;
        for (u = 0; u < UNITS; u = u + 1) probe_values[52*u+:52] = {$urandom, $urandom};
        @(negedge clk);
        idle_inputs();
        repeat (PROBE_GAP - 1) @(negedge clk);
        expect_equal("searched", ev, searched[p], 1'b1);
        next_pass = p;
        #0;
        for (u = 0; u < UNITS; u = u + 1) begin
          expect_equal("Kin", ev, next_near_tiles[9*u+:9], word(ev, place(p, u, 2)));
          expect_equal("Kfar", ev, next_far_tiles[9*u+:9], word(ev, place(p, u, 3)));
          near = word(ev, place(p, u, 2));
          far = word(ev, place(p, u, 3));
          code = (near != 0) ? 1 : (far == 0) ? 3 : 2;
          expect_equal("tile 0 branch", ev, next_branch[2*u+:2], code);
        end
      end

      // Hand-off, then the branch of every tile and pass of the current event
      @(negedge clk);
      promote = 1'b1;
      @(negedge clk);
      idle_inputs();
      expect_equal("current model 3", ev, virtual_source, 1'b1);
      expect_equal("current start x", ev, start_x, word(ev, 7));
      expect_equal("current start z", ev, start_z, word(ev, 8));
      for (p = 0; p < PASSES; p = p + 1) begin
        for (t = 0; t <= word(ev, 5); t = t + 1 + (($urandom % 8 == 0) ? $urandom % 9 : 0)) begin
          pass = p;
          tile = t;
          #0;
          for (u = 0; u < UNITS; u = u + 1) begin
            near = word(ev, place(p, u, 2));
            far = word(ev, place(p, u, 3));
            code = (t < near) ? 1 : (t >= far) ? 3 : 2;
            expect_equal("branch", ev, branch[2*u+:2], code);
          end
        end
      end
    end

    // A model 0 event leaves both contexts without branches once handed over
    @(negedge clk);
    intake = 1'b1;
    model = 2'd0;
    @(negedge clk);
    idle_inputs();
    promote = 1'b1;
    @(negedge clk);
    idle_inputs();
    expect_equal("model 0 next branch", -1, next_branch, '0);
    expect_equal("model 0 branch", -1, branch, '0);

    $display("%0d events, %0d checks, %0d errors", event_count, checks, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
