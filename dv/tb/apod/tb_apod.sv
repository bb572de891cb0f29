// Apodization generator testbench against the vectors of the bit-exact model
`timescale 1ns / 1ps
`include "dwd_defs.vh"

module tb_apod;

  parameter integer LANES = 16;
  parameter integer UNITS = 8;

  localparam integer PAIRS = LANES * UNITS;
  localparam integer CHANNELS = (LANES == 16) ? 256 : 64;
  localparam integer BEAM_W = (UNITS == 8) ? 5 : 4;
  localparam integer EVENTS_MAX = 128;
  localparam integer BLOCKS_MAX = 1024;
  localparam integer OUTPUTS_MAX = 8192;
  localparam integer EVENT_CYCLES_MAX = 40000;
  localparam integer HEADER_WORDS = 24;

  localparam integer ACTION_RUN = 0;
  localparam integer ACTION_DROP = 1;
  localparam integer ACTION_RESET = 2;
  localparam integer ACTION_STRAY = 3;
  localparam integer ACTION_REUSE = 4;
  localparam integer ACTION_REUSE_HEADER = 5;
  localparam integer ACTION_REUSE_WALK = 6;
  localparam integer ACTION_REUSE_WALK_END = 7;
  localparam integer ACTION_DROP_WALK_HELD = 8;
  localparam integer ACTION_RESET_WALK = 9;

  // After a drop whose tag the next event takes again, evt_ready_apod must be
  // back within 26 cycles of the drop. The reuse and reuse_header events must
  // also be taken within 32 cycles of their offer, which leaves a few cycles
  // for focus readiness. The sweeps offer so many events that random focus
  // readiness alone would miss that bound now and then, so they check the
  // ready only.
  localparam integer REUSE_READY_MAX = 26;
  localparam integer REUSE_WAIT_MAX = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Ports
  logic evt_valid = 1'b0;
  logic [1:0] evt_tag = 2'd0;
  logic evt_ready_focus = 1'b0;
  logic evt_ready_apod;
  logic [1:0] hdr_tag;
  logic [767:0] hdr_data;
  logic beam_rd_en;
  logic [1:0] beam_rd_tag;
  logic [BEAM_W-1:0] beam_rd_beam;
  logic [159:0] beam_rd_data;
  logic tbl_valid = 1'b0;
  logic [2:0] tbl_table = 3'd0;
  logic tbl_bank = 1'b0;
  logic [10:0] tbl_addr = 11'd0;
  logic tbl_write = 1'b0;
  logic [31:0] tbl_wdata = 32'd0;
  logic tbl_ready;
  logic [31:0] tbl_rdata;
  logic drop_valid = 1'b0;
  logic [1:0] drop_tag = 2'd0;
  logic ab_valid;
  logic ab_ready = 1'b0;
  logic [33:0] ab_context;
  logic [PAIRS-1:0] ab_active;
  logic ac_valid;
  logic ac_ready = 1'b0;
  logic [16*PAIRS-1:0] ac_weight;
  logic [PAIRS-1:0] ac_zero;
  logic ac_last;
  logic [16*UNITS-1:0] ac_tx_weight;

  dwd_apod #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .evt_valid      (evt_valid),
      .evt_tag        (evt_tag),
      .evt_ready_focus(evt_ready_focus),
      .evt_ready_apod (evt_ready_apod),
      .hdr_tag        (hdr_tag),
      .hdr_data       (hdr_data),
      .beam_rd_en     (beam_rd_en),
      .beam_rd_tag    (beam_rd_tag),
      .beam_rd_beam   (beam_rd_beam),
      .beam_rd_data   (beam_rd_data),
      .tbl_valid      (tbl_valid),
      .tbl_table      (tbl_table),
      .tbl_bank       (tbl_bank),
      .tbl_addr       (tbl_addr),
      .tbl_write      (tbl_write),
      .tbl_wdata      (tbl_wdata),
      .tbl_ready_apod (tbl_ready),
      .tbl_rdata_apod (tbl_rdata),
      .drop_valid     (drop_valid),
      .drop_tag       (drop_tag),
      .ab_valid       (ab_valid),
      .ab_ready       (ab_ready),
      .ab_context     (ab_context),
      .ab_active      (ab_active),
      .ac_valid       (ac_valid),
      .ac_ready       (ac_ready),
      .ac_weight      (ac_weight),
      .ac_zero        (ac_zero),
      .ac_last        (ac_last),
      .ac_tx_weight   (ac_tx_weight)
  );

  // Event table of the sequencer, per tag
  logic [31:0] header_of_tag[0:3][0:HEADER_WORDS-1];
  logic [31:0] beams_of_tag[0:3][0:8*32-1];

  always_comb begin
    for (int word = 0; word < HEADER_WORDS; word++) begin
      hdr_data[word*32+:32] = header_of_tag[hdr_tag][word];
    end
  end

  always_ff @(posedge clk) begin
    if (beam_rd_en) begin
      for (int word = 0; word < 5; word++) begin
        beam_rd_data[word*32+:32] <= beams_of_tag[beam_rd_tag][beam_rd_beam*8+word];
      end
    end
  end

  // Vectors, two events at a time, since the weights of one event can still
  // stream while the next is planned
  string dir;
  integer plan[0:4*EVENTS_MAX-1];
  integer events;
  logic [31:0] header[0:HEADER_WORDS-1];
  logic [31:0] beams[0:8*32-1];
  logic [31:0] elements[0:4*CHANNELS-1];
  logic [15:0] window[0:255];
  logic [15:0] tx_window[0:255];
  logic [33:0] contexts[0:2][0:BLOCKS_MAX-1];
  logic [PAIRS-1:0] masks[0:2][0:BLOCKS_MAX-1];
  logic [16*PAIRS-1:0] weights[0:2][0:OUTPUTS_MAX-1];
  logic [33:0] context_file[0:BLOCKS_MAX-1];
  logic [PAIRS-1:0] mask_file[0:BLOCKS_MAX-1];
  logic [16*PAIRS-1:0] weight_file[0:OUTPUTS_MAX-1];
  logic [16*UNITS-1:0] tx_weights[0:2][0:OUTPUTS_MAX-1];
  logic [16*UNITS-1:0] tx_weight_file[0:OUTPUTS_MAX-1];
  integer blocks_expected[0:2];
  integer outputs_expected[0:2];
  logic [1:0] tag_of_slot[0:2];
  logic bank_of_event[0:EVENTS_MAX-1];

  // Events whose vectors are held at once, three with +vector_slots=3 so that
  // an event can be offered while the two before it are still in flight
  integer vector_slots = 2;

  initial void'($value$plusargs("vector_slots=%d", vector_slots));
  integer errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  task automatic read_event(input integer number);
    string  event_dir;
    integer slot;
    integer tx_file;
    slot = number % vector_slots;
    event_dir = $sformatf("%s/event%0d", dir, number);
    for (int block = 0; block < BLOCKS_MAX; block++) context_file[block] = 'x;
    for (int word = 0; word < HEADER_WORDS; word++) header[word] = 32'd0;
    for (int entry = 0; entry < 256; entry++) tx_window[entry] = 'x;
    for (int output_number = 0; output_number < OUTPUTS_MAX; output_number++)
      tx_weight_file[output_number] = 'x;
    $readmemh({event_dir, "/header.hex"}, header);
    $readmemh({event_dir, "/beams.hex"}, beams);
    $readmemh({event_dir, "/elements.hex"}, elements);
    $readmemh({event_dir, "/window.hex"}, window);
    $readmemh({event_dir, "/contexts.hex"}, context_file);
    $readmemh({event_dir, "/masks.hex"}, mask_file);
    $readmemh({event_dir, "/weights.hex"}, weight_file);
    $readmemh({event_dir, "/tx_weights.hex"}, tx_weight_file);
    // Only model 3 events bring a transmit window
    tx_file = $fopen({event_dir, "/tx_window.hex"}, "r");
    if (tx_file != 0) begin
      $fclose(tx_file);
      $readmemh({event_dir, "/tx_window.hex"}, tx_window);
    end
    blocks_expected[slot]  = 0;
    outputs_expected[slot] = 0;
    while (blocks_expected[slot] < BLOCKS_MAX && !$isunknown(
        context_file[blocks_expected[slot]]
    )) begin
      contexts[slot][blocks_expected[slot]] = context_file[blocks_expected[slot]];
      masks[slot][blocks_expected[slot]] = mask_file[blocks_expected[slot]];
      outputs_expected[slot] += context_file[blocks_expected[slot]][22:16];
      blocks_expected[slot]++;
    end
    for (int output_number = 0; output_number < outputs_expected[slot]; output_number++) begin
      weights[slot][output_number] = weight_file[output_number];
      tx_weights[slot][output_number] = tx_weight_file[output_number];
      if ($isunknown(tx_weight_file[output_number]))
        $fatal(1, "%s: no transmit weight for output %0d", event_dir, output_number);
    end
    if (blocks_expected[slot] == 0) $fatal(1, "no blocks in %s", event_dir);
  endtask

  // Table bus, one access at a time like the register file
  task automatic table_access(input logic [2:0] table_code, input logic bank, input integer address,
                              input logic write, input logic [31:0] data, input logic answered,
                              output logic [31:0] read_data);
    integer waited;
    @(negedge clk);
    tbl_valid = 1'b1;
    tbl_table = table_code;
    tbl_bank = bank;
    tbl_addr = address[10:0];
    tbl_write = write;
    tbl_wdata = data;
    waited = 0;
    if (answered) begin
      @(posedge clk);
      while (!tbl_ready && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (!tbl_ready) fail($sformatf("table %0d address %0d never answered", table_code, address));
      read_data = tbl_rdata;
    end else begin
      // Element words 0 and 1 belong to the focusing generator
      repeat (3) begin
        @(posedge clk);
        if (tbl_ready) fail($sformatf("apod answered element word %0d", address % 4));
      end
      read_data = 32'd0;
    end
    @(negedge clk);
    tbl_valid = 1'b0;
  endtask

  // What each table bank holds, so an event with the same tables can be
  // offered without a reload
  logic [31:0] loaded_elements[0:1][0:4*CHANNELS-1];
  logic [15:0] loaded_window[0:1][0:255];
  logic [15:0] loaded_tx_window[0:1][0:255];
  bit loaded[0:1] = '{1'b0, 1'b0};

  function automatic bit tables_loaded(input logic bank);
    tables_loaded = loaded[bank];
    for (int word = 0; word < 4 * CHANNELS; word++) begin
      if (loaded_elements[bank][word] !== elements[word]) tables_loaded = 1'b0;
    end
    for (int entry = 0; entry < 256; entry++) begin
      if (loaded_window[bank][entry] !== window[entry]) tables_loaded = 1'b0;
      if (!$isunknown(tx_window[entry]) && loaded_tx_window[bank][entry] !== tx_window[entry])
        tables_loaded = 1'b0;
    end
  endfunction

  task automatic load_tables(input logic bank, input integer channels);
    logic [31:0] unused;
    logic [31:0] data;
    for (int element = 0; element < channels; element++) begin
      for (int word = 0; word < 4; word++) begin
        table_access(`DWD_TABLE_ELEMENT, bank, 4 * element + word, 1'b1, elements[4*element+word],
                     word >= 2, unused);
      end
    end
    for (int entry = 0; entry < 256; entry++) begin
      table_access(`DWD_TABLE_WINDOW, bank, entry, 1'b1, {16'hdead, window[entry]}, 1'b1, unused);
    end

    if (!$isunknown(tx_window[0])) begin
      for (int entry = 0; entry < 256; entry++) begin
        table_access(`DWD_TABLE_TX_WINDOW, bank, entry, 1'b1, {16'hbeef, tx_window[entry]}, 1'b1,
                     unused);
        loaded_tx_window[bank][entry] = tx_window[entry];
      end
    end

    for (int word = 0; word < 4 * CHANNELS; word++) loaded_elements[bank][word] = elements[word];
    for (int entry = 0; entry < 256; entry++) loaded_window[bank][entry] = window[entry];
    loaded[bank] = 1'b1;

    // Read back the stored bits
    table_access(`DWD_TABLE_ELEMENT, bank, 4 * 3 + 2, 1'b0, 32'd0, 1'b1, data);
    if (data !== {12'd0, elements[14][19:0]}) fail($sformatf("element word 2 read back %h", data));
    table_access(`DWD_TABLE_ELEMENT, bank, 4 * 5 + 3, 1'b0, 32'd0, 1'b1, data);
    if (data !== elements[23]) fail($sformatf("element word 3 read back %h", data));
    table_access(`DWD_TABLE_WINDOW, bank, 77, 1'b0, 32'd0, 1'b1, data);
    if (data !== {16'd0, window[77]}) fail($sformatf("window read back %h", data));
    // Every entry of table 6, while the event before may read the other bank
    if (!$isunknown(tx_window[0])) begin
      for (int entry = 0; entry < 256; entry++) begin
        table_access(`DWD_TABLE_TX_WINDOW, bank, entry, 1'b0, 32'd0, 1'b1, data);
        if (data !== {16'd0, tx_window[entry]})
          fail($sformatf("transmit window entry %0d read back %h", entry, data));
      end
    end
  endtask

  // Random back pressure and focus readiness
  integer header_ready_percent = 100;
  integer weight_ready_percent = 100;

  always @(negedge clk) begin
    ab_ready <= $urandom_range(99) < header_ready_percent;
    ac_ready <= $urandom_range(99) < weight_ready_percent;
    evt_ready_focus <= $urandom_range(99) < 60;
  end

  // Events in flight, oldest first. Headers and beats are each checked in
  // order against the first event that still owes them.
  integer pending[$];
  integer blocks_seen[0:EVENTS_MAX-1];
  integer outputs_seen[0:EVENTS_MAX-1];
  integer block_beats[0:EVENTS_MAX-1];
  integer beat_block[0:EVENTS_MAX-1];

  // Pace of events planned without back pressure: the cycle the event was
  // taken, its first weight, and the cycles in which a weight was wanted but
  // none was offered, in full and in short blocks. Only cycles without back
  // pressure on either stream are counted, since header back pressure alone
  // can hold the planner. Any such cycle after the event's first weight fails.
  longint cycle = 0;
  bit unpressed[0:EVENTS_MAX-1];
  longint taken_cycle[0:EVENTS_MAX-1];
  longint first_cycle[0:EVENTS_MAX-1];
  integer full_idle[0:EVENTS_MAX-1];
  integer short_idle[0:EVENTS_MAX-1];
  longint last_weight_cycle = 0;
  bit last_weight_full = 1'b0;
  longint previous_last[0:EVENTS_MAX-1];
  bit previous_full[0:EVENTS_MAX-1];

  // An event taken this long before the previous one's last weight, after a
  // full block, must follow it without a gap
  localparam integer GAP_LEAD = 256;

  function automatic integer header_owner();
    header_owner = -1;
    foreach (pending[entry]) begin
      if (header_owner < 0 && blocks_seen[pending[entry]] < blocks_expected[pending[entry]%vector_slots]) begin
        header_owner = pending[entry];
      end
    end
  endfunction

  function automatic integer beat_owner();
    beat_owner = -1;
    foreach (pending[entry]) begin
      if (beat_owner < 0 && outputs_seen[pending[entry]] < outputs_expected[pending[entry]%vector_slots]) begin
        beat_owner = pending[entry];
      end
    end
  endfunction

  function automatic logic in_flight(input integer number);
    in_flight = 1'b0;
    foreach (pending[entry]) if (pending[entry] == number) in_flight = 1'b1;
  endfunction

  task automatic retire(input integer number);
    for (int entry = pending.size() - 1; entry >= 0; entry--) begin
      if (pending[entry] == number) pending.delete(entry);
    end
  endtask

  always @(posedge clk) begin
    integer owner;
    integer slot;
    integer block;
    integer index;
    logic [33:0] expected_context;
    logic [15:0] expected_weight;

    cycle++;

    // Headers
    owner = header_owner();
    if (rst_n && ab_valid && owner < 0) fail("header offered with no block owed");
    if (rst_n && ab_valid && ab_ready && owner >= 0) begin
      slot = owner % vector_slots;
      block = blocks_seen[owner];
      expected_context = contexts[slot][block] | {32'd0, tag_of_slot[slot]};
      if (ab_context !== expected_context) begin
        fail(
            $sformatf(
            "event %0d block %0d context %h expected %h", owner, block, ab_context, expected_context
            ));
      end
      if (ab_active !== masks[slot][block]) begin
        fail($sformatf(
             "event %0d block %0d mask %h expected %h", owner, block, ab_active, masks[slot][block]
             ));
      end
      blocks_seen[owner]++;
    end

    // Weights
    owner = beat_owner();
    if (rst_n && ac_valid && owner < 0) fail("weights offered with no output owed");
    if (rst_n && !ac_valid && ac_ready && owner >= 0 && outputs_seen[owner] > 0 &&
        header_ready_percent == 100 && weight_ready_percent == 100) begin
      if (contexts[owner%vector_slots][beat_block[owner]][22:16] == 7'd64) full_idle[owner]++;
      else short_idle[owner]++;
    end
    if (rst_n && ac_valid && ac_ready && owner >= 0) begin
      slot  = owner % vector_slots;
      index = outputs_seen[owner];
      block = beat_block[owner];
      for (int pair = 0; pair < PAIRS; pair++) begin
        expected_weight = weights[slot][index][16*pair+:16];
        if (ac_weight[16*pair+:16] !== expected_weight || ac_zero[pair] !== (expected_weight == 16'd0)) begin
          fail($sformatf(
               "event %0d output %0d pair %0d weight %0d zero %b expected %0d",
               owner,
               index,
               pair,
               ac_weight[16*pair+:16],
               ac_zero[pair],
               expected_weight
               ));
        end
      end
      if (ac_tx_weight !== tx_weights[slot][index]) begin
        fail($sformatf(
             "event %0d output %0d transmit weights %h expected %h",
             owner,
             index,
             ac_tx_weight,
             tx_weights[slot][index]
             ));
      end
      if (ac_last !== (block_beats[owner] == contexts[slot][block][22:16] - 1)) begin
        fail($sformatf(
             "event %0d output %0d last %b at index %0d of block %0d",
             owner,
             index,
             ac_last,
             block_beats[owner],
             block
             ));
      end
      if (index == 0) begin
        first_cycle[owner]   = cycle;
        previous_last[owner] = last_weight_cycle;
        previous_full[owner] = last_weight_full;
      end
      last_weight_cycle = cycle;
      last_weight_full  = contexts[slot][block][22:16] == 7'd64;
      outputs_seen[owner]++;
      if (block_beats[owner] == contexts[slot][block][22:16] - 1) begin
        block_beats[owner] = 0;
        beat_block[owner]++;
      end else begin
        block_beats[owner]++;
      end
    end

    // Events fully delivered
    foreach (pending[entry]) begin
      if (blocks_seen[pending[entry]] == blocks_expected[pending[entry]%vector_slots]
          && outputs_seen[pending[entry]] == outputs_expected[pending[entry]%vector_slots]) begin
        $display("event %0d: %0d blocks, %0d outputs checked", pending[entry],
                 blocks_seen[pending[entry]], outputs_seen[pending[entry]]);
        if (unpressed[pending[entry]]) begin
          $display(
              "event %0d pace: first weight %0d cycles after the event was taken, %0d idle cycles in full blocks, %0d in short blocks",
              pending[entry], first_cycle[pending[entry]] - taken_cycle[pending[entry]],
              full_idle[pending[entry]], short_idle[pending[entry]]);
          // An event taken while the previous one still streamed shows the
          // generator's own gap between events
          if (taken_cycle[pending[entry]] < previous_last[pending[entry]])
            $display(
                "event %0d pace: taken %0d cycles before the previous event's last weight, first weight %0d cycles after it",
                pending[entry],
                previous_last[pending[entry]] - taken_cycle[pending[entry]],
                first_cycle[pending[entry]] - previous_last[pending[entry]]
            );
          if (taken_cycle[pending[entry]] + GAP_LEAD <= previous_last[pending[entry]]
              && previous_full[pending[entry]]
              && first_cycle[pending[entry]] != previous_last[pending[entry]] + 1)
            fail($sformatf(
                 "event %0d: gap of %0d cycles after the previous event",
                 pending[entry],
                 first_cycle[pending[entry]] - previous_last[pending[entry]] - 1
                 ));
          if (full_idle[pending[entry]] != 0)
            fail($sformatf(
                 "event %0d: weights of full blocks came slower than one per cycle", pending[entry]
                 ));
          if (short_idle[pending[entry]] != 0)
            fail($sformatf(
                 "event %0d: weights of short blocks came slower than one per cycle", pending[entry]
                 ));
        end
        retire(pending[entry]);
        break;
      end
    end
  end

  task automatic wait_cycles_or_done(input integer number, input integer cycles);
    integer waited;
    waited = 0;
    while (waited < cycles && in_flight(
        number
    )) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic wait_retired(input integer number);
    integer waited;
    waited = 0;
    while (in_flight(
        number
    ) && waited < EVENT_CYCLES_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (in_flight(number)) $fatal(1, "event %0d timed out", number);
  endtask

  // Optional drop timed from a header: +overlap_event=E +overlap_delay=K
  // drops event E K cycles after its header, or event E-1 with
  // +overlap_previous
  integer overlap_event = -1;
  integer overlap_delay = 0;
  bit overlap_previous = 1'b0;

  // Cycle of the last drop whose tag the next event takes again
  longint reuse_drop_cycle = -1;
  bit reuse_wait_checked = 1'b0;
  bit keep_tables = 1'b0;

  initial keep_tables = $test$plusargs("keep_tables");

  initial begin
    void'($value$plusargs("overlap_event=%d", overlap_event));
    void'($value$plusargs("overlap_delay=%d", overlap_delay));
    overlap_previous = $test$plusargs("overlap_previous");
  end

  task automatic wait_header(input integer number, input logic [1:0] tag);
    integer waited;
    waited = 0;
    while (hdr_tag !== tag && waited < EVENT_CYCLES_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (hdr_tag !== tag) fail($sformatf("event %0d never read its header", number));
  endtask

  // Rows of the event whose header was read last
  function automatic integer event_rows();
    event_rows = ((header[2][13:0] + 64) / 64) * ((header[0][5:0] + UNITS - 1) / UNITS);
  endfunction

  // Beam table reads of the event's tag up to the last item of its row
  // rows - 1. A row reads each of its UNITS beams once per anchor. Returns at
  // the negative edge before the clock edge that takes that last read, so a
  // drop raised there lands in the same cycle.
  task automatic wait_row_end(input integer number, input logic [1:0] tag, input integer rows);
    integer reads;
    integer waited;
    reads  = 0;
    waited = 0;
    forever begin
      if (beam_rd_en && beam_rd_tag === tag) reads++;
      if (reads == 3 * UNITS * rows || waited >= EVENT_CYCLES_MAX || !in_flight(number)) break;
      @(negedge clk);
      waited++;
    end
    if (reads != 3 * UNITS * rows)
      $fatal(
          1,
          "event %0d made %0d of the %0d beam reads of its rows 0 to %0d",
          number,
          reads,
          3 * UNITS * rows,
          rows - 1
      );
  endtask

  // One drop, in the next cycle
  task automatic drop_event(input integer number, input logic [1:0] tag);
    drop_valid = 1'b1;
    drop_tag   = tag;
    retire(number);
    last_weight_full = 1'b0;
    @(negedge clk);
    drop_valid = 1'b0;
  endtask

  // Drop of an event at cycle offset at after its first row's last beam read,
  // while the next event is held behind it and takes the beam sets that the
  // drop frees
  task automatic drop_behind_held(input integer number, input logic [1:0] tag, input integer at);
    wait_row_end(number, tag, 1);
    repeat (at) @(negedge clk);
    if (!in_flight(number)) fail($sformatf("event %0d ended before its drop", number));
    if (!(number + 1 < events && taken_cycle[number+1] >= 0 && in_flight(number + 1)))
      fail($sformatf("event %0d dropped with no event held behind it", number));
    $display("event %0d dropped %0d cycles after the last beam read of row 0, event %0d held",
             number, at, number + 1);
    drop_event(number, tag);
  endtask

  // Offer one event, then drop, reset or go on as the plan says
  task automatic run_event(input integer number, input logic [1:0] tag, input integer action,
                           input integer at);
    integer waited;
    longint offer_cycle;
    longint ready_cycle;
    integer slot;
    integer rows;
    slot = number % vector_slots;
    tag_of_slot[slot] = tag;
    blocks_seen[number] = 0;
    outputs_seen[number] = 0;
    block_beats[number] = 0;
    beat_block[number] = 0;
    for (int word = 0; word < HEADER_WORDS; word++) header_of_tag[tag][word] = header[word];
    for (int word = 0; word < 8 * 32; word++) beams_of_tag[tag][word] = beams[word];

    @(negedge clk);
    pending.push_back(number);
    taken_cycle[number] = -1;
    offer_cycle = cycle;
    evt_valid = 1'b1;
    evt_tag = tag;
    waited = 0;
    ready_cycle = -1;
    do begin
      @(posedge clk);
      waited++;
      if (evt_ready_apod && ready_cycle < 0) ready_cycle = cycle;
    end while (!(evt_ready_apod && evt_ready_focus) && waited < EVENT_CYCLES_MAX);
    if (!(evt_ready_apod && evt_ready_focus)) $fatal(1, "event %0d never taken", number);
    taken_cycle[number] = cycle;
    if (reuse_drop_cycle >= 0) begin
      $display(
          "event %0d offered %0d cycles after the drop of the same tag, ready %0d and taken %0d cycles after the drop",
          number, offer_cycle - reuse_drop_cycle, ready_cycle - reuse_drop_cycle,
          cycle - reuse_drop_cycle);
      if (cycle - offer_cycle > REUSE_WAIT_MAX && reuse_wait_checked)
        fail($sformatf("event %0d waited %0d cycles for its tag", number, cycle - offer_cycle));
      if (ready_cycle - reuse_drop_cycle > REUSE_READY_MAX)
        fail($sformatf(
             "event %0d: apod ready %0d cycles after the drop of its tag",
             number,
             ready_cycle - reuse_drop_cycle
             ));
      reuse_drop_cycle = -1;
    end
    full_idle[number]  = 0;
    short_idle[number] = 0;
    unpressed[number]  = (header_ready_percent == 100) && (weight_ready_percent == 100);
    @(negedge clk);
    evt_valid = 1'b0;

    // Drops timed from the event's own header read, which can fall while the
    // pair side still works on the previous event
    if (action == ACTION_REUSE_HEADER) wait_header(number, tag);

    // Drops and resets timed from a row's last beam read
    if (action == ACTION_REUSE_WALK || action == ACTION_REUSE_WALK_END || action == ACTION_RESET_WALK)
    begin
      rows = action == ACTION_REUSE_WALK_END ? event_rows() : 1;
      wait_row_end(number, tag, rows);
      repeat (at) @(negedge clk);
      if (action != ACTION_RESET_WALK)
        $display(
            "event %0d dropped %0d cycles after the last beam read of row %0d", number, at, rows - 1
        );
    end

    // The next event is offered at once and the drop follows on its own
    if (action == ACTION_DROP_WALK_HELD) begin
      fork
        drop_behind_held(number, tag, at);
      join_none
    end

    case (action)
      ACTION_DROP, ACTION_REUSE, ACTION_REUSE_HEADER, ACTION_REUSE_WALK, ACTION_REUSE_WALK_END: begin
        if (action != ACTION_REUSE_WALK && action != ACTION_REUSE_WALK_END)
          wait_cycles_or_done(number, at);
        if (dut.pair_busy && dut.pair_tag !== tag)
          $display("event %0d dropped while the pair side works on the previous event", number);
        if (!in_flight(number)) fail($sformatf("event %0d ended before its drop", number));
        $display("event %0d dropped after %0d of %0d blocks, %0d of %0d outputs", number,
                 blocks_seen[number], blocks_expected[slot], outputs_seen[number],
                 outputs_expected[slot]);
        drop_event(number, tag);
        if (action != ACTION_DROP) begin
          reuse_drop_cycle   = cycle;
          reuse_wait_checked = action == ACTION_REUSE || action == ACTION_REUSE_HEADER;
        end
      end
      ACTION_RESET: begin
        wait_cycles_or_done(number, at);
        if (!in_flight(number)) fail($sformatf("event %0d ended before its reset", number));
        $display("event %0d reset after %0d of %0d blocks, %0d of %0d outputs", number,
                 blocks_seen[number], blocks_expected[slot], outputs_seen[number],
                 outputs_expected[slot]);
        rst_n = 1'b0;
        pending.delete();
        last_weight_full = 1'b0;
        repeat (2 + $urandom_range(3)) @(negedge clk);
        rst_n = 1'b1;
      end
      ACTION_RESET_WALK: begin
        // A reset of a single cycle, which is legal at any time
        if (!in_flight(number)) fail($sformatf("event %0d ended before its reset", number));
        $display("event %0d reset for one cycle %0d cycles after the last beam read of row 0",
                 number, at);
        rst_n = 1'b0;
        pending.delete();
        last_weight_full = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      ACTION_STRAY: begin
        // A drop of a tag that is not in flight must change nothing
        wait_cycles_or_done(number, at);
        if (!in_flight(number)) fail($sformatf("event %0d ended before the stray drop", number));
        drop_valid = 1'b1;
        drop_tag   = tag + 2'd2;
        @(negedge clk);
        drop_valid = 1'b0;
      end
      default: ;
    endcase

    // Drops timed from this event's header, which can fall while the pair
    // side still works on the previous event
    if (number == overlap_event) begin
      wait_header(number, tag);
      repeat (overlap_delay) @(negedge clk);
      if (overlap_previous) begin
        if (!in_flight(number - 1)) fail($sformatf("event %0d ended before its drop", number - 1));
        $display("event %0d dropped %0d cycles after the header of event %0d", number - 1,
                 overlap_delay, number);
        drop_tag = tag - 2'd1;
        retire(number - 1);
        last_weight_full = 1'b0;
      end else begin
        if (!in_flight(number)) fail($sformatf("event %0d ended before its drop", number));
        if (!in_flight(number - 1))
          fail($sformatf("event %0d ended before event %0d's drop", number - 1, number));
        $display("event %0d dropped %0d cycles after its header", number, overlap_delay);
        drop_tag = tag;
        retire(number);
        last_weight_full = 1'b0;
      end
      drop_valid = 1'b1;
      @(negedge clk);
      drop_valid = 1'b0;
    end
  endtask

  initial begin
    logic [1:0] tag;
    logic bank;
    integer action;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    for (int entry = 0; entry < 4 * EVENTS_MAX; entry++) plan[entry] = 'x;
    $readmemh({dir, "/plan.hex"}, plan);
    events = 0;
    while (events < EVENTS_MAX && !$isunknown(plan[4*events])) events++;
    if (events == 0) $fatal(1, "no events in %s/plan.hex", dir);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    tag   = 2'd0;
    for (int number = 0; number < events; number++) begin
      // The vector slot of the event that used it last must be free, and so
      // must the bank, from every event still in flight on it
      if (number >= vector_slots) wait_retired(number - vector_slots);
      read_event(number);
      bank = header[0][`DWD_CTL_BANK];
      bank_of_event[number] = bank;
      // The event after a drop that gives its tag back is offered at once, as
      // is any event with +keep_tables whose tables a bank already holds
      if (!((reuse_drop_cycle >= 0 || keep_tables) && tables_loaded(bank))) begin
        for (int earlier = number - vector_slots + 1; earlier < number; earlier++) begin
          if (earlier >= 0 && bank_of_event[earlier] == bank) wait_retired(earlier);
        end
        load_tables(bank, LANES * header[0][`DWD_CTL_GROUPS]);
      end
      header_ready_percent = plan[4*number+2];
      weight_ready_percent = plan[4*number+3];
      action = plan[4*number];
      run_event(number, tag, action, plan[4*number+1]);
      // A dropped tag can be handed out again at once
      if (!(action inside {ACTION_REUSE, ACTION_REUSE_HEADER, ACTION_REUSE_WALK, ACTION_REUSE_WALK_END}))
        tag = tag + 2'd1;
    end
    for (int number = events - 2; number < events; number++) if (number >= 0) wait_retired(number);

    // Nothing is left over
    repeat (50) @(negedge clk);
    if (!evt_ready_apod) fail("generator busy after the last event");
    if (errors != 0) $fatal(1, "apod testbench failed with %0d errors", errors);
    $display("apod testbench: %0d events, no mismatches", events);
    $finish;
  end

endmodule
