// ONU table

`include "eld_defs.vh"

module eld_table_onu #(
    parameter NUM_PORTS       = 8,
    parameter ONUS_PER_PORT   = 256,
    // Kept for a uniform parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter ALLOCS_PER_PORT = 1024
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // DBA read
    input  wire                       dba_rd_valid,
    output wire                       dba_rd_ready,
    input  wire [    `ELD_PORT_W-1:0] dba_rd_port,
    // Unused: index bits above the build's size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `ELD_ONU_W-1:0] dba_rd_onu,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       dba_rsp_valid,
    output wire [`ELD_ONU_DATA_W-1:0] dba_rsp_data,
    output wire                       dba_rsp_ue,

    // Equalization delay update
    input  wire                   rmw_valid,
    output wire                   rmw_ready,
    input  wire [`ELD_PORT_W-1:0] rmw_port,
    // Unused: index bits above the build's size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `ELD_ONU_W-1:0] rmw_onu,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `ELD_EQD_W-1:0] rmw_eqd,
    output wire                   rmw_rsp_valid,
    output wire                   rmw_rsp_dropped,

    // Host
    input  wire                          host_req_valid,
    output wire                          host_req_ready,
    input  wire                          host_req_write,
    input  wire [                   2:0] host_req_table,
    input  wire [       `ELD_PORT_W-1:0] host_req_port,
    input  wire [      `ELD_ALLOC_W-1:0] host_req_index,
    // Unused: an ONU entry is one word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                          host_req_word,
    input  wire [  `ELD_AXIL_DATA_W-1:0] host_req_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`ELD_AXIL_DATA_W/8-1:0] host_req_wstrb,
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

  localparam DATA_W = `ELD_ONU_DATA_W;
  localparam CHECK_W = `ELD_ONU_CHECK_W;
  localparam PORT_W = `ELD_PORT_W;
  localparam LOCAL_W = $clog2(ONUS_PER_PORT);
  localparam DEPTH = NUM_PORTS * ONUS_PER_PORT;
  localparam ADDR_W = $clog2(DEPTH);
  localparam WIDE_W = PORT_W + LOCAL_W;
  localparam [3:0] RECORD = `ELD_REC_ONU;

  // Host table select
  localparam [2:0] TABLE_ONU = 3'd4;

  // Host operations of the controller
  localparam [1:0] HOST_READ = 2'd0;
  localparam [1:0] HOST_WRITE = 2'd1;

  // Equalization delay field
  localparam [DATA_W-1:0] EQD_MASK = {{(DATA_W - `ELD_EQD_W) {1'b0}}, {`ELD_EQD_W{1'b1}}};

  // Addresses
  // Unused: ONU bits above the build's size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] dba_rd_wide;
  wire [WIDE_W-1:0] rmw_wide;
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
  wire [       1:0] host_op;
  reg               host_read_reg;
  wire              ctrl_host_rsp_valid;
  wire              ctrl_host_rsp_ue;
  wire [DATA_W-1:0] ctrl_rsp_data;
  wire              ctrl_rsp_ue;
  wire              ctrl_ev_lost;
  wire              scrub_tick;

  // Form the RAM addresses, taking ONU numbers modulo the build's size
  assign dba_rd_wide = {dba_rd_port, dba_rd_onu[LOCAL_W-1:0]};
  assign rmw_wide = {rmw_port, rmw_onu[LOCAL_W-1:0]};
  assign host_wide = {host_req_port, host_req_index[LOCAL_W-1:0]};

  assign dba_rsp_data = ctrl_rsp_data;
  assign dba_rsp_ue = ctrl_rsp_ue;

  // Arm the next DBA read or the target entry's write for fault injection
  eld_table_inject #(
      .NUM_PORTS     (NUM_PORTS),
      .LOCAL_W       (LOCAL_W),
      .GLOBAL_LOCAL_W(`ELD_ONU_W),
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

  // Decode the host request, a write replacing the whole entry
  assign host_error = !host_in_range || (host_req_write && (host_req_wstrb != 8'hFF));
  assign host_op = host_req_write ? HOST_WRITE : HOST_READ;

  eld_table_host #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_ENTRIES(ONUS_PER_PORT)
  ) u_host (
      .clk         (clk),
      .rst         (rst),
      .init_done   (init_done),
      .s_valid     (host_req_valid),
      .s_ready     (host_req_ready),
      .s_select    (host_req_table == TABLE_ONU),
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

  always @(posedge clk) begin
    if (host_accept) begin
      host_read_reg <= !host_req_write;
    end
  end

  // Answer the host
  assign host_rsp_rdata = (ctrl_host_rsp_valid && host_read_reg && !ctrl_host_rsp_ue) ?
      {{(`ELD_AXIL_DATA_W - DATA_W) {1'b0}}, ctrl_rsp_data} : {`ELD_AXIL_DATA_W{1'b0}};

  // The ONU table has no plain hardware writer or copy client
  /* verilator lint_off PINCONNECTEMPTY */
  eld_table_ctrl #(
      .NUM_PORTS     (NUM_PORTS),
      .LOCAL_W       (LOCAL_W),
      .GLOBAL_LOCAL_W(`ELD_ONU_W),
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
      .wb_valid       (1'b0),
      .wb_ready       (),
      .wb_addr        ({ADDR_W{1'b0}}),
      .wb_data        ({DATA_W{1'b0}}),
      .rd_valid       (dba_rd_valid),
      .rd_ready       (dba_rd_ready),
      .rd_addr        (dba_rd_wide[ADDR_W-1:0]),
      .rd_flip        (dba_flip),
      .rd_rsp_valid   (dba_rsp_valid),
      .rmw_valid      (rmw_valid),
      .rmw_ready      (rmw_ready),
      .rmw_addr       (rmw_wide[ADDR_W-1:0]),
      .rmw_mask       (EQD_MASK),
      .rmw_data       ({{(DATA_W - `ELD_EQD_W) {1'b0}}, rmw_eqd}),
      .rmw_rsp_valid  (rmw_rsp_valid),
      .rmw_rsp_dropped(rmw_rsp_dropped),
      .host_valid     (host_ctrl_valid),
      .host_ready     (host_ctrl_ready),
      .host_op        (host_op),
      .host_addr      (host_wide[ADDR_W-1:0]),
      .host_mask      ({DATA_W{1'b1}}),
      .host_data      (host_req_wdata[DATA_W-1:0]),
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
