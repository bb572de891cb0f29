// Cover points of the top-level tests, bound into dwd_top

`include "dwd_defs.vh"

module dwd_cover #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input logic clk,
    input logic rst_n,

    // APB port and register file
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pready,
    input logic        s_apb_pwrite,
    input logic [17:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pslverr,
    input logic        regs_access,
    input logic        regs_table_hit,
    input logic        regs_table_bank,
    input logic [ 1:0] bank_busy,

    // sequencer
    input logic         ctrl_enable,
    input logic         tx_fire,
    input logic         ignored_fire,
    input logic [ 15:0] fire_debt,
    input logic [  2:0] events_live,
    input logic         stat_done,
    input logic [ 10:0] stat_flags,
    input logic         head_wraps,
    input logic         desc_rq_valid,
    input logic         desc_rq_ready,
    input logic [ 39:0] desc_rq_addr,
    input logic         desc_rd_valid,
    input logic [127:0] desc_rd_data,
    input logic         desc_rd_last,
    input logic         desc_rd_err,
    input logic         stat_wb_valid,
    input logic         stat_wb_err,
    input logic         flag_valid_dma,
    input logic [ 10:0] flag_bits_dma,
    input logic         evt_accept,
    input logic [  1:0] evt_tag,
    input logic         lines_done,
    input logic [  1:0] lines_done_tag,

    // descriptor checks at commit
    input logic         commit,
    input logic         commit_ok,
    input logic [ 28:0] commit_slot,
    input logic [767:0] header,
    input logic [  3:0] passes,
    input logic [  8:0] cost,
    input logic         beams_ok,
    input logic         beam_fields_ok,

    // channel ingest
    input logic             beat_out_of_order,
    input logic [      4:0] beat_group,
    input logic [      4:0] beat_expected,
    input logic             beat_zero_missing,
    input logic             beat_in_wait,
    input logic             trim_turn,
    input logic [LANES-1:0] trim_clip,
    input logic [LANES-1:0] trim_mute,

    // engine and DMA
    input logic                   ab_valid,
    input logic                   ab_ready,
    input logic [LANES*UNITS-1:0] ab_active,
    input logic                   dma_read_waits,
    input logic                   dma_read_blocked,

    // retrospective transmit focusing
    input logic                   virtual_planned,
    input logic [  2*UNITS-1:0]   virtual_branch,
    input logic                   tx_mask_removed,
    input logic                   record_valid,
    input logic                   record_broken,
    input logic [            1:0] record_set,

    // write address and response ports
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [`DWD_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                7:0] m_axi_awlen,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready
);

  localparam integer GROUPS_LIMIT = (LANES == 16) ? 16 : 8;
  localparam logic signed [15:0] SIN_LIMIT = 16'sd23170;

  // header fields
  logic [31:0] control;
  logic [31:0] capture;
  logic [31:0] output_word;
  logic [31:0] timing;
  logic [31:0] scale;
  logic [31:0] tx_direction;
  logic [31:0] aperture;
  logic [ 4:0] groups;
  logic [ 5:0] cycles;
  logic        accepted;

  assign control      = header[`DWD_HDR_CONTROL*32+:32];
  assign capture      = header[`DWD_HDR_CAPTURE*32+:32];
  assign output_word  = header[`DWD_HDR_OUTPUT*32+:32];
  assign timing       = header[`DWD_HDR_TIMING*32+:32];
  assign scale        = header[`DWD_HDR_SCALE*32+:32];
  assign tx_direction = header[`DWD_HDR_TX_DIRECTION*32+:32];
  assign aperture     = header[`DWD_HDR_APERTURE*32+:32];
  assign groups       = control[`DWD_CTL_GROUPS];
  assign cycles       = timing[`DWD_TIM_CYCLES];
  assign accepted     = commit && commit_ok;

  // history
  logic       enabled_once;
  logic       stopped_once;
  logic       enable_last;
  logic       overrun_last;
  logic [4:0] groups_last;
  logic [3:0] engine_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_once <= 1'b0;
      stopped_once <= 1'b0;
      enable_last  <= 1'b0;
      overrun_last <= 1'b0;
      groups_last  <= 5'd0;
      engine_open  <= 4'd0;
    end else begin
      enable_last <= ctrl_enable;
      if (ctrl_enable) enabled_once <= 1'b1;
      if (enable_last && !ctrl_enable) stopped_once <= 1'b1;
      if (stat_done) overrun_last <= stat_flags[`DWD_ST_OVERRUN];
      if (accepted) groups_last <= groups;
      for (int tag = 0; tag < 4; tag++) begin
        if (evt_accept && evt_tag == tag[1:0]) engine_open[tag] <= 1'b1;
        else if (lines_done && lines_done_tag == tag[1:0]) engine_open[tag] <= 1'b0;
      end
    end
  end

  // Array geometry. The block is never told the array type, so each accepted
  // event is classed by what it is given: a curved element table is a convex
  // array. On a flat table, beams that share one origin and one fixed aperture
  // centre at two or more angles form a phased-array sector, and an aperture
  // that moves across the table is a linear-array scan.
  localparam integer CHANNELS_LIMIT = LANES * GROUPS_LIMIT;
  localparam integer BEAMS_LIMIT = UNITS * 4;

  logic [31:0] element_normal [2][CHANNELS_LIMIT];
  logic        apb_write_done;
  logic        element_write;
  logic [ 8:0] element_index;

  assign apb_write_done = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr;
  assign element_write  = apb_write_done && s_apb_paddr[17:14] == 4'b0100 && s_apb_paddr[3:2] == 2'd3;
  assign element_index = s_apb_paddr[12:4];

  always_ff @(posedge clk) begin
    if (element_write && element_index < CHANNELS_LIMIT)
      element_normal[s_apb_paddr[13]][element_index] <= s_apb_pwdata;
  end

  // Beam entries as they arrive, by slot and beam
  logic [39:0] request_addr  [          8];
  logic [ 2:0] request_head;
  logic [ 2:0] request_tail;
  logic [ 7:0] beat_count;
  logic [39:0] beat_addr;
  logic [10:0] slot_offset;
  logic [ 5:0] beam_index;

  logic [28:0] beam_slot     [BEAMS_LIMIT];
  logic [39:0] beam_origin   [BEAMS_LIMIT];
  logic [31:0] beam_direction[BEAMS_LIMIT];
  logic [19:0] beam_centre   [BEAMS_LIMIT];
  logic [15:0] beam_drift    [BEAMS_LIMIT];
  logic        beam_mode     [BEAMS_LIMIT];

  assign beat_addr   = request_addr[request_head] + {28'd0, beat_count, 4'd0};
  assign slot_offset = beat_addr[10:0];
  assign beam_index  = 6'((slot_offset - 11'h080) >> 5);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_head <= 3'd0;
      request_tail <= 3'd0;
      beat_count   <= 8'd0;
    end else begin
      if (desc_rq_valid && desc_rq_ready) begin
        request_addr[request_tail] <= desc_rq_addr;
        request_tail <= request_tail + 3'd1;
      end
      if (desc_rd_valid) begin
        beat_count <= desc_rd_last ? 8'd0 : beat_count + 8'd1;
        if (desc_rd_last) request_head <= request_head + 3'd1;
        if (slot_offset >= 11'h080 && beam_index < BEAMS_LIMIT) begin
          beam_slot[beam_index] <= beat_addr[39:11];
          if (!slot_offset[4]) begin
            beam_origin[beam_index]    <= {desc_rd_data[51:32], desc_rd_data[19:0]};
            beam_direction[beam_index] <= desc_rd_data[95:64];
            beam_centre[beam_index]    <= desc_rd_data[115:96];
          end else begin
            beam_drift[beam_index] <= desc_rd_data[15:0];
            beam_mode[beam_index]  <= desc_rd_data[96+`DWD_BEAM_ACCUMULATE];
          end
        end
      end
    end
  end

  // Geometry of the event at commit
  logic curved;
  logic beams_whole;
  logic one_origin;
  logic one_centre;
  logic drifting;
  logic fanned;
  logic modes_mixed;
  logic [5:0] beam_count;
  logic [8:0] channel_count;
  logic table_bank;

  assign beam_count    = control[`DWD_CTL_BEAMS];
  assign channel_count = 9'(groups) * 9'(LANES);
  assign table_bank    = control[`DWD_CTL_BANK];

  always_comb begin
    curved = 1'b0;
    for (int e = 1; e < CHANNELS_LIMIT; e++) begin
      if (e < channel_count && element_normal[table_bank][e] != element_normal[table_bank][0])
        curved = 1'b1;
    end
    beams_whole = 1'b1;
    one_origin  = 1'b1;
    one_centre  = 1'b1;
    drifting    = 1'b0;
    fanned      = 1'b0;
    modes_mixed = 1'b0;
    for (int b = 0; b < BEAMS_LIMIT; b++) begin
      if (b < beam_count) begin
        if (beam_slot[b] != commit_slot) beams_whole = 1'b0;
        if (beam_origin[b] != beam_origin[0]) one_origin = 1'b0;
        if (beam_centre[b] != beam_centre[0]) one_centre = 1'b0;
        if (beam_drift[b] != 16'd0) drifting = 1'b1;
        if (beam_direction[b] != beam_direction[0]) fanned = 1'b1;
        if (beam_mode[b] != beam_mode[0]) modes_mixed = 1'b1;
      end
    end
  end

  // Completed events
  event_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      stat_done && stat_flags == 11'd1 << `DWD_ST_DONE);

  // Line modes and transmits
  rf_lines :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && !control[`DWD_CTL_IQ]);
  iq_lines :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && control[`DWD_CTL_IQ]);
  iq_decimation :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && control[`DWD_CTL_IQ] && control[`DWD_CTL_DECIMATION] > 3'd1);
  tx_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && control[`DWD_CTL_TX_MODEL] == `DWD_TX_PLANE);
  tx_focused :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && control[`DWD_CTL_TX_MODEL] == `DWD_TX_FOCUSED);
  tx_diverging :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && control[`DWD_CTL_TX_MODEL] == `DWD_TX_DIVERGING);

  // Arrays
  array_convex :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && curved);
  array_phased :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && !curved && beams_whole && one_origin && one_centre && !drifting && fanned);
  array_linear :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && !curved && beams_whole && (drifting || !one_centre));

  // Beam passes
  passes_1 :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && passes == 4'd1);
  passes_2 :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && passes == 4'd2);
  passes_3 :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && passes == 4'd3);
  passes_4 :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && passes == 4'd4);

  // Invalid descriptors, one cover per check
  logic rejected;
  assign rejected = commit && !commit_ok;

  invalid_groups_zero :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && groups == 5'd0);
  invalid_groups_over :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && groups > GROUPS_LIMIT);
  invalid_tx_model :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && control[`DWD_CTL_TX_MODEL] == 2'd3);
  invalid_capture_length :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && capture[`DWD_CAP_LENGTH] == 16'd0);
  invalid_cycles :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && (cycles < 6'd8 || cycles > 6'd48));
  invalid_cost :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && cost > {3'd0, cycles});
  invalid_scale :
  cover property (@(posedge clk) disable iff (!rst_n)
      rejected && scale[`DWD_SCALE_W-1:0] == {`DWD_SCALE_W{1'b0}});
  invalid_aperture :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && aperture[`DWD_AP_SLOPE] == 16'd0);
  invalid_tx_direction :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && ($signed(
      tx_direction[15:0]
  ) < -SIN_LIMIT || $signed(
      tx_direction[15:0]
  ) > SIN_LIMIT));
  invalid_beams :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && !beams_ok);
  invalid_beam_entry :
  cover property (@(posedge clk) disable iff (!rst_n) rejected && beams_ok && !beam_fields_ok);

  // Capture and output shapes
  capture_odd_length :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && capture[17:16] != 2'd0);
  short_last_tile :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && output_word[5:0] != 6'd0);
  wide_then_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && groups < groups_last);

  // Status flags
  status_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_INVALID]);
  status_missed :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_MISSED]);
  status_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_OVERRUN]);
  status_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_BUS_ERROR]);
  status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_ABORTED]);
  status_fire_early :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_FIRE_EARLY]);
  status_range :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_RANGE]);
  status_spread :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_SPREAD]);
  status_compound_broken :
  cover property (@(posedge clk) disable iff (!rst_n)
      stat_done && stat_flags[`DWD_ST_COMPOUND_BROKEN]);
  status_framing :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && stat_flags[`DWD_ST_FRAMING]);
  clean_after_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      stat_done && overrun_last && stat_flags == 11'd1 << `DWD_ST_DONE);

  // Fires and the ring
  fire_debt_owed :
  cover property (@(posedge clk) disable iff (!rst_n) fire_debt != 16'd0);
  fire_before_enable :
  cover property (@(posedge clk) disable iff (!rst_n) ignored_fire && !enabled_once);
  fire_while_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) ignored_fire && stopped_once);
  ring_restart :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_enable && !enable_last && stopped_once);
  ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done && head_wraps);

  // Reset with events live, and an access right after it
  reset_mid_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(events_live != 3'd0));
  apb_after_reset :
  cover property (@(posedge clk) rst_n && $past(!rst_n) && s_apb_psel);

  // Bus errors
  descriptor_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) desc_rd_valid && desc_rd_err);
  line_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) flag_valid_dma && flag_bits_dma[`DWD_ST_BUS_ERROR]);
  status_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) stat_wb_valid && stat_wb_err);

  // Channel ingest
  beat_repeated :
  cover property (@(posedge clk) disable iff (!rst_n) beat_out_of_order && beat_group < beat_expected);
  beat_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_zero_missing || (beat_out_of_order && beat_group > beat_expected));
  framing_in_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_in_wait && (beat_out_of_order || beat_zero_missing));
  saturation :
  cover property (@(posedge clk) disable iff (!rst_n) trim_turn && trim_clip != '0);
  mute :
  cover property (@(posedge clk) disable iff (!rst_n) trim_turn && trim_mute != '0);

  // APB
  apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr);
  apb_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_pstrb != 4'hF);
  busy_bank_access :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_access && regs_table_hit && bank_busy[regs_table_bank]);

  // Engine and DMA
  zero_apodization_tile :
  cover property (@(posedge clk) disable iff (!rst_n) ab_valid && ab_ready && ab_active == '0);
  compound_read_waits :
  cover property (@(posedge clk) disable iff (!rst_n) dma_read_waits && dma_read_blocked);
  back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) evt_accept && (engine_open & ~(4'd1 << evt_tag)) != 4'd0);

  // Retrospective transmit focusing
  tx_virtual :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && control[`DWD_CTL_TX_MODEL] == `DWD_TX_VIRTUAL);
  per_beam_mixed :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && control[`DWD_CTL_PER_BEAM] && beams_whole && modes_mixed);

  // Branch of every beam unit's block in the focusing generator, and a beam
  // that leaves a block's activity mask for want of transmit weight
  localparam logic [1:0] BRANCH_NEAR = 2'd1;
  localparam logic [1:0] BRANCH_ZONE = 2'd2;
  localparam logic [1:0] BRANCH_FAR = 2'd3;

  logic [2:0] branch_seen;

  always_comb begin
    branch_seen = 3'd0;
    for (int u = 0; u < UNITS; u++) begin
      if (virtual_branch[2*u+:2] == BRANCH_NEAR) branch_seen[0] = 1'b1;
      if (virtual_branch[2*u+:2] == BRANCH_ZONE) branch_seen[1] = 1'b1;
      if (virtual_branch[2*u+:2] == BRANCH_FAR) branch_seen[2] = 1'b1;
    end
  end

  branch_near :
  cover property (@(posedge clk) disable iff (!rst_n) virtual_planned && branch_seen[0]);
  branch_zone :
  cover property (@(posedge clk) disable iff (!rst_n) virtual_planned && branch_seen[1]);
  branch_far :
  cover property (@(posedge clk) disable iff (!rst_n) virtual_planned && branch_seen[2]);
  tx_beam_out_of_mask :
  cover property (@(posedge clk) disable iff (!rst_n) tx_mask_removed);

  // Broken bit of each set, as the status record of an event of that set shows it
  set_broken_0 :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid && record_broken && record_set == 2'd0);
  set_broken_1 :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid && record_broken && record_set == 2'd1);
  set_broken_2 :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid && record_broken && record_set == 2'd2);
  set_broken_3 :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid && record_broken && record_set == 2'd3);

  // A line write whose address is taken within 16 cycles of the response to an
  // earlier write of the same 2 KiB block. Responses come in order, as every
  // write carries ID 0, so a queue of the blocks taken gives each response's.
  localparam integer WRITES_LIMIT = 16;

  logic [`DWD_AXI_ADDR_W-12:0] write_blocks[WRITES_LIMIT];
  logic [                 3:0] write_head;
  logic [                 3:0] write_tail;
  logic [`DWD_AXI_ADDR_W-12:0] answered_block;
  logic [                 4:0] since_answer;
  logic                        aw_taken;
  logic                        line_write;

  assign aw_taken   = m_axi_awvalid && m_axi_awready;
  assign line_write = !(m_axi_awlen == 8'd0 && m_axi_awaddr[10:0] == 11'h070);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_head   <= 4'd0;
      write_tail   <= 4'd0;
      since_answer <= 5'd31;
    end else begin
      if (aw_taken) begin
        write_blocks[write_tail] <= m_axi_awaddr[`DWD_AXI_ADDR_W-1:11];
        write_tail <= write_tail + 4'd1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        answered_block <= write_blocks[write_head];
        write_head <= write_head + 4'd1;
        since_answer <= 5'd0;
      end else if (since_answer != 5'd31) begin
        since_answer <= since_answer + 5'd1;
      end
    end
  end

  write_after_write_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_taken && line_write && since_answer < 5'd16 && m_axi_awaddr[`DWD_AXI_ADDR_W-1:11] == answered_block);

  // Aborts against a status write queued on AW behind a line write that waits
  // there. A status write is the single beat at slot offset 0x070.
  localparam logic [7:0] LONG_WAIT = 8'd100;

  logic       abort_done;
  logic       abort_done_last;
  logic       aw_waiting;
  logic       aw_waiting_last;
  logic [7:0] aw_wait;
  logic [4:0] since_long_wait;
  logic       status_aw_first;

  assign abort_done = apb_write_done && s_apb_paddr == 18'h00008 && s_apb_pstrb[0] && s_apb_pwdata[1];
  assign aw_waiting = m_axi_awvalid && !m_axi_awready;
  assign status_aw_first = m_axi_awvalid && !aw_waiting_last && m_axi_awaddr[10:0] == 11'h070 &&
      m_axi_awlen == 8'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_done_last <= 1'b0;
      aw_waiting_last <= 1'b0;
      aw_wait         <= 8'd0;
      since_long_wait <= 5'd31;
    end else begin
      abort_done_last <= abort_done;
      aw_waiting_last <= aw_waiting;
      if (!aw_waiting) aw_wait <= 8'd0;
      else if (aw_wait != 8'hFF) aw_wait <= aw_wait + 8'd1;
      if (m_axi_awvalid && m_axi_awready && aw_wait >= LONG_WAIT) since_long_wait <= 5'd0;
      else if (since_long_wait != 5'd31) since_long_wait <= since_long_wait + 5'd1;
    end
  end

  abort_aw_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) abort_done && aw_waiting && aw_wait >= LONG_WAIT);
  abort_status_issue_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_done_last && status_aw_first && since_long_wait < 5'd16);

