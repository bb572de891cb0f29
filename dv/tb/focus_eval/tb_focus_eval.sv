// Evaluation pipeline testbench, against results computed by gen_vectors.py
`timescale 1ns / 1ps

module tb_focus_eval;

  localparam integer INFO_W = 10;
  // Pool drain time after a drop, which every result must beat
  localparam integer DRAIN_CYCLES = 160;
  localparam integer MAX_VECTORS = 65536;
  // Idle stretches run from below the pipeline latency to above it
  localparam integer IDLE_MIN = 70;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic        [      25:0] scale;
  logic                     in_valid;
  logic        [       1:0] in_kind;
  logic        [INFO_W-1:0] in_info;
  logic signed [      20:0] in_dx;
  logic signed [      20:0] in_dz;
  logic        [      16:0] in_m;
  logic signed [      15:0] in_ds;
  logic signed [      15:0] in_dc;
  logic signed [      15:0] in_ks;
  logic signed [      15:0] in_kc;
  logic signed [      31:0] in_start_x;
  logic signed [      31:0] in_start_z;
  wire                      out_valid;
  wire         [       1:0] out_kind;
  wire         [INFO_W-1:0] out_info;
  wire         [      33:0] out_root;
  wire signed  [      51:0] out_proj;
  wire signed  [      25:0] out_slope;
  wire         [      26:0] out_curve;
  wire signed  [      26:0] out_tx_slope;
  wire                      out_cross_near;

  dwd_focus_eval #(
      .INFO_W(INFO_W)
  ) dut (
      .clk           (clk),
      .scale         (scale),
      .in_valid      (in_valid),
      .in_kind       (in_kind),
      .in_info       (in_info),
      .in_dx         (in_dx),
      .in_dz         (in_dz),
      .in_m          (in_m),
      .in_ds         (in_ds),
      .in_dc         (in_dc),
      .in_ks         (in_ks),
      .in_kc         (in_kc),
      .in_start_x    (in_start_x),
      .in_start_z    (in_start_z),
      .out_valid     (out_valid),
      .out_kind      (out_kind),
      .out_info      (out_info),
      .out_root      (out_root),
      .out_proj      (out_proj),
      .out_slope     (out_slope),
      .out_curve     (out_curve),
      .out_tx_slope  (out_tx_slope),
      .out_cross_near(out_cross_near)
  );

  // Square root and both dividers on their own, over their whole operand range
  localparam integer RADICAND_W = 68;
  localparam integer ROOT_LATENCY = RADICAND_W / 2 + 1;
  localparam integer SLOPE_N_W = 61;
  localparam integer SLOPE_Q_W = 25;
  localparam integer CURVE_N_W = 42;
  localparam integer CURVE_Q_W = 27;
  localparam integer DIVISOR_W = 34;
  localparam integer DIV_STEPS = 2;

  logic [RADICAND_W-1:0] radicand;
  wire [RADICAND_W/2-1:0] root;
  logic [SLOPE_N_W-1:0] slope_numerator;
  logic [DIVISOR_W-1:0] slope_divisor;
  wire [SLOPE_Q_W-1:0] slope_quotient;
  logic [CURVE_N_W-1:0] curve_numerator;
  logic [DIVISOR_W-1:0] curve_divisor;
  wire [CURVE_Q_W-1:0] curve_quotient;

  dwd_sqrt_unit #(
      .IN_W(RADICAND_W)
  ) u_root (
      .clk     (clk),
      .radicand(radicand),
      .root    (root)
  );

  dwd_focus_divider #(
      .N_W  (SLOPE_N_W),
      .D_W  (DIVISOR_W),
      .Q_W  (SLOPE_Q_W),
      .STEPS(DIV_STEPS)
  ) u_slope_divider (
      .clk      (clk),
      .numerator(slope_numerator),
      .divisor  (slope_divisor),
      .quotient (slope_quotient)
  );

  dwd_focus_divider #(
      .N_W  (CURVE_N_W),
      .D_W  (DIVISOR_W),
      .Q_W  (CURVE_Q_W),
      .STEPS(DIV_STEPS)
  ) u_curve_divider (
      .clk      (clk),
      .numerator(curve_numerator),
      .divisor  (curve_divisor),
      .quotient (curve_quotient)
  );

  // Vectors: operands, then root, projection, slope, curve, transmit slope and
  // the cross-term flag
  typedef struct {
    logic [25:0] scale;
    logic [1:0] kind;
    logic [INFO_W-1:0] info;
    logic [20:0] dx;
    logic [20:0] dz;
    logic [16:0] m;
    logic [15:0] ds;
    logic [15:0] dc;
    logic [15:0] ks;
    logic [15:0] kc;
    logic [31:0] start_x;
    logic [31:0] start_z;
    logic [33:0] root;
    logic [51:0] proj;
    logic [25:0] slope;
    logic [26:0] curve;
    logic [26:0] tx_slope;
    logic cross_near;
  } vector_t;

  vector_t vectors[0:MAX_VECTORS-1];
  longint issue_cycle[0:MAX_VECTORS-1];
  integer vector_count = 0;
  integer issued = 0;
  integer checked = 0;
  integer errors = 0;
  integer latency = -1;
  longint cycle = 0;
  bit checking = 1'b0;

  task automatic read_vectors(input string path);
    integer  handle;
    integer  fields;
    vector_t v;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(
          handle,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          v.scale,
          v.kind,
          v.info,
          v.dx,
          v.dz,
          v.m,
          v.ds,
          v.dc,
          v.ks,
          v.kc,
          v.start_x,
          v.start_z,
          v.root,
          v.proj,
          v.slope,
          v.curve,
          v.tx_slope,
          v.cross_near
      );
      if (fields != 18) $fatal(1, "%s: line %0d has %0d fields", path, vector_count + 1, fields);
      if (vector_count == MAX_VECTORS) $fatal(1, "%s: more than %0d vectors", path, MAX_VECTORS);
      vectors[vector_count] = v;
      vector_count = vector_count + 1;
    end
    $fclose(handle);
  endtask

  // One operand set per cycle, each result checked at the leaf's latency
  task automatic check_leaf(input string path, input integer kind);
    integer handle;
    integer fields;
    integer count;
    integer leaf_errors;
    integer latency_leaf;
    logic [RADICAND_W-1:0] operand_a[$];
    logic [DIVISOR_W-1:0] operand_b[$];
    logic [RADICAND_W-1:0] expected[$];
    logic [RADICAND_W-1:0] a;
    logic [RADICAND_W-1:0] b;
    logic [RADICAND_W-1:0] result;
    logic [RADICAND_W-1:0] seen;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        handle
    )) begin
      b = 0;
      if (kind == 0) fields = $fscanf(handle, "%h %h\n", a, result) + 1;
      else fields = $fscanf(handle, "%h %h %h\n", a, b, result);
      if (fields != 3) $fatal(1, "%s: line %0d is short", path, operand_a.size() + 1);
      operand_a.push_back(a);
      operand_b.push_back(b);
      expected.push_back(result);
    end
    $fclose(handle);
    case (kind)
      0: latency_leaf = ROOT_LATENCY;
      1: latency_leaf = 4 + (SLOPE_Q_W + DIV_STEPS - 1) / DIV_STEPS;
      default: latency_leaf = 4 + (CURVE_Q_W + DIV_STEPS - 1) / DIV_STEPS;
    endcase
    count = operand_a.size();
    leaf_errors = 0;
    for (integer step = 0; step < count + latency_leaf; step = step + 1) begin
      @(negedge clk);
      if (step >= latency_leaf) begin
        case (kind)
          0: seen = root;
          1: seen = slope_quotient;
          default: seen = curve_quotient;
        endcase
        if (seen !== expected[step-latency_leaf]) begin
          leaf_errors = leaf_errors + 1;
          if (leaf_errors <= 10) begin
            $error("%s line %0d: got %h, expected %h", path, step - latency_leaf + 1, seen,
                   expected[step-latency_leaf]);
          end
        end
      end
      a = (step < count) ? operand_a[step] : $urandom;
      b = (step < count) ? operand_b[step] : $urandom;
      case (kind)
        0: radicand = a;
        1: begin
          slope_numerator = a[SLOPE_N_W-1:0];
          slope_divisor   = b;
        end
        default: begin
          curve_numerator = a[CURVE_N_W-1:0];
          curve_divisor   = b;
        end
      endcase
    end
    $display("%s: %0d operand sets, latency %0d, %0d errors", path, count, latency_leaf,
             leaf_errors);
    errors = errors + leaf_errors;
  endtask

  task automatic drive_junk();
    in_valid = 1'b0;
    scale    = $urandom;
    in_kind  = $urandom;
    in_info  = $urandom;
    in_dx    = $urandom;
    in_dz    = $urandom;
    in_m     = $urandom;
    in_ds    = $urandom;
    in_dc    = $urandom;
    in_ks    = $urandom;
    in_kc    = $urandom;
    in_start_x = $urandom;
    in_start_z = $urandom;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Results in issue order, at a fixed latency
  always @(negedge clk) begin
    if (checking && out_valid) begin
      if (checked >= issued) begin
        $error("result with no operands in flight at cycle %0d", cycle);
        errors = errors + 1;
      end else begin
        vector_t v;
        integer  seen;
        v = vectors[checked];
        seen = int'(cycle - issue_cycle[checked]);
        if (latency < 0) latency = seen;
        if (seen != latency) begin
          $error("vector %0d: latency %0d, earlier %0d", checked, seen, latency);
          errors = errors + 1;
        end
        if (out_kind !== v.kind || out_info !== v.info || out_root !== v.root ||
            out_proj !== v.proj || out_slope !== v.slope || out_curve !== v.curve ||
            out_tx_slope !== v.tx_slope || out_cross_near !== v.cross_near) begin
          errors = errors + 1;
          if (errors <= 20) begin
            $error(
                "vector %0d: kind %h info %h root %h proj %h slope %h curve %h tx %h cross %b, expected %h %h %h %h %h %h %h %b",
                checked, out_kind, out_info, out_root, out_proj, out_slope, out_curve,
                out_tx_slope, out_cross_near, v.kind, v.info, v.root, v.proj, v.slope, v.curve,
                v.tx_slope, v.cross_near);
          end
        end
        checked = checked + 1;
      end
    end
  end

  initial begin
    string  dir;
    integer gap;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=FOLDER is required");
    read_vectors({dir, "/vectors.hex"});

    // The pipelines have no reset, so flush them as the pool does after reset
    drive_junk();
    repeat (DRAIN_CYCLES) @(negedge clk) drive_junk();
    checking = 1'b1;

    // Back to back for a while, then with random gaps. A few idle stretches
    // about as long as the pipeline let it run empty between two operands.
    while (issued < vector_count) begin
      @(negedge clk);
      if (issued > 0 && issued % 1000 == 0 && issue_cycle[issued-1] == cycle - 1) begin
        drive_junk();
        repeat (IDLE_MIN + (issued / 1000 * 7) % 40) @(negedge clk) drive_junk();
      end
      gap = (issued > vector_count / 2) && ($urandom % 4 == 0);
      if (gap) begin
        drive_junk();
      end else begin
        vector_t v;
        v                   = vectors[issued];
        in_valid            = 1'b1;
        scale               = v.scale;
        in_kind             = v.kind;
        in_info             = v.info;
        in_dx               = v.dx;
        in_dz               = v.dz;
        in_m                = v.m;
        in_ds               = v.ds;
        in_dc               = v.dc;
        in_ks               = v.ks;
        in_kc               = v.kc;
        in_start_x          = v.start_x;
        in_start_z          = v.start_z;
        issue_cycle[issued] = cycle;
        issued              = issued + 1;
      end
    end
    @(negedge clk) drive_junk();
    repeat (DRAIN_CYCLES + 8) @(negedge clk) drive_junk();

    check_leaf({dir, "/roots.hex"}, 0);
    check_leaf({dir, "/quotients_61.hex"}, 1);
    check_leaf({dir, "/quotients_42.hex"}, 2);

    if (checked != issued) begin
      $error("%0d results for %0d operand sets", checked, issued);
      errors = errors + 1;
    end
    if (latency >= DRAIN_CYCLES) begin
      $error("latency %0d cycles is not below the drain time of %0d", latency, DRAIN_CYCLES);
      errors = errors + 1;
    end
    $display("%0d vectors, latency %0d cycles, %0d errors", checked, latency, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
