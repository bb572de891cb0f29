// Span converter testbench, against differences computed by gen_vectors.py
`timescale 1ns / 1ps

module tb_focus_convert;

  localparam integer INFO_W = 6;
  localparam integer LATENCY = 9;
  localparam integer MAX_VECTORS = 65536;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic              in_valid;
  logic [INFO_W-1:0] in_info;
  logic [       2:0] in_shift;
  logic [     103:0] in_start;
  logic [     103:0] in_end;
  wire               out_valid;
  wire  [INFO_W-1:0] out_info;
  wire  [     273:0] out_diffs;

  dwd_focus_convert #(
      .INFO_W(INFO_W)
  ) dut (
      .clk      (clk),
      .in_valid (in_valid),
      .in_info  (in_info),
      .in_shift (in_shift),
      .in_start (in_start),
      .in_end   (in_end),
      .out_valid(out_valid),
      .out_info (out_info),
      .out_diffs(out_diffs)
  );

  logic [2:0] shift_list[MAX_VECTORS];
  logic [103:0] start_list[MAX_VECTORS];
  logic [103:0] end_list[MAX_VECTORS];
  logic [273:0] expected_list[MAX_VECTORS];
  int vector_count = 0;
  int issued = 0;
  int checked = 0;
  int errors = 0;
  int cycle = 0;
  int issue_cycle[$];

  task automatic read_vectors(input string path);
    int handle;
    int fields;
    logic [2:0] shift;
    logic [103:0] start;
    logic [103:0] finish;
    logic [273:0] diffs;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(handle, "%h %h %h %h\n", shift, start, finish, diffs);
      if (fields <= 0) break;
      if (fields != 4) $fatal(1, "%s: line %0d has %0d fields", path, vector_count + 1, fields);
      if (vector_count == MAX_VECTORS) $fatal(1, "%s: more than %0d vectors", path, MAX_VECTORS);
      shift_list[vector_count] = shift;
      start_list[vector_count] = start;
      end_list[vector_count] = finish;
      expected_list[vector_count] = diffs;
      vector_count++;
    end
    $fclose(handle);
    if (vector_count == 0) $fatal(1, "%s holds no vectors", path);
  endtask

  // Results come back in order, LATENCY cycles after their issue, with the
  // issue index in the info bits. The valid pipeline has no reset, so the
  // first LATENCY cycles flush the random start state.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (out_valid && cycle > LATENCY) begin
      if (issue_cycle.size() == 0) begin
        $error("result with nothing in flight at cycle %0d", cycle);
        errors++;
      end else begin
        if (cycle - issue_cycle[0] != LATENCY) begin
          $error("vector %0d: latency %0d, expected %0d", checked, cycle - issue_cycle[0], LATENCY);
          errors++;
        end
        void'(issue_cycle.pop_front());
        if (out_info !== INFO_W'(checked)) begin
          $error("vector %0d: info %h, expected %h", checked, out_info, INFO_W'(checked));
          errors++;
        end
        if (out_diffs !== expected_list[checked]) begin
          $error("vector %0d (shift %0d, start %h, end %h): got %h, expected %h", checked,
                 shift_list[checked], start_list[checked], end_list[checked], out_diffs,
                 expected_list[checked]);
          errors++;
        end
        checked++;
      end
    end
  end

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=FOLDER is required");
    read_vectors({dir, "/vectors.hex"});
    in_valid = 1'b0;
    in_info  = '0;
    in_shift = '0;
    in_start = '0;
    in_end   = '0;
    repeat (2 * LATENCY) @(posedge clk);

    // Back to back at first, then with random gaps and junk on idle cycles
    while (issued < vector_count) begin
      @(negedge clk);
      if (issued < vector_count / 2 || $urandom_range(3) != 0) begin
        in_valid = 1'b1;
        in_info  = INFO_W'(issued);
        in_shift = shift_list[issued];
        in_start = start_list[issued];
        in_end   = end_list[issued];
        issue_cycle.push_back(cycle);
        issued++;
      end else begin
        in_valid = 1'b0;
        in_info  = INFO_W'($urandom);
        in_shift = 3'($urandom);
        in_start = {$urandom, $urandom, $urandom, $urandom};
        in_end   = {$urandom, $urandom, $urandom, $urandom};
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (2 * LATENCY) @(posedge clk);

    $display("%0d vectors, %0d checked, %0d errors", vector_count, checked, errors);
    if (checked != vector_count) begin
      $error("%0d results for %0d vectors", checked, vector_count);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
