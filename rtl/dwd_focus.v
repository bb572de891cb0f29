// Focusing coefficient generator. The planner walks the blocks of an event
// and issues anchor rounds to the square-root pool, and runs the next event's
// hold pass in the pool cycles the current event leaves idle. The steppers fill in every output between
// anchors and write the delays into a buffer of two blocks, so a block header
// leaves as soon as its first output is known, well before the engine starts
// that block. A drop removes the tag's entries from every queue at once and
// the pipelines discard its results, and the tag is taken again only once no
// stage holds any of its work.
`include "dwd_defs.vh"

module dwd_focus #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // Event from the sequencer
    input  wire                            evt_valid,
    output wire                            evt_ready,
    input  wire [                     1:0] evt_tag,
    output wire [                     1:0] hdr_tag,
    input  wire [                   `DWD_HDR_W-1:0] hdr_words,
    output wire                            beam_req,
    output wire [                     1:0] beam_tag,
    output wire [(UNITS == 8 ? 5 : 4)-1:0] beam_index,
    input  wire [                   159:0] beam_words,

    // Table bus, element words 0 and 1
    input  wire        tbl_valid,
    input  wire [ 2:0] tbl_table,
    input  wire        tbl_bank,
    input  wire [10:0] tbl_addr,
    input  wire        tbl_write,
    input  wire [31:0] tbl_wdata,
    output reg         tbl_ready,
    output wire [31:0] tbl_rdata,

    // Block headers and delays
    output wire                      fb_valid,
    input  wire                      fb_ready,
    output wire [              33:0] fb_context,
    output wire [20*LANES*UNITS-1:0] fb_first_delay,
    output wire [              15:0] fb_hold_sample,
    output wire                      fc_valid,
    input  wire                      fc_ready,
    output wire [20*LANES*UNITS-1:0] fc_delay,
    output wire                      fc_last,
    output wire [               1:0] fc_tag,

    input wire       drop_valid,
    input wire [1:0] drop_tag
);

  `include "dwd_build.vh"

  localparam integer BUFFER_ADDR_W = 7;
  localparam integer BUFFER_DEPTH = 1 << BUFFER_ADDR_W;
  localparam integer COUNT_W = BUFFER_ADDR_W + 1;
  localparam integer HEADER_PTR_W = 2;
  localparam integer HEADER_DEPTH = 1 << HEADER_PTR_W;
  localparam integer DELAY_W = 20 * PAIRS;
  localparam integer HEADER_W = 34 + DELAY_W + 16;
  localparam integer ELEMENT_DEPTH = 4 * GROUPS_MAX;
  localparam integer ELEMENT_ADDR_W = GROUP_W + 2;

  // Anchor store of 32 rounds, which lets the planner work far enough ahead
  // to hide the first tile of the next event
  localparam integer SLOT_W = 5;

  wire planner_ready;
  wire event_take = evt_valid && evt_ready;

  // Dropped tags, until the tag comes back as a new event
  reg [3:0] dropped_reg;
  wire [3:0] drop_now = drop_valid ? (4'd1 << drop_tag) : 4'd0;
  wire [3:0] dropping = dropped_reg | drop_now;
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_reg <= 4'd0;
    end else begin
      for (t = 0; t < 4; t = t + 1) begin
        if (drop_valid && drop_tag == t[1:0]) begin
          dropped_reg[t] <= 1'b1;
        end else if (event_take && evt_tag == t[1:0]) begin
          dropped_reg[t] <= 1'b0;
        end
      end
    end
  end

  // Element table, one RAM per lane so that a group reads in one access
  wire elem_read;
  wire elem_word;
  wire [3:0] elem_group;
  wire elem_bank;
  wire [20*LANES-1:0] elem_data;

  wire table_mine = tbl_valid && (tbl_table == `DWD_TABLE_ELEMENT) && !tbl_addr[1];
  wire [8:0] table_element = tbl_addr[10:2];
  wire [LANE_W-1:0] table_lane = table_element[LANE_W-1:0];
  wire [GROUP_W-1:0] table_group = table_element[LANE_W+GROUP_W-1:LANE_W];
  reg table_busy_reg;
  reg [LANE_W-1:0] table_lane_reg;
  wire table_start = table_mine && !table_busy_reg && !elem_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_busy_reg <= 1'b0;
      tbl_ready      <= 1'b0;
    end else begin
      tbl_ready <= table_start;
      if (table_start) begin
        table_busy_reg <= 1'b1;
      end else if (tbl_ready) begin
        table_busy_reg <= 1'b0;
      end
    end
    if (table_start) begin
      table_lane_reg <= table_lane;
    end
  end

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_element
      wire [LANE_W-1:0] lane_id = j;
      wire table_hit = table_start && (table_lane == lane_id);

      dwd_ram_sp #(
          .WIDTH (20),
          .DEPTH (ELEMENT_DEPTH),
          .ADDR_W(ELEMENT_ADDR_W)
      ) u_element (
          .clk(clk),
          .en(elem_read || table_hit),
          .we(!elem_read && table_hit && tbl_write),
          .addr (elem_read ? {elem_bank, elem_group[GROUP_W-1:0], elem_word} :
                 {tbl_bank, table_group, tbl_addr[0]}),
          .wdata(tbl_wdata[19:0]),
          .rdata(elem_data[20*j+:20])
      );
    end
  endgenerate

  assign tbl_rdata = {12'd0, elem_data[20*table_lane_reg+:20]};

  // Planner
  wire [4:0] beam_index_wide;
  wire [25:0] scale;
  wire [191:0] event_constants;
  wire results_enable;
  wire issue_valid;
  wire [1:0] issue_kind;
  wire [1:0] issue_tag;
  wire [3:0] issue_lane;
  wire [SLOT_W-1:0] issue_slot;
  wire issue_hold;
  wire issue_last;
  wire issue_decide;
  wire [17*UNITS-1:0] issue_m;
  wire [UNITS-1:0] issue_present;
  wire [21*UNITS-1:0] issue_dx;
  wire [21*UNITS-1:0] issue_dz;
  wire [16*UNITS-1:0] issue_ds;
  wire [16*UNITS-1:0] issue_dc;
  wire [16*UNITS-1:0] issue_ks;
  wire [16*UNITS-1:0] issue_kc;
  wire hold_done;
  wire [1:0] hold_done_tag;
  wire signed [20:0] hold_done_samples;
  wire [4:0] slot_release;
  wire near_valid;
  wire [1:0] near_tag;
  wire [3:0] near_lane;
  wire [7*UNITS-1:0] near_codes;
  wire [1:0] issue_pass;
  wire [2*UNITS-1:0] issue_code;
  wire [31:0] issue_start_x;
  wire [31:0] issue_start_z;
  wire probe_valid;
  wire [1:0] probe_tag;
  wire probe_second;
  wire [1:0] probe_pass;
  wire [52*UNITS-1:0] probe_values;
  wire plan_valid;
  wire plan_ready;
  wire [33:0] plan_context;
  wire [4:0] plan_last_round;
  wire [7*PAIRS-1:0] plan_codes;
  wire [63:0] hold_values;
  wire [3:0] context_tags;
  wire [3:0] pool_tags;
  wire [3:0] queue_tags;
  wire [3:0] stepper_tags;
  wire [3:0] header_tags;
  wire [3:0] buffer_tags;
  wire [3:0] busy_tags = context_tags | pool_tags | queue_tags | stepper_tags | header_tags |
      buffer_tags;
  wire tag_busy = busy_tags[evt_tag];

  // A tag comes back only after its earlier work has left every stage
  assign evt_ready  = planner_ready && !tag_busy;
  assign beam_index = beam_index_wide[BEAM_W-1:0];

  dwd_block_planner #(
      .LANES (LANES),
      .UNITS (UNITS),
      .SLOT_W(SLOT_W)
  ) u_planner (
      .clk              (clk),
      .rst_n            (rst_n),
      .dropped          (dropped_reg),
      .evt_valid        (evt_valid && !tag_busy),
      .evt_ready        (planner_ready),
      .evt_tag          (evt_tag),
      .hdr_tag          (hdr_tag),
      .hdr_words        (hdr_words),
      .beam_req         (beam_req),
      .beam_tag         (beam_tag),
      .beam_index       (beam_index_wide),
      .beam_words       (beam_words),
      .elem_read        (elem_read),
      .elem_word        (elem_word),
      .elem_group       (elem_group),
      .elem_bank        (elem_bank),
      .elem_data        (elem_data),
      .scale            (scale),
      .event_constants  (event_constants),
      .results_enable   (results_enable),
      .issue_valid      (issue_valid),
      .issue_kind       (issue_kind),
      .issue_tag        (issue_tag),
      .issue_lane       (issue_lane),
      .issue_slot       (issue_slot),
      .issue_hold       (issue_hold),
      .issue_last       (issue_last),
      .issue_decide     (issue_decide),
      .issue_m          (issue_m),
      .issue_present    (issue_present),
      .issue_dx         (issue_dx),
      .issue_dz         (issue_dz),
      .issue_ds         (issue_ds),
      .issue_dc         (issue_dc),
      .issue_ks         (issue_ks),
      .issue_kc         (issue_kc),
      .issue_pass       (issue_pass),
      .issue_code       (issue_code),
      .issue_start_x    (issue_start_x),
      .issue_start_z    (issue_start_z),
      .probe_valid      (probe_valid),
      .probe_tag        (probe_tag),
      .probe_second     (probe_second),
      .probe_pass       (probe_pass),
      .probe_values     (probe_values),
      .hold_done        (hold_done),
      .hold_done_tag    (hold_done_tag),
      .hold_done_samples(hold_done_samples),
      .slot_release     (slot_release),
      .near_valid       (near_valid),
      .near_tag         (near_tag),
      .near_lane        (near_lane),
      .near_codes       (near_codes),
      .blk_valid        (plan_valid),
      .blk_ready        (plan_ready),
      .blk_context      (plan_context),
      .blk_last_round   (plan_last_round),
      .blk_codes        (plan_codes),
      .hold_values      (hold_values),
      .context_tags     (context_tags)
  );

  // Square-root pool, anchor store and converters
  wire round_done;
  localparam integer CONV_INFO_W = 13;
  wire [UNITS-1:0] conv_valid;
  wire [SLOT_W*UNITS-1:0] conv_start_slot;
  wire [SLOT_W*UNITS-1:0] conv_end_slot;
  wire [4*UNITS-1:0] conv_lane;
  wire [3*UNITS-1:0] conv_shift;
  wire [CONV_INFO_W*UNITS-1:0] conv_info;
  wire [UNITS-1:0] conv_out_valid;
  wire [CONV_INFO_W*UNITS-1:0] conv_out_info;
  wire [274*UNITS-1:0] conv_out_diffs;

  dwd_sqrt_pool #(
      .LANES      (LANES),
      .UNITS      (UNITS),
      .SLOT_W     (SLOT_W),
      .CONV_INFO_W(CONV_INFO_W)
  ) u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .scale            (scale),
      .event_constants  (event_constants),
      .results_enable   (results_enable),
      .dropped          (dropped_reg),
      .issue_valid      (issue_valid),
      .issue_kind       (issue_kind),
      .issue_tag        (issue_tag),
      .issue_lane       (issue_lane),
      .issue_slot       (issue_slot),
      .issue_hold       (issue_hold),
      .issue_last       (issue_last),
      .issue_decide     (issue_decide),
      .issue_m          (issue_m),
      .issue_present    (issue_present),
      .issue_dx         (issue_dx),
      .issue_dz         (issue_dz),
      .issue_ds         (issue_ds),
      .issue_dc         (issue_dc),
      .issue_ks         (issue_ks),
      .issue_kc         (issue_kc),
      .issue_pass       (issue_pass),
      .issue_code       (issue_code),
      .issue_start_x    (issue_start_x),
      .issue_start_z    (issue_start_z),
      .in_flight        (pool_tags),
      .round_done       (round_done),
      .hold_done        (hold_done),
      .hold_done_tag    (hold_done_tag),
      .hold_done_samples(hold_done_samples),
      .near_valid       (near_valid),
      .near_tag         (near_tag),
      .near_lane        (near_lane),
      .near_codes       (near_codes),
      .probe_valid      (probe_valid),
      .probe_tag        (probe_tag),
      .probe_second     (probe_second),
      .probe_pass       (probe_pass),
      .probe_values     (probe_values),
      .conv_valid       (conv_valid),
      .conv_start_slot  (conv_start_slot),
      .conv_end_slot    (conv_end_slot),
      .conv_lane        (conv_lane),
      .conv_shift       (conv_shift),
      .conv_info        (conv_info),
      .conv_out_valid   (conv_out_valid),
      .conv_out_info    (conv_out_info),
      .conv_out_diffs   (conv_out_diffs)
  );

  // Blocks planned ahead of the steppers
  wire block_valid;
  wire block_ready;
  localparam integer BLOCK_CONTEXT_W = 34;
  localparam integer BLOCK_ROUND_W = 5;
  localparam integer BLOCK_CODES_W = 7 * PAIRS;
  localparam integer BLOCK_ROUND_LSB = BLOCK_CONTEXT_W;
  localparam integer BLOCK_CODES_LSB = BLOCK_ROUND_LSB + BLOCK_ROUND_W;
  localparam integer BLOCK_W = BLOCK_CODES_LSB + BLOCK_CODES_W;
  wire [BLOCK_W-1:0] block_data;

  dwd_fifo #(
      .WIDTH  (BLOCK_W),
      .DEPTH  (4),
      .LEVEL_W(3)
  ) u_block_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(plan_valid),
      .s_ready(plan_ready),
      .s_data ({plan_codes, plan_last_round, plan_context}),
      .m_valid(block_valid),
      .m_ready(block_ready),
      .m_data (block_data),
      .level  ()
  );

  // Steppers
  wire buffer_space;
  wire header_space;
  wire issue_emit;
  wire issue_header;
  wire out_valid;
  wire [DELAY_W-1:0] out_delay;
  wire out_last;
  wire out_header;
  wire [33:0] out_context;
  wire [15:0] out_hold;

  dwd_delay_stepper #(
      .LANES (LANES),
      .UNITS (UNITS),
      .SLOT_W(SLOT_W),
      .INFO_W(CONV_INFO_W)
  ) u_stepper (
      .clk            (clk),
      .rst_n          (rst_n),
      .dropped        (dropped_reg),
      .blk_valid      (block_valid),
      .blk_ready      (block_ready),
      .blk_context    (block_data[BLOCK_CONTEXT_W-1:0]),
      .blk_last_round (block_data[BLOCK_ROUND_LSB+:BLOCK_ROUND_W]),
      .blk_codes      (block_data[BLOCK_CODES_LSB+:BLOCK_CODES_W]),
      .hold_values    (hold_values),
      .round_done     (round_done),
      .slot_release   (slot_release),
      .conv_valid     (conv_valid),
      .conv_start_slot(conv_start_slot),
      .conv_end_slot  (conv_end_slot),
      .conv_lane      (conv_lane),
      .conv_shift     (conv_shift),
      .conv_info      (conv_info),
      .conv_out_valid (conv_out_valid),
      .conv_out_info  (conv_out_info),
      .conv_out_diffs (conv_out_diffs),
      .buffer_space   (buffer_space),
      .header_space   (header_space),
      .issue_emit     (issue_emit),
      .issue_header   (issue_header),
      .out_valid      (out_valid),
      .out_delay      (out_delay),
      .out_last       (out_last),
      .out_header     (out_header),
      .out_context    (out_context),
      .out_hold       (out_hold),
      .tag_busy       (stepper_tags)
  );

  // Blocks of every tag in the block queue
  reg  [2:0] queue_blocks_reg                        [0:3];
  wire       plan_push = plan_valid && plan_ready;
  wire       block_take = block_valid && block_ready;
  wire [1:0] block_tag = block_data[1:0];
  wire [1:0] out_tag = out_context[1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < 4; t = t + 1) begin
        queue_blocks_reg[t] <= 3'd0;
      end
    end else begin
      for (t = 0; t < 4; t = t + 1) begin
        queue_blocks_reg[t] <= queue_blocks_reg[t] +
            {2'd0, plan_push && plan_context[1:0] == t[1:0]} -
            {2'd0, block_take && block_tag == t[1:0]};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_block_tags
      assign queue_tags[g] = (queue_blocks_reg[g] != 3'd0);
    end
  endgenerate

  // Delay buffer of two blocks. Room is reserved when an output is issued, so
  // the stepper pipeline never has to stop. The outputs of a tag form one run
  // in the buffer, because blocks leave the steppers in order and a tag is
  // taken again only after its run is gone. A drop discards the run at once.
  // Outputs of the tag still in the stepper pipeline are not written, and the
  // read pointer jumps over the run as soon as it reaches it.
  reg  [      COUNT_W-1:0] reserved_reg;
  reg  [      COUNT_W-1:0] filled_reg;
  reg  [BUFFER_ADDR_W-1:0] write_ptr_reg;
  reg  [BUFFER_ADDR_W-1:0] read_ptr_reg;
  reg                      fc_valid_reg;
  reg  [BUFFER_ADDR_W-1:0] run_start_reg                                       [0:3];
  reg  [      COUNT_W-1:0] run_count_reg                                       [0:3];
  wire [      DELAY_W+2:0] buffer_data;
  wire [              1:0] beat_tag = buffer_data[DELAY_W+2-:2];
  wire                     beat_dropped = dropped_reg[beat_tag];
  wire                     fc_pop = fc_valid_reg && (fc_ready || beat_dropped);
  wire                     buffer_write = out_valid && !dropping[out_tag];
  wire                     dead_write = out_valid && dropping[out_tag];

  // Run at the read pointer
  reg  [              3:0] head_run;
  reg  [              1:0] head_tag;

  always @* begin
    head_tag = 2'd0;
    for (t = 0; t < 4; t = t + 1) begin
      head_run[t] = (run_count_reg[t] != {COUNT_W{1'b0}}) && (run_start_reg[t] == read_ptr_reg);
      if (head_run[t]) begin
        head_tag = t[1:0];
      end
    end
  end

  wire run_skip = (head_run & dropped_reg) != 4'd0;
  wire [COUNT_W-1:0] skip_count = run_skip ? run_count_reg[head_tag] : {COUNT_W{1'b0}};
  wire buffer_read = (filled_reg != {COUNT_W{1'b0}}) && (!fc_valid_reg || fc_pop) && !run_skip;

  assign buffer_space = (reserved_reg != BUFFER_DEPTH[COUNT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg  <= {COUNT_W{1'b0}};
      filled_reg    <= {COUNT_W{1'b0}};
      write_ptr_reg <= {BUFFER_ADDR_W{1'b0}};
      read_ptr_reg  <= {BUFFER_ADDR_W{1'b0}};
      fc_valid_reg  <= 1'b0;
      for (t = 0; t < 4; t = t + 1) begin
        run_count_reg[t] <= {COUNT_W{1'b0}};
      end
    end else begin
      reserved_reg <= reserved_reg + {{BUFFER_ADDR_W{1'b0}}, issue_emit} - {{BUFFER_ADDR_W{1'b0}}, fc_pop} - {{BUFFER_ADDR_W{1'b0}}, dead_write} -
          skip_count;
      filled_reg <= filled_reg + {{BUFFER_ADDR_W{1'b0}}, buffer_write} - {{BUFFER_ADDR_W{1'b0}}, buffer_read} - skip_count;
      if (buffer_write) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      read_ptr_reg <= read_ptr_reg + skip_count[BUFFER_ADDR_W-1:0] + {{(BUFFER_ADDR_W - 1){1'b0}}, buffer_read};
      if (buffer_read) begin
        fc_valid_reg <= 1'b1;
      end else if (fc_pop) begin
        fc_valid_reg <= 1'b0;
      end
      for (t = 0; t < 4; t = t + 1) begin
        if (run_skip && head_tag == t[1:0]) begin
          run_count_reg[t] <= {COUNT_W{1'b0}};
        end else begin
          run_count_reg[t] <= run_count_reg[t] + {{BUFFER_ADDR_W{1'b0}}, buffer_write && out_tag == t[1:0]} -
              {{BUFFER_ADDR_W{1'b0}}, buffer_read && head_tag == t[1:0]};
        end
      end
    end
    for (t = 0; t < 4; t = t + 1) begin
      if (buffer_read && head_tag == t[1:0]) begin
        run_start_reg[t] <= run_start_reg[t] + 1'b1;
      end else if (buffer_write && out_tag == t[1:0] && run_count_reg[t] == {COUNT_W{1'b0}}) begin
        run_start_reg[t] <= write_ptr_reg;
      end
    end
  end

  dwd_ram_1r1w #(
      .WIDTH (DELAY_W + 3),
      .DEPTH (BUFFER_DEPTH),
      .ADDR_W(BUFFER_ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (buffer_read),
      .rd_addr(read_ptr_reg),
      .rd_data(buffer_data),
      .wr_en  (buffer_write),
      .wr_addr(write_ptr_reg),
      .wr_data({out_context[1:0], out_last, out_delay})
  );

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_buffer_tags
      assign buffer_tags[g] = (run_count_reg[g] != {COUNT_W{1'b0}}) || (fc_valid_reg && beat_tag == g);
    end
  endgenerate

  assign fc_valid = fc_valid_reg && !beat_dropped;
  assign fc_delay = buffer_data[DELAY_W-1:0];
  assign fc_last  = buffer_data[DELAY_W];
  assign fc_tag   = beat_tag;

  // Block headers. Room counts the headers on their way through the stepper
  // pipeline.
  reg  [           1:0] header_flight_reg;
  wire [HEADER_PTR_W:0] header_level;
  wire [  HEADER_W-1:0] header_data;

  assign header_space = ({{(HEADER_PTR_W - 1) {1'b0}}, header_flight_reg} + header_level) <
      HEADER_DEPTH[HEADER_PTR_W:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      header_flight_reg <= 2'd0;
    end else begin
      header_flight_reg <= header_flight_reg + {1'b0, issue_header} - {1'b0, out_header};
    end
  end

  dwd_tag_fifo #(
      .WIDTH(HEADER_W),
      .DEPTH(HEADER_DEPTH),
      .PTR_W(HEADER_PTR_W)
  ) u_header_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .dropped   (dropped_reg),
      .drop_valid(drop_valid),
      .drop_tag  (drop_tag),
      .s_valid   (out_header),
      .s_ready   (),
      .s_tag     (out_tag),
      .s_data    ({out_hold, out_delay, out_context}),
      .m_valid   (fb_valid),
      .m_ready   (fb_ready),
      .m_tag     (),
      .m_data    (header_data),
      .level     (header_level),
      .held      (header_tags)
  );

  assign fb_context     = header_data[33:0];
  assign fb_first_delay = header_data[34+:DELAY_W];
  assign fb_hold_sample = header_data[HEADER_W-1-:16];

endmodule
