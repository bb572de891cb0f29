// APB4 register file with the ring registers, event counters, interrupt and the
// table bus. Every access takes at least one wait state: the first cycle of the
// access phase decodes and checks it, and PREADY rises from a register in the
// next, where a register write takes effect. Table accesses that pass the
// checks go out on the table bus, and PREADY waits for the owner to answer.

`include "dwd_defs.vh"

module dwd_regs #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`DWD_APB_ADDR_W-1:0] s_apb_paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`DWD_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [                2:0] s_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [`DWD_APB_DATA_W-1:0] s_apb_prdata,
    output reg                        s_apb_pready,
    output reg                        s_apb_pslverr,

    output reg irq,

    // ring control to the sequencer
    output reg                        ctrl_enable,
    output reg                        ctrl_abort,
    output reg                        ring_clear,
    output wire [`DWD_AXI_ADDR_W-1:0] ring_base,
    output reg  [               12:0] ring_size,
    output reg  [               11:0] ring_tail,

    // sequencer state
    input wire [11:0] ring_head,
    input wire        ring_running,
    input wire        ring_halted,
    input wire [ 2:0] events_live,
    input wire        capturing,
    input wire [15:0] fire_debt,
    input wire [ 1:0] bank_busy,
    input wire [ 4:0] irq_set,

    // counter increments
    input wire        events_done_inc,
    input wire        missed_fire_inc,
    input wire        ignored_fire_inc,
    input wire        overrun_inc,
    input wire [19:0] spread_add,
    input wire        range_inc,
    input wire        framing_inc,
    input wire        bus_error_read,
    input wire        bus_error_write,
    input wire        invalid_inc,

    // table bus
    output reg                          tbl_valid,
    output reg  [                  2:0] tbl_table,
    output reg                          tbl_bank,
    output reg  [`DWD_TABLE_ADDR_W-1:0] tbl_addr,
    output reg                          tbl_write,
    output reg  [                 31:0] tbl_wdata,
    input  wire                         tbl_ready_ingest,
    input  wire [                 31:0] tbl_rdata_ingest,
    input  wire                         tbl_ready_focus,
    input  wire [                 31:0] tbl_rdata_focus,
    input  wire                         tbl_ready_apod,
    input  wire [                 31:0] tbl_rdata_apod,
    input  wire                         tbl_ready_coef,
    input  wire [                 31:0] tbl_rdata_coef,
    input  wire                         tbl_ready_iq,
    input  wire [                 31:0] tbl_rdata_iq
);

  // verilator lint_off UNUSEDPARAM
  `include "dwd_build.vh"
  // verilator lint_on UNUSEDPARAM

  // register word addresses, PADDR[17:2]
  localparam [15:0] REG_ID = 16'h0000;
  localparam [15:0] REG_BUILD = 16'h0001;
  localparam [15:0] REG_CTRL = 16'h0002;
  localparam [15:0] REG_STATUS = 16'h0003;
  localparam [15:0] REG_IRQ_STATUS = 16'h0004;
  localparam [15:0] REG_IRQ_ENABLE = 16'h0005;
  localparam [15:0] REG_RING_BASE_LO = 16'h0006;
  localparam [15:0] REG_RING_BASE_HI = 16'h0007;
  localparam [15:0] REG_RING_SIZE = 16'h0008;
  localparam [15:0] REG_RING_HEAD = 16'h0009;
  localparam [15:0] REG_RING_TAIL = 16'h000A;
  localparam [15:0] REG_FIRE_DEBT = 16'h000B;
  localparam [15:0] REG_EVENTS_DONE = 16'h0010;
  localparam [15:0] REG_INVALID_EVENTS = 16'h0018;
  localparam [15:0] REG_BANK_BUSY = 16'h0019;

  localparam integer COUNTERS = 9;
  localparam integer CNT_EVENTS_DONE = 0;
  localparam integer CNT_MISSED_FIRES = 1;
  localparam integer CNT_IGNORED_FIRES = 2;
  localparam integer CNT_OVERRUNS = 3;
  localparam integer CNT_SPREAD_OVERFLOWS = 4;
  localparam integer CNT_RANGE_EVENTS = 5;
  localparam integer CNT_FRAMING_ERRORS = 6;
  localparam integer CNT_BUS_ERRORS = 7;
  localparam integer CNT_INVALID_EVENTS = 8;

  localparam [15:0] ID_CODE = 16'h4457;
  localparam [7:0] VERSION_MAJOR = 8'd1;
  localparam [7:0] VERSION_MINOR = 8'd1;
  localparam [31:0] ID_VALUE = {ID_CODE, VERSION_MAJOR, VERSION_MINOR};
  localparam [7:0] BUILD_LANES = LANES[7:0];
  localparam [7:0] BUILD_UNITS = UNITS[7:0];
  localparam [7:0] BUILD_GROUPS = GROUPS_MAX[7:0];
  localparam [7:0] BUILD_BEAMS = BEAMS_MAX[7:0];
  localparam integer IRQ_BITS = 5;
  localparam [12:0] RING_SLOTS_MAX = 13'd4096;

  // table sizes in words
  localparam integer SIZE_ELEMENT = 4 * CHANNELS_MAX;
  localparam integer SIZE_MUTE = CHANNELS_MAX / 32;
  localparam [10:0] SIZE_ELEMENT_M1 = SIZE_ELEMENT[10:0] - 11'd1;
  localparam [10:0] SIZE_WINDOW_M1 = `DWD_APOD_WINDOW_ENTRIES - 1;
  localparam [10:0] SIZE_FIR_M1 = `DWD_FIR_TAPS * `DWD_FIR_PHASES - 1;
  localparam [10:0] SIZE_IQ_FIR_M1 = `DWD_IQ_TAPS - 1;
  localparam [10:0] SIZE_TRIM_M1 = CHANNELS_MAX[10:0] - 11'd1;
  localparam [10:0] SIZE_MUTE_M1 = SIZE_MUTE[10:0] - 11'd1;
  localparam [10:0] SIZE_TX_WINDOW_M1 = `DWD_APOD_WINDOW_ENTRIES - 1;
  localparam [15:0] SATURATION_FIRST = 16'h3000;
  localparam [15:0] SATURATION_LAST = 16'h3000 + CHANNELS_MAX[15:0] - 16'd1;
  localparam [15:0] TABLE_FIRST = 16'h4000;
  localparam [15:0] TABLE_LAST = 16'hAFFF;

  // The saturation counters ride the table bus on the one code no table uses.
  localparam [2:0] TABLE_SATURATION = `DWD_TABLE_SATURATION;

  // register state
  reg [31:11] ring_base_lo_reg;
  reg [7:0] ring_base_hi_reg;
  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg [31:0] counter_reg[0:COUNTERS-1];
  reg busy_reg;
  reg commit_reg;

  assign ring_base = {ring_base_hi_reg, ring_base_lo_reg, 11'd0};

  // access phase, first cycle
  wire access = s_apb_psel && s_apb_penable && !s_apb_pready && !busy_reg;
  wire [15:0] word = s_apb_paddr[17:2];
  wire [31:0] wdata = s_apb_pwdata;
  wire [3:0] strb = s_apb_pstrb;
  wire [31:0] strb_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] merged_size = ({19'd0, ring_size} & ~strb_mask) | (wdata & strb_mask);
  wire [31:0] merged_tail = ({20'd0, ring_tail} & ~strb_mask) | (wdata & strb_mask);
  // verilator lint_on UNUSEDSIGNAL
  wire ring_idle = !ctrl_enable && (events_live == 3'd0);

  // table decode
  wire table_region = (word >= TABLE_FIRST) && (word <= TABLE_LAST);
  // verilator lint_off UNUSEDSIGNAL
  wire [15:0] table_offset = word - TABLE_FIRST;
  // verilator lint_on UNUSEDSIGNAL
  wire [2:0] table_code = table_offset[14:12];
  wire table_bank = table_offset[11];
  wire [`DWD_TABLE_ADDR_W-1:0] table_word = table_offset[10:0];
  reg table_word_ok;

  always @(*) begin
    case (table_code)
      `DWD_TABLE_ELEMENT: table_word_ok = table_word <= SIZE_ELEMENT_M1;
      `DWD_TABLE_WINDOW: table_word_ok = table_word <= SIZE_WINDOW_M1;
      `DWD_TABLE_FIR: table_word_ok = table_word <= SIZE_FIR_M1;
      `DWD_TABLE_IQ_FIR: table_word_ok = table_word <= SIZE_IQ_FIR_M1;
      `DWD_TABLE_TRIM: table_word_ok = table_word <= SIZE_TRIM_M1;
      `DWD_TABLE_MUTE: table_word_ok = table_word <= SIZE_MUTE_M1;
      `DWD_TABLE_TX_WINDOW: table_word_ok = table_word <= SIZE_TX_WINDOW_M1;
      default: table_word_ok = 1'b0;
    endcase
  end

  wire saturation_hit = (word >= SATURATION_FIRST) && (word <= SATURATION_LAST);
  // verilator lint_off UNUSEDSIGNAL
  wire [15:0] saturation_offset = word - SATURATION_FIRST;
  // verilator lint_on UNUSEDSIGNAL
  wire table_hit = table_region && table_word_ok;
  wire table_refused = bank_busy[table_bank] || (s_apb_pwrite && (strb != 4'hF));
  wire table_go = access && ((table_hit && !table_refused) || saturation_hit);

  // register decode
  wire counter_hit = (word >= REG_EVENTS_DONE) && (word <= REG_INVALID_EVENTS);
  wire [3:0] counter_index = word[3:0];
  reg reg_hit;
  reg reg_write_error;
  integer counter_read;
  reg [31:0] reg_rdata;

  always @(*) begin
    reg_hit = 1'b1;
    reg_write_error = 1'b0;
    reg_rdata = 32'd0;
    if (counter_hit) begin
      for (counter_read = 0; counter_read < COUNTERS; counter_read = counter_read + 1) begin
        if (counter_index == counter_read[3:0]) reg_rdata = counter_reg[counter_read];
      end
    end else begin
      case (word)
        REG_ID: begin
          reg_rdata = ID_VALUE;
          reg_write_error = 1'b1;
        end
        REG_BUILD: begin
          reg_rdata = {BUILD_BEAMS, BUILD_GROUPS, BUILD_UNITS, BUILD_LANES};
          reg_write_error = 1'b1;
        end
        REG_CTRL: begin
          reg_rdata = {31'd0, ctrl_enable};
          reg_write_error = strb[0] && wdata[0] && !wdata[1] && !ctrl_enable &&
              (events_live != 3'd0);
        end
        REG_STATUS: begin
          reg_rdata = {26'd0, capturing, events_live, ring_halted, ring_running};
          reg_write_error = 1'b1;
        end
        REG_IRQ_STATUS: reg_rdata = {{(32 - IRQ_BITS) {1'b0}}, irq_status_reg};
        REG_IRQ_ENABLE: reg_rdata = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_reg};
        REG_RING_BASE_LO: begin
          reg_rdata = {ring_base_lo_reg, 11'd0};
          reg_write_error = !ring_idle;
        end
        REG_RING_BASE_HI: begin
          reg_rdata = {24'd0, ring_base_hi_reg};
          reg_write_error = !ring_idle;
        end
        REG_RING_SIZE: begin
          reg_rdata = {19'd0, ring_size};
          reg_write_error = !ring_idle || (merged_size[12:0] == 13'd0) ||
              (merged_size[12:0] > RING_SLOTS_MAX);
        end
        REG_RING_HEAD: begin
          reg_rdata = {20'd0, ring_head};
          reg_write_error = 1'b1;
        end
        REG_RING_TAIL: begin
          reg_rdata = {20'd0, ring_tail};
          reg_write_error = {1'b0, merged_tail[11:0]} >= ring_size;
        end
        REG_FIRE_DEBT: begin
          reg_rdata = {16'd0, fire_debt};
          reg_write_error = 1'b1;
        end
        REG_BANK_BUSY: begin
          reg_rdata = {30'd0, bank_busy};
          reg_write_error = 1'b1;
        end
        default: reg_hit = 1'b0;
      endcase
    end
  end

  wire reg_error = !reg_hit || (s_apb_pwrite && reg_write_error);
  wire access_error = !saturation_hit && !(table_hit && !table_refused) &&
      (table_region || reg_error);

  // response
  wire table_answer = tbl_valid && (tbl_ready_ingest || tbl_ready_focus || tbl_ready_apod ||
      tbl_ready_coef || tbl_ready_iq);
  wire [31:0] table_rdata =
      ({32{tbl_ready_ingest}} & tbl_rdata_ingest) |
      ({32{tbl_ready_focus}} & tbl_rdata_focus) |
      ({32{tbl_ready_apod}} & tbl_rdata_apod) |
      ({32{tbl_ready_coef}} & tbl_rdata_coef) |
      ({32{tbl_ready_iq}} & tbl_rdata_iq);

  always @(posedge clk) begin
    if (!rst_n) begin
      s_apb_pready <= 1'b0;
      s_apb_pslverr <= 1'b0;
      s_apb_prdata <= 32'd0;
      busy_reg <= 1'b0;
      commit_reg <= 1'b0;
      tbl_valid <= 1'b0;
      tbl_table <= 3'd0;
      tbl_bank <= 1'b0;
      tbl_addr <= {`DWD_TABLE_ADDR_W{1'b0}};
      tbl_write <= 1'b0;
      tbl_wdata <= 32'd0;
    end else begin
      s_apb_pready <= 1'b0;
      s_apb_pslverr <= 1'b0;
      commit_reg <= 1'b0;
      if (access && !table_go) begin
        s_apb_pready <= 1'b1;
        s_apb_pslverr <= access_error;
        s_apb_prdata <= (s_apb_pwrite || access_error) ? 32'd0 : reg_rdata;
        commit_reg <= s_apb_pwrite && !access_error;
      end
      if (table_go) begin
        busy_reg  <= 1'b1;
        tbl_valid <= 1'b1;
        tbl_write <= s_apb_pwrite;
        tbl_wdata <= wdata;
        if (saturation_hit) begin
          tbl_table <= TABLE_SATURATION;
          tbl_bank  <= 1'b0;
          tbl_addr  <= saturation_offset[`DWD_TABLE_ADDR_W-1:0];
        end else begin
          tbl_table <= table_code;
          tbl_bank  <= table_bank;
          tbl_addr  <= table_word;
        end
      end
      if (table_answer) begin
        busy_reg <= 1'b0;
        tbl_valid <= 1'b0;
        s_apb_pready <= 1'b1;
        s_apb_prdata <= tbl_write ? 32'd0 : table_rdata;
      end
    end
  end

  // Register writes take effect in the cycle that completes the access. The
  // APB inputs are still held then, so they are used directly.
  wire reg_write = commit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_abort <= 1'b0;
      ring_clear <= 1'b0;
      ring_base_lo_reg <= 21'd0;
      ring_base_hi_reg <= 8'd0;
      ring_size <= 13'd1;
      ring_tail <= 12'd0;
      irq_enable_reg <= {IRQ_BITS{1'b0}};
    end else begin
      ctrl_abort <= 1'b0;
      ring_clear <= 1'b0;
      if (reg_write) begin
        case (word)
          REG_CTRL: begin
            if (strb[0]) begin
              ctrl_enable <= wdata[0] && !wdata[1];
              ctrl_abort  <= wdata[1];
            end
          end
          REG_IRQ_ENABLE: begin
            if (strb[0]) irq_enable_reg <= wdata[IRQ_BITS-1:0];
          end
          REG_RING_BASE_LO: begin
            ring_base_lo_reg <= (ring_base_lo_reg & ~strb_mask[31:11]) |
                (wdata[31:11] & strb_mask[31:11]);
          end
          REG_RING_BASE_HI: begin
            if (strb[0]) ring_base_hi_reg <= wdata[7:0];
          end
          REG_RING_SIZE: begin
            ring_size  <= merged_size[12:0];
            ring_tail  <= 12'd0;
            ring_clear <= 1'b1;
          end
          REG_RING_TAIL: ring_tail <= merged_tail[11:0];
          default: begin
          end
        endcase
      end
    end
  end

  // interrupt status, a set pulse wins over a clear
  wire irq_clear = reg_write && (word == REG_IRQ_STATUS) && strb[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~({IRQ_BITS{irq_clear}} & wdata[IRQ_BITS-1:0])) | irq_set;
      irq <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Counters. A clear keeps the increment of its own cycle so that no event is
  // lost.
  reg [19:0] counter_add[0:COUNTERS-1];

  always @(*) begin
    counter_add[CNT_EVENTS_DONE] = {19'd0, events_done_inc};
    counter_add[CNT_MISSED_FIRES] = {19'd0, missed_fire_inc};
    counter_add[CNT_IGNORED_FIRES] = {19'd0, ignored_fire_inc};
    counter_add[CNT_OVERRUNS] = {19'd0, overrun_inc};
    counter_add[CNT_SPREAD_OVERFLOWS] = spread_add;
    counter_add[CNT_RANGE_EVENTS] = {19'd0, range_inc};
    counter_add[CNT_FRAMING_ERRORS] = {19'd0, framing_inc};
    counter_add[CNT_BUS_ERRORS] = {18'd0, bus_error_read} + {18'd0, bus_error_write};
    counter_add[CNT_INVALID_EVENTS] = {19'd0, invalid_inc};
  end

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      wire clear = reg_write && counter_hit && (counter_index == counter);
      wire [32:0] sum = {1'b0, counter_reg[counter]} + {13'd0, counter_add[counter]};
      always @(posedge clk) begin
        if (!rst_n) begin
          counter_reg[counter] <= 32'd0;
        end else if (clear) begin
          counter_reg[counter] <= {12'd0, counter_add[counter]};
        end else begin
          counter_reg[counter] <= sum[32] ? 32'hFFFFFFFF : sum[31:0];
        end
      end
    end
  endgenerate

endmodule
