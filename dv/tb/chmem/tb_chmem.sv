// Ingest and channel memory against a behavioural model of both

`include "dwd_defs.vh"

module tb_chmem #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8,
    parameter integer EVENTS = 60
);

  `include "dwd_build.vh"

  localparam integer TAG_W = `DWD_TAG_W;
  localparam integer ANSWER_LATENCY = 3;
  localparam integer WAIT_LIMIT = 200000;
  localparam integer EDGE_EVENTS = 24;
  localparam integer COLLISION_ROUNDS = 40;
  localparam integer REUSE_ROUNDS = 12;
  localparam integer WAIT_ROUNDS = 3;
  localparam integer WAIT_ROLES = 7;
  localparam integer WAIT_OFFSET = 20;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // stimulus
  reg  [        16*LANES-1:0] s_axis_tdata = '0;
  reg  [         GROUP_W-1:0] s_axis_tuser = '0;
  reg                         s_axis_tvalid = 1'b0;
  reg                         tx_fire = 1'b0;
  reg                         cap_valid = 1'b0;
  reg                         cap_start = 1'b0;
  reg                         cap_drop = 1'b0;
  reg  [           TAG_W-1:0] cap_tag = '0;
  reg  [                15:0] cap_offset = '0;
  reg  [                15:0] cap_length = '0;
  reg  [                 4:0] cap_groups = '0;
  reg                         cap_bank = 1'b0;
  reg                         tbl_valid = 1'b0;
  reg  [                 2:0] tbl_table = '0;
  reg                         tbl_bank = 1'b0;
  reg  [`DWD_TABLE_ADDR_W-1:0] tbl_addr = '0;
  reg                         tbl_write = 1'b0;
  reg  [                31:0] tbl_wdata = '0;
  reg  [           LANES-1:0] rq_valid = '0;
  reg  [     TAG_W*LANES-1:0] rq_tag = '0;
  reg  [   GROUP_W*LANES-1:0] rq_group = '0;
  reg  [        16*LANES-1:0] rq_word = '0;

  // outputs
  wire                        tbl_ready_ingest;
  wire [                31:0] tbl_rdata_ingest;
  wire                        wr_valid;
  wire [         GROUP_W-1:0] wr_group;
  wire [                 8:0] wr_slot;
  wire [           TAG_W-1:0] wr_tag;
  wire [        64*LANES-1:0] wr_data;
  wire                        cap_begin;
  wire                        cap_end;
  wire [           TAG_W-1:0] cap_report_tag;
  wire [                 4:0] cap_report_groups;
  wire [                15:0] cap_end_samples;
  wire                        cap_end_early;
  wire                        cap_framing;
  wire                        framing_beat;
  wire [           LANES-1:0] rq_ready;
  wire [           LANES-1:0] rs_valid;
  wire [        64*LANES-1:0] rs_data;
  wire [         2*LANES-1:0] rs_status;
  wire [                15:0] landed_samples;
  wire [           TAG_W-1:0] landed_tag;
  wire [      `DWD_EVENTS-1:0] capture_open;

  dwd_ingest #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tvalid    (s_axis_tvalid),
      .tx_fire          (tx_fire),
      .cap_valid        (cap_valid),
      .cap_start        (cap_start),
      .cap_drop         (cap_drop),
      .cap_tag          (cap_tag),
      .cap_offset       (cap_offset),
      .cap_length       (cap_length),
      .cap_groups       (cap_groups),
      .cap_bank         (cap_bank),
      .tbl_valid        (tbl_valid),
      .tbl_table        (tbl_table),
      .tbl_bank         (tbl_bank),
      .tbl_addr         (tbl_addr),
      .tbl_write        (tbl_write),
      .tbl_wdata        (tbl_wdata),
      .tbl_ready_ingest (tbl_ready_ingest),
      .tbl_rdata_ingest (tbl_rdata_ingest),
      .wr_valid         (wr_valid),
      .wr_group         (wr_group),
      .wr_slot          (wr_slot),
      .wr_tag           (wr_tag),
      .wr_data          (wr_data),
      .cap_begin        (cap_begin),
      .cap_end          (cap_end),
      .cap_report_tag   (cap_report_tag),
      .cap_report_groups(cap_report_groups),
      .cap_end_samples  (cap_end_samples),
      .cap_end_early    (cap_end_early),
      .cap_framing      (cap_framing),
      .framing_beat     (framing_beat)
  );

  dwd_chmem #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_chmem (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_valid         (wr_valid),
      .wr_group         (wr_group),
      .wr_slot          (wr_slot),
      .wr_tag           (wr_tag),
      .wr_data          (wr_data),
      .cap_valid        (cap_valid),
      .cap_start        (cap_start),
      .cap_tag          (cap_tag),
      .cap_begin        (cap_begin),
      .cap_end          (cap_end),
      .cap_report_tag   (cap_report_tag),
      .cap_report_groups(cap_report_groups),
      .cap_end_samples  (cap_end_samples),
      .rq_valid         (rq_valid),
      .rq_ready         (rq_ready),
      .rq_tag           (rq_tag),
      .rq_group         (rq_group),
      .rq_word          (rq_word),
      .rs_valid         (rs_valid),
      .rs_data          (rs_data),
      .rs_status        (rs_status),
      .landed_samples   (landed_samples),
      .landed_tag       (landed_tag),
      .capture_open     (capture_open)
  );

  // ---------------------------------------------------------------------------
  // model state

  int errors = 0;
  longint cycle = 0;

  int trim_offset[2][CHANNELS_MAX];
  int trim_gain[2][CHANNELS_MAX];
  bit mute[2][CHANNELS_MAX];
  int saturations[CHANNELS_MAX];
  int framing_total = 0;
  int framing_seen = 0;

  // captures in start order
  int cap_count = 0;
  int cap_tag_of[$];
  int cap_groups_of[$];
  int cap_bank_of[$];
  int cap_length_of[$];
  int cap_samples_of[$];
  bit cap_ended_of[$];
  bit cap_early_of[$];
  bit cap_framing_of[$];
  bit cap_reported_of[$];
  bit cap_begun_of[$];
  longint cap_end_cycle_of[$];
  longint cap_base_of[$];  // GROUPS_MAX entries per capture
  int cap_previous_of[$];
  int cap_role_of[$];
  int cap_wait_role_of[$];
  int cap_errors_of[$];

  longint total_words[GROUPS_MAX];

  // stored samples by key
  shortint stored[longint];

  // framing state of the running capture
  int running = -1;
  int frame_wait, frame_started, frame_window, frame_expect, frame_sample;
  int frame_zeros;  // group-0 beats since the fire

  // write pointer per group for checking the word order
  int write_capture[GROUPS_MAX];
  int write_word[GROUPS_MAX];
  longint issued[GROUPS_MAX];

  // the previous cycle's write, for the directed phase
  bit last_write_first = 0;
  int last_write_group = 0;
  int last_write_capture = -1;
  int group_writer[GROUPS_MAX];

  // collision phase: a begin in the same cycle as a new capture's first write
  // to a group that the beginning tag wrote last
  bit collision_phase = 0;
  int collision_started = 0;
  int collision_hits = 0;
  int collision_checked = 0;
  int collision_target = -1;
  int collided[GROUPS_MAX];
  int collision_asked[LANES];

  // reuse phase: a tag comes back after three captureless events, and every
  // lane asks for a word of its new capture in the cycle of its fire
  bit reuse_phase = 0;
  int reuse_started = 0;
  int reuse_target = -1;
  int reuse_asked[LANES];
  int reuse_requests = 0;
  int reuse_stale = 0;

  // wait phase: G = 4 in sample times of 8 cycles, with framing faults placed
  // in the wait for sample time O and around it. By role:
  //   0  groups 0, 2, 1, 3 in sample time 5
  //   1  group 2 missing in sample time 5, fire together with a group-0 beat
  //   2  as 0, then the next fire in sample time 8, still in the wait
  //   3  as 0, then a drop in sample time 8
  //   4  group 0 again after group 1 in sample time 5, which moves the window
  //   5  O = 0 and groups 0, 2, 1, 3 in sample time 0
  //   6  group 3 missing in the last sample time, so the next group-0 beat
  //      ends the capture
  // The fire slot within the sample time also varies by role, so some fires
  // leave beats of a sample time after them that no framing may count.
  localparam int WAIT_FIRE_SLOT[WAIT_ROLES] = '{5, 0, 2, 5, 1, 0, 3};
  // framing errors that each role's stream holds, by the sample stream rule
  localparam int WAIT_ERRORS[WAIT_ROLES] = '{3, 2, 3, 3, 1, 3, 1};
  bit wait_phase = 0;
  int wait_started = 0;
  int wait_role = 0;
  int script[$];

  // refill requests
  bit lane_busy[LANES];
  int lane_capture[LANES];
  int lane_group[LANES];
  int lane_word[LANES];
  longint lane_since[LANES];
  // A lane often goes on to the next word of its window right after an
  // acceptance, as the window lanes do, so the tracker's lookup of the next
  // word is taken back to back.
  bit lane_next[LANES];
  bit lane_accepted[LANES];
  int back_to_back = 0;
  int answer_status[LANES][$];
  longint answer_cycle[LANES][$];
  longint answer_key[LANES][$];
  int status_seen[3];

  // per-tag end reports seen
  bit tag_free[4] = '{1, 1, 1, 1};
  int tag_capture[4] = '{-1, -1, -1, -1};
  int tag_begun[4] = '{-1, -1, -1, -1};
  int tag_armed[4] = '{-1, -1, -1, -1};

  function automatic longint key(int capture, int group, int lane, int sample);
    return ((longint'(capture) * 64 + group) * 64 + lane) * 131072 + sample;
  endfunction

  function automatic int phase_of(int group);
    return (3 - group) & 3;
  endfunction

  function automatic int word_count(int capture, int group);
    int n;
    n = cap_samples_of[capture];
    if (n == 0) return 0;
    return (n + phase_of(group) + 3) / 4;
  endfunction

  function automatic longint expected_word(int capture, int group, int lane, int word);
    longint value;
    int sample;
    value = 0;
    for (int position = 0; position < 4; position++) begin
      sample = 4 * word + position - phase_of(group);
      if (sample >= 0 && stored.exists(key(capture, group, lane, sample))) begin
        value |= longint'(stored[key(capture, group, lane, sample)] & 16'hFFFF) << (16 * position);
      end
    end
    return value;
  endfunction

  function automatic int trim(int bank, int channel, int x, output bit clip);
    longint v;
    v = (longint'(x - trim_offset[bank][channel]) * trim_gain[bank][channel] + 2048) >>> 12;
    clip = 0;
    if (v > 32767) begin
      v = 32767;
      clip = 1;
    end else if (v < -32768) begin
      v = -32768;
      clip = 1;
    end
    return int'(v);
  endfunction

  // ---------------------------------------------------------------------------
  // model of the capture framing

  task automatic model_end(bit early);
    int c;
    c = running;
    cap_samples_of[c] = frame_started;
    cap_ended_of[c] = 1;
    cap_early_of[c] = early;
    cap_end_cycle_of[c] = cycle;
    for (int g = 0; g < cap_groups_of[c]; g++) total_words[g] += word_count(c, g);
    running = -1;
  endtask

  task automatic model_store(int group, logic [16*LANES-1:0] data);
    int c, channel, x, y;
    bit clip;
    c = running;
    for (int lane = 0; lane < LANES; lane++) begin
      channel = group * LANES + lane;
      x = int'($signed(data[16*lane+:14]));
      if (mute[cap_bank_of[c]][channel]) begin
        y = 0;
      end else begin
        y = trim(cap_bank_of[c], channel, x, clip);
        if (clip && saturations[channel] < 65535) saturations[channel]++;
      end
      stored[key(c, group, lane, frame_sample)] = shortint'(y);
    end
  endtask

  task automatic model_beat(int group, logic [16*LANES-1:0] data);
    int c;
    int groups;
    if (running < 0) return;
    c = running;
    groups = cap_groups_of[c];
    // Framing is followed from the first group-0 beat after the fire, the wait
    // for sample time O included. Beats before it are not counted.
    if (group == 0) begin
      if (frame_expect > 0 && frame_expect < groups) begin
        framing_total++;
        cap_errors_of[c]++;
        cap_framing_of[c] = 1;
      end
      frame_expect = 1;
      frame_zeros++;
      if (frame_wait == 0 && frame_started == cap_length_of[c]) begin
        model_end(0);
      end else if (frame_wait > 0) begin
        frame_wait--;
        frame_window = 0;
      end else begin
        frame_window = 1;
        frame_sample = frame_started;
        frame_started++;
        model_store(0, data);
        if (groups == 1 && frame_sample == cap_length_of[c] - 1) model_end(0);
      end
    end else if (group < groups && frame_expect > 0) begin
      if (group == frame_expect) begin
        frame_expect++;
        if (frame_window) begin
          model_store(group, data);
          if (group == groups - 1 && frame_sample == cap_length_of[c] - 1) model_end(0);
        end
      end else begin
        framing_total++;
        cap_errors_of[c]++;
        cap_framing_of[c] = 1;
      end
    end
  endtask

  task automatic model_fire(bit start, int tag, int offset, int length, int groups, int bank);
    if (running >= 0) model_end(1);
    if (!start) return;
    cap_tag_of.push_back(tag);
    cap_groups_of.push_back(groups);
    cap_bank_of.push_back(bank);
    cap_length_of.push_back(length);
    cap_samples_of.push_back(0);
    cap_ended_of.push_back(0);
    cap_early_of.push_back(0);
    cap_framing_of.push_back(0);
    cap_reported_of.push_back(0);
    cap_begun_of.push_back(0);
    cap_end_cycle_of.push_back(0);
    cap_previous_of.push_back(tag_capture[tag]);
    cap_role_of.push_back(collision_phase ? collision_started % 4 : -1);
    cap_wait_role_of.push_back(wait_phase ? wait_role : -1);
    cap_errors_of.push_back(0);
    if (collision_phase) collision_started++;
    for (int g = 0; g < GROUPS_MAX; g++) cap_base_of.push_back(total_words[g]);
    running = cap_count;
    cap_count++;
    tag_capture[tag] = running;
    tag_free[tag] = 0;
    frame_wait = offset;
    frame_started = 0;
    frame_window = 0;
    frame_expect = 0;
    frame_zeros = 0;
  endtask

  // ---------------------------------------------------------------------------
  // monitors

  task automatic fail(string message);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic void advance_pointer(int g);
    while (write_capture[g] < cap_count &&
           (g >= cap_groups_of[write_capture[g]] || (cap_ended_of[write_capture[g]] &&
                                                     write_word[g] >= word_count(
               write_capture[g], g)))) begin
      write_capture[g]++;
      write_word[g] = 0;
    end
  endfunction

  function automatic bit all_written(int c, int g);
    advance_pointer(g);
    return write_capture[g] > c;
  endfunction

  task automatic check_write();
    int g, c;
    longint expected;
    g = int'(wr_group);
    last_write_first = 0;
    if (wr_slot != issued[g][8:0]) fail($sformatf("group %0d slot %0d, expected %0d", g, wr_slot,
                                                  issued[g] % 512));
    advance_pointer(g);
    c = write_capture[g];
    if (c >= cap_count) begin
      fail($sformatf("group %0d write with no capture expecting it", g));
    end else begin
      if (wr_tag != cap_tag_of[c][TAG_W-1:0])
        fail($sformatf("group %0d word %0d tag %0d, expected %0d", g, write_word[g], wr_tag,
                       cap_tag_of[c]));
      for (int lane = 0; lane < LANES; lane++) begin
        expected = expected_word(c, g, lane, write_word[g]);
        if (wr_data[64*lane+:64] !== 64'(expected))
          fail($sformatf("capture %0d group %0d lane %0d word %0d data %h, expected %h", c, g,
                         lane, write_word[g], wr_data[64*lane+:64], expected));
      end
      last_write_first = (write_word[g] == 0);
      last_write_capture = c;
      write_word[g]++;
      if (cap_begin && group_writer[g] >= 0 && group_writer[g] != c &&
          cap_tag_of[group_writer[g]] == int'(cap_report_tag)) begin
        collision_hits++;
        collided[g] = tag_capture[cap_report_tag];
      end
      group_writer[g] = c;
    end
    last_write_group = g;
    issued[g]++;
  endtask

  // The landed count never runs ahead of the samples the model has captured.
  // The model takes a beat when it is driven, so it is never behind. From the
  // cycle after a fire the count belongs to the capture that fire started.
  task automatic check_landed();
    int c, captured;
    c = tag_armed[landed_tag];
    if (c < 0) return;
    captured = (c == running) ? frame_started : cap_samples_of[c];
    if (int'(landed_samples) > captured)
      fail($sformatf("capture %0d landed %0d samples of %0d captured", c, landed_samples,
                     captured));
  endtask

  task automatic check_report();
    int c;
    if (cap_begin) begin
      c = tag_capture[cap_report_tag];
      if (c < 0 || cap_groups_of[c] != cap_report_groups)
        fail($sformatf("begin report tag %0d groups %0d", cap_report_tag, cap_report_groups));
      else cap_begun_of[c] = 1;
      tag_begun[cap_report_tag] = c;
      if (c >= 0 && cap_role_of[c] == 0) collision_target = c;
    end
    if (cap_end) begin
      c = tag_capture[cap_report_tag];
      if (c < 0 || !cap_ended_of[c] || cap_reported_of[c]) begin
        fail($sformatf("unexpected end report for tag %0d", cap_report_tag));
      end else begin
        if (cap_end_samples != cap_samples_of[c])
          fail($sformatf("capture %0d ended with %0d samples, expected %0d", c, cap_end_samples,
                         cap_samples_of[c]));
        if (cap_end_early != cap_early_of[c]) fail($sformatf("capture %0d early flag", c));
        if (cap_framing != cap_framing_of[c]) fail($sformatf("capture %0d framing flag", c));
        for (int g = 0; g < cap_groups_of[c]; g++) begin
          if (!all_written(c, g)) fail($sformatf("capture %0d ended before group %0d was written", c, g));
        end
        cap_reported_of[c] = 1;
        tag_free[cap_report_tag] = 1;
      end
    end
  endtask

  task automatic check_accept(int lane);
    int c, g, w, status;
    longint word_sequence, distance;
    c = lane_capture[lane];
    g = lane_group[lane];
    w = lane_word[lane];
    word_sequence = cap_base_of[c*GROUPS_MAX+g] + w;
    distance = issued[g] - word_sequence;
    if (w < 0 || (cap_ended_of[c] && w >= word_count(c, g))) begin
      status = `DWD_RD_OUTSIDE;
    end else if (distance >= 1 && distance <= 512) begin
      status = `DWD_RD_ARRIVED;
    end else if (distance > 512) begin
      status = `DWD_RD_OVERWRITTEN;
    end else begin
      fail($sformatf("lane %0d accepted capture %0d group %0d word %0d before it arrived", lane,
                     c, g, w));
      status = -1;
    end
    answer_status[lane].push_back(status);
    answer_cycle[lane].push_back(cycle);
    answer_key[lane].push_back((longint'(c) * 64 + g) * 131072 + (w + 65536));
    lane_busy[lane] = 0;
    lane_next[lane] = ($urandom_range(0, 3) != 0);
  endtask

  task automatic check_answer(int lane);
    int status, c, g, w;
    longint stamp, k, expected;
    if (answer_status[lane].size() == 0) begin
      fail($sformatf("lane %0d answer without request", lane));
      return;
    end
    status = answer_status[lane].pop_front();
    stamp = answer_cycle[lane].pop_front();
    k = answer_key[lane].pop_front();
    c = int'(k / (64 * 131072));
    g = int'((k / 131072) % 64);
    w = int'(k % 131072) - 65536;
    if (cycle - stamp != ANSWER_LATENCY)
      fail($sformatf("lane %0d answer after %0d cycles", lane, cycle - stamp));
    if (status < 0) return;
    status_seen[status]++;
    if (rs_status[2*lane+:2] != status[1:0])
      fail($sformatf("lane %0d capture %0d group %0d word %0d status %0d, expected %0d", lane, c,
                     g, w, rs_status[2*lane+:2], status));
    expected = (status == `DWD_RD_ARRIVED) ? expected_word(c, g, lane, w) : 0;
    if (rs_data[64*lane+:64] !== 64'(expected))
      fail($sformatf("lane %0d capture %0d group %0d word %0d data %h, expected %h", lane, c, g,
                     w, rs_data[64*lane+:64], expected));
  endtask

  // ---------------------------------------------------------------------------
  // request generator

  bit requests_on = 0;

  // The directed phase cuts every capture early and asks each lane for the
  // word just past the cut capture's last word in one group. That word is
  // outside, but the next capture's first write to the group lands at the
  // same sequence number, and the request must not be answered from it.
  bit edge_phase = 0;
  int edge_hits = 0;
  int event_limit = EVENTS;

  task automatic new_edge_request(int lane);
    int c, g;
    if (cap_count < 2 || running != cap_count - 1) return;
    c = cap_count - 2;
    if (tag_capture[cap_tag_of[c]] != c || !cap_begun_of[c] || !cap_ended_of[c] ||
        cap_reported_of[c])
      return;
    g = lane % cap_groups_of[c];
    lane_busy[lane] = 1;
    lane_capture[lane] = c;
    lane_group[lane] = g;
    lane_word[lane] = word_count(c, g);
    lane_since[lane] = cycle;
  endtask

  // A request held over a cycle whose write opened the next capture in its
  // group, with no write in this cycle, is the case the directed phase is for.
  function automatic int edge_count();
    int hits;
    hits = 0;
    if (!last_write_first || wr_valid) return 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rq_valid[lane] && lane_busy[lane] && lane_since[lane] <= cycle - 2 &&
          lane_group[lane] == last_write_group && lane_capture[lane] < last_write_capture &&
          cap_ended_of[lane_capture[lane]] &&
          lane_word[lane] >= word_count(lane_capture[lane], lane_group[lane]))
        hits++;
    end
    return hits;
  endfunction

  task automatic new_request(int lane);
    int c, g, frontier, choice, w;
    if (cap_count == 0) return;
    c = cap_count - 1 - $urandom_range(0, (cap_count > 1) ? 1 : 0);
    if (tag_capture[cap_tag_of[c]] != c || !cap_begun_of[c]) return;
    g = $urandom_range(0, cap_groups_of[c] - 1);
    frontier = int'(issued[g] - cap_base_of[c*GROUPS_MAX+g]);
    if (frontier < 0) frontier = 0;
    if (cap_ended_of[c] && frontier > word_count(c, g)) frontier = word_count(c, g);
    choice = $urandom_range(0, 9);
    if (choice < 4) w = frontier - 3 + $urandom_range(0, 5);
    else if (choice < 6) w = $urandom_range(0, 5) - 3;
    else if (choice < 8) w = (cap_ended_of[c] ? word_count(c, g) : frontier) - 2 +
        $urandom_range(0, 4);
    else w = $urandom_range(0, frontier);
    lane_busy[lane] = 1;
    lane_capture[lane] = c;
    lane_group[lane] = g;
    lane_word[lane] = w;
    lane_since[lane] = cycle;
  endtask

  // The collision phase repeats four captures: a long one, two that leave the
  // upper groups alone, and a short one whose words drain while the long
  // one's tag begins again. Once that tag has begun, each lane asks for the
  // word of its group just past the tag's previous capture. The new capture
  // has not written it yet, so it must wait rather than come back outside.
  task automatic new_collision_request(int lane);
    int c, g, previous;
    c = collision_target;
    if (c < 0 || collision_asked[lane] == c || tag_capture[cap_tag_of[c]] != c) return;
    g = lane % cap_groups_of[c];
    previous = cap_previous_of[c];
    collision_asked[lane] = c;
    lane_busy[lane] = 1;
    lane_capture[lane] = c;
    lane_group[lane] = g;
    lane_word[lane] = (previous >= 0 && g < cap_groups_of[previous]) ? word_count(previous, g) : 8;
    lane_since[lane] = cycle;
    if (collided[g] == c) collision_checked++;
  endtask

  // Each lane asks for one word of the new capture: word 0, word 1, the old
  // capture's last word of the group or the word just past it. The old
  // capture would answer the first three as arrived and the last as outside,
  // but every one must wait for the new capture's word.
  task automatic new_reuse_request(int lane);
    int c, g, previous, old_words;
    c = reuse_target;
    if (c < 0 || reuse_asked[lane] == c) return;
    g = lane % cap_groups_of[c];
    previous = cap_previous_of[c];
    old_words = (previous >= 0 && g < cap_groups_of[previous]) ? word_count(previous, g) : 3;
    reuse_asked[lane] = c;
    lane_busy[lane] = 1;
    lane_capture[lane] = c;
    lane_group[lane] = g;
    case (lane % 4)
      0: lane_word[lane] = 0;
      1: lane_word[lane] = 1;
      2: lane_word[lane] = (old_words > 0) ? old_words - 1 : 0;
      default: lane_word[lane] = old_words;
    endcase
    lane_since[lane] = cycle;
    reuse_requests++;
    if (previous >= 0 && cap_reported_of[previous]) reuse_stale++;
  endtask

  task automatic drive_requests();
    for (int lane = 0; lane < LANES; lane++) begin
      if (!lane_busy[lane] && lane_next[lane] && requests_on && !collision_phase &&
          !reuse_phase && !edge_phase &&
          tag_capture[cap_tag_of[lane_capture[lane]]] == lane_capture[lane]) begin
        lane_busy[lane] = 1;
        lane_word[lane]++;
        lane_since[lane] = cycle;
      end
      lane_next[lane] = 0;
      if (!lane_busy[lane] && requests_on) begin
        if (collision_phase) new_collision_request(lane);
        else if (reuse_phase) new_reuse_request(lane);
        else if (edge_phase) new_edge_request(lane);
        else if ($urandom_range(0, 3) == 0) new_request(lane);
      end
      rq_valid[lane] = lane_busy[lane];
      if (lane_busy[lane]) begin
        rq_tag[TAG_W*lane+:TAG_W] = cap_tag_of[lane_capture[lane]][TAG_W-1:0];
        rq_group[GROUP_W*lane+:GROUP_W] = lane_group[lane][GROUP_W-1:0];
        rq_word[16*lane+:16] = lane_word[lane][15:0];
        if (cycle - lane_since[lane] > WAIT_LIMIT || (cap_reported_of[lane_capture[lane]] &&
                                                       cycle - lane_since[lane] > 2000 &&
                                                       cycle - cap_end_cycle_of[lane_capture[lane]] > 2000)) begin
          fail($sformatf("lane %0d request capture %0d group %0d word %0d waits too long", lane,
                         lane_capture[lane], lane_group[lane], lane_word[lane]));
          lane_busy[lane] = 0;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // stream generator: sample times of stream_groups beats in a period

  int stream_groups = 1;
  int stream_period = 8;
  int stream_errors = 0;  // per mille of beats disturbed
  int slot_in_period = 0;
  int next_group = 0;
  int gap_left = 0;
  bit stream_change = 0;
  int change_groups, change_period, change_errors;
  int plan_groups = 1;
  int plan_period = 8;
  int plan_errors = 0;

  // the beats of one sample time in the wait phase, back to back from slot 0
  task automatic wait_script();
    int role, target;
    script = '{0, 1, 2, 3};
    if (running < 0) return;
    role = cap_wait_role_of[running];
    if (role < 0) return;
    if (role == 5) target = 0;
    else if (role == 6) target = WAIT_OFFSET + cap_length_of[running] - 1;
    else target = 5;
    if (frame_zeros != target) return;
    case (role)
      1: script = '{0, 1, 3};
      4: script = '{0, 1, 0, 1, 2, 3};
      6: script = '{0, 1, 2};
      default: script = '{0, 2, 1, 3};
    endcase
  endtask

  task automatic drive_stream(bit fire_now);
    int group;
    bit send;
    send = 0;
    group = 0;
    if (slot_in_period == 0) begin
      next_group = 0;
      gap_left = 0;
      if (stream_change) begin
        stream_groups = change_groups;
        stream_period = change_period;
        stream_errors = change_errors;
        stream_change = 0;
      end
      if (wait_phase) wait_script();
    end
    if (wait_phase) begin
      if (script.size() != 0) begin
        send = 1;
        group = script.pop_front();
      end
    end else if (gap_left > 0) begin
      gap_left--;
    end else if (next_group < stream_groups &&
                 (stream_period - slot_in_period) > (stream_groups - next_group - 1)) begin
      send = 1;
      group = next_group;
      next_group++;
      if (stream_errors > 0 && $urandom_range(0, 999) < stream_errors) begin
        case ($urandom_range(0, 3))
          0: send = 0;
          1: group = $urandom_range(1, GROUPS_MAX - 1);
          2: if (group > 1) group = group - 1;
          default: next_group++;
        endcase
      end
      if ((stream_period - slot_in_period) > (stream_groups - next_group + 1))
        gap_left = $urandom_range(0, 1);
    end
    slot_in_period = (slot_in_period + 1) % stream_period;
    s_axis_tvalid = send;
    s_axis_tuser = group[GROUP_W-1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      s_axis_tdata[16*lane+:16] = 16'($urandom);
      if ($urandom_range(0, 15) == 0) s_axis_tdata[16*lane+:14] = 14'h1FFF;
      if ($urandom_range(0, 15) == 0) s_axis_tdata[16*lane+:14] = 14'h2000;
    end
    if (send && !fire_now) model_beat(group, s_axis_tdata);
  endtask

  // ---------------------------------------------------------------------------
  // fires

  bit fire_pending = 0;
  bit drop_pending = 0;
  int drops = 0;
  logic [TAG_W-1:0] drop_tag;
  bit fire_start;
  int fire_tag_next = 0;
  int fire_offset, fire_length, fire_groups, fire_bank;
  longint fire_at = 0;
  int event_index = 0;

  task automatic plan_event();
    int kind;
    kind = $urandom_range(0, 9);
    fire_start = ($urandom_range(0, 11) != 0);
    fire_groups = $urandom_range(1, GROUPS_MAX);
    fire_bank = $urandom_range(0, 1);
    fire_offset = $urandom_range(0, 12);
    if (kind < 4) fire_length = $urandom_range(1, 11);
    else if (kind < 8) fire_length = $urandom_range(20, 300);
    else begin
      fire_length = $urandom_range(2300, 2800);
      fire_groups = $urandom_range(1, 2);
    end
    plan_groups = fire_groups + (($urandom_range(0, 5) == 0) ? $urandom_range(0, 2) : 0);
    if ($urandom_range(0, 9) == 0) plan_groups = fire_groups - 1;
    if (plan_groups < 1) plan_groups = 1;
    if (plan_groups > GROUPS_MAX) plan_groups = GROUPS_MAX;
    plan_period = ((plan_groups > fire_groups) ? plan_groups : fire_groups) + $urandom_range(0, 4);
    if (plan_period < 2) plan_period = 2;
    plan_errors = ($urandom_range(0, 4) == 0) ? $urandom_range(5, 60) : 0;
    if (edge_phase) begin
      fire_start = 1;
      fire_groups = GROUPS_MAX;
      fire_offset = 0;
      fire_length = 64;
      plan_groups = GROUPS_MAX;
      plan_period = GROUPS_MAX;
      plan_errors = 0;
    end
    if (reuse_phase) begin
      // roles: 0 capture, 1 to 3 captureless, 4 the first tag again
      fire_start = (reuse_started % 5 == 0) || (reuse_started % 5 == 4);
      fire_groups = $urandom_range(1, GROUPS_MAX);
      fire_offset = (reuse_started % 5 == 4) ? $urandom_range(2, 24) : 0;
      fire_length = $urandom_range(16, 80);
      plan_groups = fire_groups;
      plan_period = (fire_groups < 2) ? 2 : fire_groups;
      plan_errors = 0;
    end
    if (wait_phase) begin
      wait_role = wait_started % WAIT_ROLES;
      fire_start = 1;
      fire_groups = 4;
      fire_offset = (wait_role == 5) ? 0 : WAIT_OFFSET;
      fire_length = $urandom_range(24, 60);
      plan_groups = 4;
      plan_period = 8;
      plan_errors = 0;
    end
    if (collision_phase) begin
      fire_start = 1;
      fire_offset = 0;
      case (collision_started % 4)
        0: begin
          fire_groups = GROUPS_MAX;
          fire_length = $urandom_range(40, 100);
        end
        3: begin
          fire_groups = GROUPS_MAX;
          fire_length = $urandom_range(1, 3);
        end
        default: begin
          fire_groups = 1;
          fire_length = $urandom_range(1, 4);
        end
      endcase
      plan_groups = fire_groups;
      plan_period = (fire_groups < 2) ? 2 : fire_groups;
      plan_errors = 0;
    end
  endtask

  // A fire of the wait phase comes at its role's slot once no capture runs,
  // or in sample time 8 of a role 2 capture. A role 3 capture is dropped there.
  function automatic bit wait_cut_due(int role);
    return running >= 0 && cap_wait_role_of[running] == role && frame_zeros == 9 &&
        slot_in_period == 5;
  endfunction

  function automatic bit wait_fire_due();
    if (!tag_free[fire_tag_next]) return 0;
    if (running < 0) return slot_in_period == WAIT_FIRE_SLOT[wait_role];
    return wait_cut_due(2);
  endfunction

  task automatic drive_fire(output bit fire_now);
    fire_now = 0;
    tx_fire = 0;
    cap_valid = 0;
    if (fire_pending) begin
      // capture control one cycle after the fire
      cap_valid = 1;
      cap_start = fire_start;
      cap_tag = fire_tag_next[TAG_W-1:0];
      cap_offset = fire_offset[15:0];
      cap_length = fire_length[15:0];
      cap_groups = fire_groups[4:0];
      cap_bank = fire_bank[0];
      fire_pending = 0;
      // In the reuse phase a captureless fire takes a tag, as an INVALID or
      // MISSED event does in the sequencer.
      if (fire_start || reuse_phase) fire_tag_next = (fire_tag_next + 1) % 4;
      if (reuse_phase && fire_start && reuse_started % 5 == 4) reuse_target = cap_count - 1;
      if (reuse_phase) reuse_started++;
      if (wait_phase) wait_started++;
      plan_event();
      fire_at = cycle + (($urandom_range(0, 3) == 0) ? $urandom_range(3, 400) : 1000000000);
      if (edge_phase) fire_at = cycle + GROUPS_MAX * $urandom_range(4, 12);

      // The next begin sweeps across the short capture's drain, one cycle
      // later every round.
      if (collision_phase && cap_role_of[cap_count-1] == 3)
        fire_at = cycle + 1 + (collision_started / 4) % COLLISION_ROUNDS;
      else if (collision_phase || reuse_phase) fire_at = cycle + 1000000000;
      return;
    end
    if (drop_pending) begin
      cap_valid = 1;
      cap_start = 0;
      cap_drop = 1;
      cap_tag = drop_tag;
      drop_pending = 0;
      return;
    end
    cap_drop = 0;
    if (event_index >= event_limit) return;

    // A drop ends the running capture like a fire, one cycle earlier since
    // no fire cycle comes first, and the capture is not early. Long captures
    // are left alone, as they are the ones that overwrite.
    if (wait_phase ? wait_cut_due(3) : (running >= 0 && !edge_phase && !collision_phase &&
        !reuse_phase && cap_length_of[running] < 1000 && $urandom_range(0, 1999) == 0)) begin
      fire_now = 1;
      drop_pending = 1;
      drop_tag = cap_tag_of[running][TAG_W-1:0];
      drops++;
      model_end(0);
      return;
    end
    if (wait_phase) begin
      if (!wait_fire_due()) return;
    end else begin
      if (running < 0 && fire_at > cycle + 40) fire_at = cycle + $urandom_range(2, 40);
      if (cycle < fire_at) return;
      if (fire_start && !tag_free[fire_tag_next]) return;
    end
    fire_now = 1;
    tx_fire = 1;
    fire_pending = 1;
    stream_change = 1;
    change_groups = plan_groups;
    change_period = plan_period;
    change_errors = plan_errors;
    event_index++;
    model_fire(fire_start, fire_tag_next, fire_offset, fire_length, fire_groups, fire_bank);
  endtask

  // ---------------------------------------------------------------------------
  // table bus

  task automatic table_access(input int table_code, input int bank, input int address,
                              input bit write, input int data, output int answer);
    @(negedge clk);
    tbl_valid = 1;
    tbl_table = table_code[2:0];
    tbl_bank = bank[0];
    tbl_addr = address[`DWD_TABLE_ADDR_W-1:0];
    tbl_write = write;
    tbl_wdata = data;
    do @(negedge clk); while (!tbl_ready_ingest);
    answer = tbl_rdata_ingest;
    tbl_valid = 0;
  endtask

  task automatic load_tables();
    int answer, word;
    for (int bank = 0; bank < 2; bank++) begin
      for (int channel = 0; channel < CHANNELS_MAX; channel++) begin
        trim_offset[bank][channel] = $signed(16'($urandom_range(0, 65535))) / (($urandom_range(
            0, 3) == 0) ? 1 : 8);
        trim_gain[bank][channel] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 65535) :
            $urandom_range(2048, 8192);
        mute[bank][channel] = ($urandom_range(0, 15) == 0);
        table_access(`DWD_TABLE_TRIM, bank, channel, 1,
                     {trim_gain[bank][channel][15:0], trim_offset[bank][channel][15:0]}, answer);
      end
      for (int index = 0; index < CHANNELS_MAX / 32; index++) begin
        word = 0;
        for (int bit_index = 0; bit_index < 32; bit_index++)
          word[bit_index] = mute[bank][32*index+bit_index];
        table_access(`DWD_TABLE_MUTE, bank, index, 1, word, answer);
      end
    end
    // read back a few entries
    for (int probe = 0; probe < 16; probe++) begin
      int bank, channel;
      bank = $urandom_range(0, 1);
      channel = $urandom_range(0, CHANNELS_MAX - 1);
      table_access(`DWD_TABLE_TRIM, bank, channel, 0, 0, answer);
      if (answer !== {trim_gain[bank][channel][15:0], trim_offset[bank][channel][15:0]})
        fail($sformatf("trim read bank %0d channel %0d gave %h", bank, channel, answer));
    end
  endtask

  task automatic check_saturation();
    int answer;
    for (int channel = 0; channel < CHANNELS_MAX; channel++) begin
      table_access(`DWD_TABLE_SATURATION, 0, channel, 0, 0, answer);
      if (answer != saturations[channel])
        fail($sformatf("channel %0d saturation count %0d, expected %0d", channel, answer,
                       saturations[channel]));
    end
    table_access(`DWD_TABLE_SATURATION, 0, 3, 1, 0, answer);
    table_access(`DWD_TABLE_SATURATION, 0, 3, 0, 0, answer);
    if (answer != 0) fail("saturation counter not cleared");
  endtask

  // ---------------------------------------------------------------------------
  // main loop

  bit running_stimulus = 0;

  // Monitors sample at the rising edge, where the design samples too, and the
  // stimulus changes at the falling edge.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      edge_hits += edge_count();
      for (int lane = 0; lane < LANES; lane++) begin
        if (rq_valid[lane] && rq_ready[lane] && lane_accepted[lane]) back_to_back++;
        lane_accepted[lane] = rq_valid[lane] && rq_ready[lane];
        if (rq_valid[lane] && rq_ready[lane]) check_accept(lane);
        if (rs_valid[lane]) check_answer(lane);
      end
      check_landed();
      if (cap_valid && cap_start) tag_armed[cap_tag] = tag_capture[cap_tag];
      if (wr_valid) check_write();
      else last_write_first = 0;
      check_report();
      if (framing_beat) framing_seen++;
    end
  end

  always @(negedge clk) begin
    bit fire_now;
    if (rst_n && running_stimulus) begin
      drive_fire(fire_now);
      drive_stream(fire_now);
      drive_requests();
    end
  end

  int seed_value;
  initial begin
    longint idle_since;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    for (int g = 0; g < GROUPS_MAX; g++) begin
      total_words[g] = 0;
      write_capture[g] = 0;
      write_word[g] = 0;
      issued[g] = 0;
    end
    for (int g = 0; g < GROUPS_MAX; g++) begin
      group_writer[g] = -1;
      collided[g] = -1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_busy[lane] = 0;
      lane_next[lane] = 0;
      lane_accepted[lane] = 0;
      collision_asked[lane] = -1;
      reuse_asked[lane] = -1;
    end
    repeat (5) @(negedge clk);
    rst_n = 1;
    load_tables();
    plan_event();
    fire_start = 1;
    stream_change = 1;
    change_groups = plan_groups;
    change_period = plan_period;
    change_errors = plan_errors;
    requests_on = 1;
    running_stimulus = 1;
    wait (event_index >= EVENTS && !fire_pending);

    // directed phase
    edge_phase = 1;
    plan_event();
    event_limit = EVENTS + EDGE_EVENTS;
    wait (event_index >= event_limit && !fire_pending);

    // collision phase
    edge_phase = 0;
    collision_phase = 1;
    plan_event();
    event_limit += 4 * COLLISION_ROUNDS;
    wait (event_index >= event_limit && !fire_pending);
    // let the last capture finish
    wait (running < 0);
    repeat (200) @(negedge clk);
    collision_phase = 0;

    // reuse phase
    reuse_phase = 1;
    plan_event();
    event_limit += 5 * REUSE_ROUNDS;
    wait (event_index >= event_limit && !fire_pending);
    // let the last capture finish, then drain the requests
    fire_at = cycle + 100000000;
    wait (running < 0);
    repeat (200) @(negedge clk);
    reuse_phase = 0;

    // wait phase
    begin
      int first, seen_before, total_before;
      first = cap_count;
      seen_before = framing_seen;
      total_before = framing_total;
      wait_phase = 1;
      plan_event();
      stream_change = 1;
      change_groups = plan_groups;
      change_period = plan_period;
      change_errors = plan_errors;
      event_limit += WAIT_ROLES * WAIT_ROUNDS;
      wait (event_index >= event_limit && !fire_pending);
      wait (running < 0);
      repeat (200) @(negedge clk);
      wait_phase = 0;
      for (int c = first; c < cap_count; c++) begin
        int role;
        role = cap_wait_role_of[c];
        if (cap_errors_of[c] != WAIT_ERRORS[role])
          fail($sformatf("wait role %0d capture %0d: the stream held %0d framing errors, meant %0d",
                         role, c, cap_errors_of[c], WAIT_ERRORS[role]));
        if ((role == 2 || role == 3) && (cap_samples_of[c] != 0 || !cap_ended_of[c]))
          fail($sformatf("wait role %0d capture %0d did not end in the wait", role, c));
      end
      if (cap_count - first != WAIT_ROLES * WAIT_ROUNDS)
        fail($sformatf("wait phase started %0d captures", cap_count - first));
      if (framing_seen - seen_before != framing_total - total_before)
        fail($sformatf("wait phase framing errors %0d, expected %0d", framing_seen - seen_before,
                       framing_total - total_before));
      $display("wait phase: %0d captures, framing %0d", cap_count - first,
               framing_total - total_before);
    end
    requests_on = 0;
    idle_since = cycle;
    while (cycle - idle_since < 4000) begin
      bit any;
      @(negedge clk);
      any = 0;
      for (int lane = 0; lane < LANES; lane++) any |= lane_busy[lane] || answer_status[lane].size() != 0;
      if (!any) break;
    end
    running_stimulus = 0;
    s_axis_tvalid = 0;
    rq_valid = '0;
    repeat (20) @(negedge clk);
    for (int lane = 0; lane < LANES; lane++)
      if (lane_busy[lane] || answer_status[lane].size() != 0)
        fail($sformatf("lane %0d still has a request", lane));
    for (int c = 0; c < cap_count; c++) begin
      if (!cap_reported_of[c]) fail($sformatf("capture %0d never reported its end", c));
      for (int g = 0; g < cap_groups_of[c]; g++)
        if (!all_written(c, g)) fail($sformatf("capture %0d group %0d not completely written", c, g));
    end
    if (framing_seen != framing_total)
      fail($sformatf("framing errors %0d, expected %0d", framing_seen, framing_total));
    check_saturation();
    $display("captures %0d, answers arrived %0d outside %0d overwritten %0d, framing %0d",
             cap_count, status_seen[0], status_seen[1], status_seen[2], framing_total);
    if (status_seen[0] == 0 || status_seen[1] == 0 || status_seen[2] == 0)
      fail("some answer kind never occurred");
    $display("refills held over a write that opened the next capture: %0d", edge_hits);
    if (edge_hits == 0) fail("no refill met the cycle after a capture's first write");
    $display("refills accepted in the cycle after an acceptance: %0d", back_to_back);
    if (back_to_back == 0) fail("no refill accepted in the cycle after an acceptance");
    $display("begins on a first write to a group the tag wrote last: %0d, refills asked: %0d",
             collision_hits, collision_checked);
    if (collision_checked == 0) fail("no refill asked after a begin on such a write");
    $display("captures ended by a drop: %0d", drops);
    if (drops == 0) fail("no capture was ended by a drop");
    $display("refills asked in the fire cycle of a tag reused after three captureless events: %0d",
             reuse_requests);
    if (reuse_requests == 0 || reuse_stale == 0)
      fail("no refill asked of a reused tag whose old capture had ended");
    $display("cycles: %0d", cycle);
    if (errors == 0) $display("tb_chmem LANES=%0d: 1 passed, 0 failed", LANES);
    else $error("tb_chmem LANES=%0d: 0 passed, 1 failed (%0d errors)", LANES, errors);
    $finish;
  end

  // A table access or phase that never ends fails the run instead of hanging it
  localparam int CYCLE_LIMIT = 4000000;
  always @(negedge clk)
    if (cycle == CYCLE_LIMIT) begin
      $error("tb_chmem LANES=%0d: 0 passed, 1 failed (no end after %0d cycles)", LANES, CYCLE_LIMIT);
      $finish;
    end

endmodule