endmodule

bind dwd_top dwd_cover #(
    .LANES(LANES),
    .UNITS(UNITS)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pwrite     (s_apb_pwrite),
    .s_apb_paddr      (s_apb_paddr),
    .s_apb_pwdata     (s_apb_pwdata),
    .s_apb_pstrb      (s_apb_pstrb),
    .s_apb_pslverr    (s_apb_pslverr),
    .regs_access      (u_regs.access),
    .regs_table_hit   (u_regs.table_hit),
    .regs_table_bank  (u_regs.table_bank),
    .bank_busy        (u_regs.bank_busy),
    .ctrl_enable      (u_seq.ctrl_enable),
    .tx_fire          (u_seq.tx_fire),
    .ignored_fire     (u_seq.fire_ignore),
    .fire_debt        (u_seq.fire_debt),
    .events_live      (u_seq.events_live),
    .stat_done        (u_seq.stat_done),
    .stat_flags       (u_seq.stat_flags),
    .head_wraps       (u_seq.u_status.head_plus >= u_seq.ring_size),
    .desc_rq_valid    (u_seq.desc_rq_valid),
    .desc_rq_ready    (u_seq.desc_rq_ready),
    .desc_rq_addr     (u_seq.desc_rq_addr),
    .desc_rd_valid    (u_seq.desc_rd_valid),
    .desc_rd_data     (u_seq.desc_rd_data),
    .desc_rd_last     (u_seq.desc_rd_last),
    .desc_rd_err      (u_seq.desc_rd_err),
    .stat_wb_valid    (u_seq.stat_wb_valid),
    .stat_wb_err      (u_seq.stat_wb_err),
    .flag_valid_dma   (u_seq.flag_valid_dma),
    .flag_bits_dma    (u_seq.flag_bits_dma),
    .evt_accept       (evt_accept),
    .evt_tag          (evt_tag),
    .lines_done       (lines_done),
    .lines_done_tag   (lines_done_tag),
    .commit           (u_seq.u_fetch.commit),
    .commit_ok        (u_seq.u_fetch.commit_ok),
    .commit_slot      (u_seq.u_fetch.commit_slot),
    .header           (u_seq.u_fetch.hdr),
    .passes           (u_seq.u_fetch.passes),
    .cost             (u_seq.u_fetch.cost),
    .beams_ok         (u_seq.u_fetch.beams_ok_reg),
    .beam_fields_ok   (u_seq.u_fetch.beam_fields_ok_reg),
    .beat_out_of_order(u_ingest.out_of_order),
    .beat_group       (u_ingest.beat_group),
    .beat_expected    (u_ingest.expect_reg),
    .beat_zero_missing(u_ingest.zero_missing),
    .beat_in_wait     (u_ingest.follow_reg && !u_ingest.window_reg),
    .trim_turn        (u_ingest.u_trim.t3_turn_reg),
    .trim_clip        (u_ingest.u_trim.t3_clip),
    .trim_mute        (u_ingest.u_trim.t3_mute_reg),
    .ab_valid         (u_apod.ab_valid),
    .ab_ready         (u_apod.ab_ready),
    .ab_active        (u_apod.ab_active),
    .dma_read_waits   (u_dma.u_order.read_head_valid),
    .dma_read_blocked (u_dma.u_order.read_blocked),
    .virtual_planned  (u_focus.u_planner.u_issue.u_virtual.virtual_source),
    .virtual_branch   (u_focus.u_planner.u_issue.u_virtual.branch),
    .tx_mask_removed  (u_apod.tx_mask_removed),
    .record_valid     (u_seq.stat_wd_valid),
    .record_broken    (u_seq.stat_wd_data[`DWD_ST_COMPOUND_BROKEN]),
    .record_set       (u_seq.entry_set[2*u_seq.head_tag+:2]),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready)
);
