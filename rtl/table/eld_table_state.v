// DBA state table

`include "eld_defs.vh"

module eld_table_state #(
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
    input  wire                         dba_rd_valid,
    output wire                         dba_rd_ready,
    input  wire [      `ELD_PORT_W-1:0] dba_rd_port,
    // Unused: index bits above the build's size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `ELD_ALLOC_W-1:0] dba_rd_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         dba_rsp_valid,
    output wire [`ELD_STATE_DATA_W-1:0] dba_rsp_data,
    output wire                         dba_rsp_ue,

    // DBA pass-2 write
    input  wire                         dba_wr_valid,
    output wire                         dba_wr_ready,
    input  wire [      `ELD_PORT_W-1:0] dba_wr_port,
    // Unused: index bits above the build's size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `ELD_ALLOC_W-1:0] dba_wr_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`ELD_STATE_DATA_W-1:0] dba_wr_data,

    // Host
    input  wire                          host_req_valid,
    output wire                          host_req_ready,
    input  wire                          host_req_write,
    input  wire [                   2:0] host_req_table,
    input  wire [       `ELD_PORT_W-1:0] host_req_port,
    input  wire [      `ELD_ALLOC_W-1:0] host_req_index,
    input  wire                          host_req_word,
    input  wire                          host_req_high,
    // Unused: the state windows are read-only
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

  localparam DATA_W = `ELD_STATE_DATA_W;
  localparam CHECK_W = `ELD_STATE_CHECK_W;
  localparam PORT_W = `ELD_PORT_W;
  localparam LOCAL_W = $clog2(ALLOCS_PER_PORT);
  localparam DEPTH = NUM_PORTS * ALLOCS_PER_PORT;
  localparam ADDR_W = $clog2(DEPTH);
  localparam WIDE_W = PORT_W + LOCAL_W;
  localparam [3:0] RECORD = `ELD_REC_STATE;

  // Host words of an entry, two in each window
  localparam HOST_WORDS = 4;
  localparam HOST_PAD_W = 64 * HOST_WORDS;

  // Host table select
  localparam [2:0] TABLE_STATE = 3'd3;

  // Host operations of the controller
  localparam [1:0] HOST_READ = 2'd0;

  // Addresses
  // Unused: index bits above the build's size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] dba_rd_wide;
  wire [WIDE_W-1:0] dba_wr_wide;
  wire [WIDE_W-1:0] host_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       1:0] dba_flip;
  wire              ram_store_valid;
  wire [ADDR_W-1:0] ram_store_addr;
  wire [       1:0] ram_store_flip;
  wire              ram_store_taken;

  // Host
  wire              host_in_range;
  wire              host_error;
  wire              host_ctrl_valid;
  wire              host_ctrl_ready;
  wire              host_accept;
  reg  [       1:0] host_word_reg;
  wire              ctrl_host_rsp_valid;
  wire              ctrl_host_rsp_ue;
  wire [DATA_W-1:0] ctrl_rsp_data;
  wire              ctrl_rsp_ue;
  wire              ctrl_ev_lost;
  wire              scrub_tick;

  // Form the RAM addresses
  assign dba_rd_wide = {dba_rd_port, dba_rd_index[LOCAL_W-1:0]};
  assign dba_wr_wide = {dba_wr_port, dba_wr_index[LOCAL_W-1:0]};
  assign host_wide = {host_req_port, host_req_index[LOCAL_W-1:0]};

  assign dba_rsp_data = ctrl_rsp_data;
  assign dba_rsp_ue = ctrl_rsp_ue;

  // Arm the next DBA read or the target entry's write for fault injection
  eld_table_inject #(
      .NUM_PORTS     (NUM_PORTS),
      .LOCAL_W       (LOCAL_W),
      .GLOBAL_LOCAL_W(`ELD_ALLOC_W),
      .NUM_RAMS      (1),
      .ADDR_W        (ADDR_W)
  ) u_inject (
      .clk            (clk),
      .rst            (rst),
      .inject_arm     (inject_arm),
      .inject_double  (inject_double),
      .rd_valid       (dba_rd_valid),
      .rd_ready       (dba_rd_ready),
      .rd_flip        (dba_flip),
      .store_wait     (store_wait),
      .store_double   (store_double),
      .store_target   (store_target),
      .store_taken    (store_taken),
      .ram_store_valid(ram_store_valid),
      .ram_store_addr (ram_store_addr),
      .ram_store_flip (ram_store_flip),
      .ram_store_taken(ram_store_taken)
  );

  // Decode the host request
  assign host_error = !host_in_range || host_req_write;

  eld_table_host #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_ENTRIES(ALLOCS_PER_PORT)
  ) u_host (
      .clk         (clk),
      .rst         (rst),
      .init_done   (init_done),
      .s_valid     (host_req_valid),
      .s_ready     (host_req_ready),
      .s_select    (host_req_table == TABLE_STATE),
      .s_port      (host_req_port),
      .s_index     (host_req_index),
      .s_in_range  (host_in_range),
      .s_local     (host_error),
      .s_local_okay(1'b0),
      .s_hold      (1'b0),
      .s_accept    (host_accept),
      .s_rsp_valid (host_rsp_valid),
      .s_rsp_resp  (host_rsp_resp),
      .m_valid     (host_ctrl_valid),
      .m_ready     (host_ctrl_ready),
      .m_rsp_valid (ctrl_host_rsp_valid),
      .m_rsp_ue    (ctrl_host_rsp_ue)
  );

  // Hold the window and word of the request
  always @(posedge clk) begin
    if (host_accept) begin
      host_word_reg <= {host_req_high, host_req_word};
    end
  end

  // Answer the host with one word of the whole entry
  wire [HOST_PAD_W-1:0] host_entry;

  assign host_entry = {{(HOST_PAD_W - DATA_W) {1'b0}}, ctrl_rsp_data};
  assign host_rsp_rdata = (!ctrl_host_rsp_valid || ctrl_host_rsp_ue) ? {`ELD_AXIL_DATA_W{1'b0}} :
      host_entry[64*host_word_reg+:64];

  // The state table has no read-modify-write or copy client
  /* verilator lint_off PINCONNECTEMPTY */
  eld_table_ctrl #(
      .NUM_PORTS     (NUM_PORTS),
      .LOCAL_W       (LOCAL_W),
      .GLOBAL_LOCAL_W(`ELD_ALLOC_W),
      .DATA_W        (DATA_W),
      .CHECK_W       (CHECK_W),
      .EV_ADDR_FLAGS (64'h0),
      .DEPTH         (DEPTH),
      .ADDR_W        (ADDR_W)
  ) u_ctrl (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .wa_valid       (1'b0),
      .wa_ready       (),
      .wa_addr        ({ADDR_W{1'b0}}),
      .wa_data        ({DATA_W{1'b0}}),
      .wb_valid       (dba_wr_valid),
      .wb_ready       (dba_wr_ready),
      .wb_addr        (dba_wr_wide[ADDR_W-1:0]),
      .wb_data        (dba_wr_data),
      .rd_valid       (dba_rd_valid),
      .rd_ready       (dba_rd_ready),
      .rd_addr        (dba_rd_wide[ADDR_W-1:0]),
      .rd_flip        (dba_flip),
      .rd_rsp_valid   (dba_rsp_valid),
      .rmw_valid      (1'b0),
      .rmw_ready      (),
      .rmw_addr       ({ADDR_W{1'b0}}),
      .rmw_mask       ({DATA_W{1'b0}}),
      .rmw_data       ({DATA_W{1'b0}}),
      .rmw_rsp_valid  (),
      .rmw_rsp_dropped(),
      .host_valid     (host_ctrl_valid),
      .host_ready     (host_ctrl_ready),
      .host_op        (HOST_READ),
      .host_addr      (host_wide[ADDR_W-1:0]),
      .host_mask      ({DATA_W{1'b0}}),
      .host_data      ({DATA_W{1'b0}}),
      .host_rsp_valid (ctrl_host_rsp_valid),
      .host_rsp_ue    (ctrl_host_rsp_ue),
      .cw_valid       (1'b0),
      .cw_ready       (),
      .cw_addr        ({ADDR_W{1'b0}}),
      .cw_data        ({DATA_W{1'b0}}),
      .cw_poison      (1'b0),
      .cr_valid       (1'b0),
      .cr_ready       (),
      .cr_addr        ({ADDR_W{1'b0}}),
      .cr_rsp_valid   (),
      .rsp_data       (ctrl_rsp_data),
      .rsp_ue         (ctrl_rsp_ue),
      .scrub_tick     (scrub_tick),
      .store_valid    (ram_store_valid),
      .store_addr     (ram_store_addr),
      .store_flip     (ram_store_flip),
      .store_taken    (ram_store_taken),
      .ev_valid       (ev_valid),
      .ev_ready       (ev_ready),
      .ev_sev         (ev_sev),
      .ev_ierr        (ev_ierr),
      .ev_addr        (ev_addr),
      .ev_covered     (ev_covered),
      .ev_lost        (ctrl_ev_lost)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pace the scrubber
  eld_table_scrub #(
      .NUM_RAMS(1)
  ) u_scrub (
      .clk           (clk),
      .rst           (rst),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .scrub_tick    (scrub_tick)
  );

  assign ev_record = RECORD;
  assign ev_lost   = {1'b0, ctrl_ev_lost};

endmodule
