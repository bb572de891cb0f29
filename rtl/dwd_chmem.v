// Channel memory: one bank per lane and the arrival tracker. A write issued in
// cycle t is registered here and written in cycle t+1, and a refill accepted
// in cycle t+1 or later sees it. Answers come three cycles after acceptance.

`include "dwd_defs.vh"

module dwd_chmem #(
    parameter integer LANES = 16,
    parameter integer UNITS = 8
) (
    input wire clk,
    input wire rst_n,

    // words from the ingest
    input wire                                 wr_valid,
    input wire [((LANES == 16) ? 4 : 3) - 1:0] wr_group,
    input wire [                          8:0] wr_slot,
    input wire [               `DWD_TAG_W-1:0] wr_tag,
    input wire [                 64*LANES-1:0] wr_data,

    // capture starts and reports
    input wire                  cap_valid,
    input wire                  cap_start,
    input wire [`DWD_TAG_W-1:0] cap_tag,
    input wire                  cap_begin,
    input wire                  cap_end,
    input wire [`DWD_TAG_W-1:0] cap_report_tag,
    input wire [           4:0] cap_report_groups,
    input wire [          15:0] cap_end_samples,

    // refill ports
    input  wire [                        LANES-1:0] rq_valid,
    output wire [                        LANES-1:0] rq_ready,
    input  wire [             `DWD_TAG_W*LANES-1:0] rq_tag,
    input  wire [((LANES == 16) ? 4 : 3)*LANES-1:0] rq_group,
    input  wire [                     16*LANES-1:0] rq_word,
    output wire [                        LANES-1:0] rs_valid,
    output wire [                     64*LANES-1:0] rs_data,
    output wire [                      2*LANES-1:0] rs_status,

    // first-block hold
    output wire [           15:0] landed_samples,
    output wire [ `DWD_TAG_W-1:0] landed_tag,
    output wire [`DWD_EVENTS-1:0] capture_open
);

  `include "dwd_build.vh"

  genvar lane;

  // write stage
  reg                   write_valid_reg;
  reg [BANK_ADDR_W-1:0] write_address_reg;
  reg [   64*LANES-1:0] write_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= wr_valid;
    end
  end

  always @(posedge clk) begin
    write_address_reg <= {wr_group, wr_slot};
    write_data_reg    <= wr_data;
  end

  wire [BANK_ADDR_W*LANES-1:0] read_address;
  wire [          2*LANES-1:0] read_status;

  dwd_arrival_tracker #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cap_valid        (cap_valid),
      .cap_start        (cap_start),
      .cap_tag          (cap_tag),
      .wr_valid         (wr_valid),
      .wr_group         (wr_group),
      .wr_tag           (wr_tag),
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
      .read_address     (read_address),
      .read_status      (read_status),
      .landed_samples   (landed_samples),
      .landed_tag       (landed_tag),
      .capture_open     (capture_open)
  );

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank
      dwd_chmem_bank #(
          .LANES(LANES),
          .UNITS(UNITS)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_valid  (write_valid_reg),
          .write_address(write_address_reg),
          .write_data   (write_data_reg[64*lane+:64]),
          .read_valid   (rq_valid[lane] && rq_ready[lane]),
          .read_address (read_address[BANK_ADDR_W*lane+:BANK_ADDR_W]),
          .read_status  (read_status[2*lane+:2]),
          .rs_valid     (rs_valid[lane]),
          .rs_data      (rs_data[64*lane+:64]),
          .rs_status    (rs_status[2*lane+:2])
      );
    end
  endgenerate

endmodule
