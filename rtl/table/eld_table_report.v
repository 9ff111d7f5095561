// Report table with two parity slots

`include "eld_defs.vh"

module eld_table_report #(
    parameter NUM_PORTS       = 8,
    // Kept for a uniform parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter ONUS_PER_PORT   = 256,
    /* verilator lint_on UNUSEDPARAM */
    parameter ALLOCS_PER_PORT = 1024
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // DBA read
    input  wire                        dba_rd_valid,
    output wire                        dba_rd_ready,
    input  wire [     `ELD_PORT_W-1:0] dba_rd_port,
    input  wire [    `ELD_ALLOC_W-1:0] dba_rd_index,
    input  wire                        dba_rd_slot,
    output wire                        dba_rsp_valid,
    output wire [`ELD_SLOT_DATA_W-1:0] dba_rsp_data,
    output wire                        dba_rsp_ue,

    // Ingest write
    input  wire                        ing_wr_valid,
    output wire                        ing_wr_ready,
    input  wire [     `ELD_PORT_W-1:0] ing_wr_port,
    input  wire [    `ELD_ALLOC_W-1:0] ing_wr_index,
    input  wire                        ing_wr_slot,
    input  wire [`ELD_SLOT_DATA_W-1:0] ing_wr_data,

    // Host
    input  wire                          host_req_valid,
    output wire                          host_req_ready,
    input  wire                          host_req_write,
    input  wire [                   2:0] host_req_table,
    input  wire [       `ELD_PORT_W-1:0] host_req_port,
    input  wire [      `ELD_ALLOC_W-1:0] host_req_index,
    input  wire                          host_req_word,
    // Unused: the report window is read-only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `ELD_AXIL_DATA_W-1:0] host_req_wdata,
    input  wire [`ELD_AXIL_DATA_W/8-1:0] host_req_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                          host_rsp_valid,
    output wire [  `ELD_AXIL_DATA_W-1:0] host_rsp_rdata,
    output wire [                   1:0] host_rsp_resp,

    // Scrubber
    input wire        scrub_enable,
    input wire [15:0] scrub_interval,

    // Fault injection
    input  wire        inject_arm,
    input  wire        inject_double,
    input  wire        store_wait,
    input  wire        store_double,
    input  wire [16:0] store_target,
    output wire        store_taken,

    // Error events
    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [ 3:0] ev_record,
    output wire [ 1:0] ev_sev,
    output wire [ 7:0] ev_ierr,
    output wire [63:0] ev_addr,
    output wire        ev_covered,
    output wire [ 1:0] ev_lost
);

  // Host table select
  localparam [2:0] TABLE_REPORT = 3'd2;

  // Every DBA read is followed by a clear of the same slot. No ingest write
  // reaches an open clear, because a pass reads only slots whose reports are
  // all written and the next frame's reports after a line reset are discarded.
  /* verilator lint_off PINCONNECTEMPTY */
  eld_table_slots #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .DATA_W         (`ELD_SLOT_DATA_W),
      .CHECK_W        (`ELD_SLOT_CHECK_W),
      .RECORD         (`ELD_REC_REPORT),
      .HOST_TABLE     (TABLE_REPORT),
      .SLOT_ADDR_FLAG (64'h0)
  ) u_slots (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .dba_rd_valid  (dba_rd_valid),
      .dba_rd_ready  (dba_rd_ready),
      .dba_rd_port   (dba_rd_port),
      .dba_rd_index  (dba_rd_index),
      .dba_rd_slot   (dba_rd_slot),
      .dba_rsp_valid (dba_rsp_valid),
      .dba_rsp_data  (dba_rsp_data),
      .dba_rsp_ue    (dba_rsp_ue),
      .wr_valid      (ing_wr_valid),
      .wr_ready      (ing_wr_ready),
      .wr_port       (ing_wr_port),
      .wr_index      (ing_wr_index),
      .wr_slot       (ing_wr_slot),
      .wr_data       (ing_wr_data),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req_write(host_req_write),
      .host_req_table(host_req_table),
      .host_req_port (host_req_port),
      .host_req_index(host_req_index),
      .host_req_word (host_req_word),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_rdata(host_rsp_rdata),
      .host_rsp_resp (host_rsp_resp),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .inject_arm    (inject_arm),
      .inject_double (inject_double),
      .store_wait    (store_wait),
      .store_double  (store_double),
      .store_target  (store_target),
      .store_taken   (store_taken),
      .clear_pending (),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev_record     (ev_record),
      .ev_sev        (ev_sev),
      .ev_ierr       (ev_ierr),
      .ev_addr       (ev_addr),
      .ev_covered    (ev_covered),
      .ev_lost       (ev_lost)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
