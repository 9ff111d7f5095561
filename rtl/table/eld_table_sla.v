// SLA table with two banks

`include "eld_defs.vh"

module eld_table_sla #(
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
    input  wire                       dba_rd_valid,
    output wire                       dba_rd_ready,
    input  wire [    `ELD_PORT_W-1:0] dba_rd_port,
    // Unused: index bits above the build's size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ELD_ALLOC_W-1:0] dba_rd_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       dba_rsp_valid,
    output wire [`ELD_SLA_DATA_W-1:0] dba_rsp_data,
    output wire                       dba_rsp_ue,

    // Commit
    // Unused: commits of ports above the build's size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`ELD_MAX_PORTS-1:0] commit_apply,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`ELD_MAX_PORTS-1:0] active_bank,
    output wire [`ELD_MAX_PORTS-1:0] copy_busy,

    // Host
    input  wire                          host_req_valid,
    output wire                          host_req_ready,
    input  wire                          host_req_write,
    input  wire [                   2:0] host_req_table,
    input  wire [       `ELD_PORT_W-1:0] host_req_port,
    input  wire [      `ELD_ALLOC_W-1:0] host_req_index,
    input  wire                          host_req_word,
    input  wire [  `ELD_AXIL_DATA_W-1:0] host_req_wdata,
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

  localparam DATA_W = `ELD_SLA_DATA_W;
  localparam CHECK_W = `ELD_SLA_CHECK_W;
  localparam PORT_W = `ELD_PORT_W;
  localparam LOCAL_W = $clog2(ALLOCS_PER_PORT);
  localparam DEPTH = NUM_PORTS * ALLOCS_PER_PORT;
  localparam ADDR_W = $clog2(DEPTH);
  localparam WIDE_W = PORT_W + LOCAL_W;
  localparam COPY_DEPTH = 4;
  localparam [2:0] COPY_LIMIT = COPY_DEPTH;
  localparam [2:0] COUNT_ONE = 1;
  localparam [LOCAL_W:0] INDEX_ONE = 1;
  localparam [3:0] RECORD = `ELD_REC_SLA;

  // Host table select
  localparam [2:0] TABLE_SLA_SHADOW = 3'd0;
  localparam [2:0] TABLE_SLA_ACTIVE = 3'd1;

  // Host operations of the controller
  localparam [1:0] HOST_READ = 2'd0;
  localparam [1:0] HOST_WRITE = 2'd1;
  localparam [1:0] HOST_RMW = 2'd2;

  // Upper word of an entry
  localparam [DATA_W-1:0] WORD1_MASK = {{(DATA_W - 64) {1'b1}}, 64'h0};

  genvar bank;
  genvar port;

  // Bank state
  reg  [     NUM_PORTS-1:0] active_reg;
  reg  [     NUM_PORTS-1:0] pending_reg;
  wire [`ELD_MAX_PORTS-1:0] active_full;
  wire [`ELD_MAX_PORTS-1:0] pending_full;
  wire [     NUM_PORTS-1:0] commit_flip;
  wire [     NUM_PORTS-1:0] copy_done;

  // Copy engine
  reg                       copy_run_reg;
  reg  [        PORT_W-1:0] copy_port_reg;
  reg                       copy_source_reg;
  reg  [         LOCAL_W:0] copy_read_count_reg;
  reg  [         LOCAL_W:0] copy_write_count_reg;
  reg  [               2:0] copy_outstanding_reg;
  reg  [               2:0] copy_outstanding_next;
  reg                       copy_start;
  reg  [        PORT_W-1:0] copy_start_port;
  wire                      copy_read_valid;
  wire                      copy_read_ready;
  wire                      copy_read_accept;
  // Unused: port bits above the build's size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        WIDE_W-1:0] copy_read_wide;
  wire [        WIDE_W-1:0] copy_write_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      copy_rsp_valid;
  wire                      copy_buffer_valid;
  wire                      copy_write_ready;
  wire                      copy_write_accept;
  wire                      copy_last_write;
  wire [          DATA_W:0] copy_buffer_data;
  // Unused: the copy buffer never overflows, because reads wait for credit
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      copy_buffer_ready;
  wire [               2:0] copy_buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // DBA read
  // Unused: index bits above the build's size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        WIDE_W-1:0] dba_wide;
  wire [        WIDE_W-1:0] host_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        ADDR_W-1:0] dba_addr;
  wire                      dba_bank;
  wire [               1:0] dba_flip;
  wire [               1:0] ram_store_valid;
  wire [        ADDR_W-1:0] ram_store_addr;
  wire [               1:0] ram_store_flip;
  wire [               1:0] ram_store_taken;

  // Host
  wire                      host_in_range;
  wire                      host_window;
  wire                      host_shadow_window;
  wire                      host_bank;
  wire                      host_error;
  wire                      host_stage;
  wire                      host_to_ctrl;
  wire                      host_ctrl_valid;
  wire                      host_ctrl_ready;
  wire                      host_wait_copy;
  wire                      host_accept;
  wire                      host_stage_match;
  wire [               1:0] host_op;
  wire [        DATA_W-1:0] host_data;
  wire [        ADDR_W-1:0] host_addr;
  reg                       host_read_reg;
  reg                       host_word_reg;
  reg                       stage_valid_reg;
  reg  [        PORT_W-1:0] stage_port_reg;
  reg  [  `ELD_ALLOC_W-1:0] stage_index_reg;
  reg  [              63:0] stage_data_reg;
  wire                      ctrl_host_rsp_valid;
  wire                      ctrl_host_rsp_ue;
  wire [        DATA_W-1:0] host_rsp_data;
  wire [        DATA_W-1:0] copy_rsp_data;
  wire                      copy_rsp_ue;

  // Per-bank controller signals
  wire [               1:0] bank_init_done;
  wire [               1:0] bank_rd_valid;
  wire [               1:0] bank_rd_ready;
  wire [               1:0] bank_rd_rsp_valid;
  wire [               1:0] bank_host_valid;
  wire [               1:0] bank_host_ready;
  wire [               1:0] bank_host_rsp_valid;
  wire [               1:0] bank_host_rsp_ue;
  wire [               1:0] bank_cw_valid;
  wire [               1:0] bank_cw_ready;
  wire [               1:0] bank_cr_valid;
  wire [               1:0] bank_cr_ready;
  wire [               1:0] bank_cr_rsp_valid;
  wire [        DATA_W-1:0] bank_rsp_data         [0:1];
  wire [               1:0] bank_rsp_ue;
  wire [               1:0] bank_scrub_tick;
  wire [               1:0] bank_ev_valid;
  wire [               1:0] bank_ev_ready;
  wire [               1:0] bank_ev_sev           [0:1];
  wire [               7:0] bank_ev_ierr          [0:1];
  wire [              63:0] bank_ev_addr          [0:1];
  wire [               1:0] bank_ev_covered;
  wire [               1:0] bank_ev_lost;

  // Widen the per-port state to the full port range
  generate
    for (port = 0; port < `ELD_MAX_PORTS; port = port + 1) begin : g_port
      if (port < NUM_PORTS) begin : g_used
        assign active_full[port]  = active_reg[port];
        assign pending_full[port] = pending_reg[port];
      end else begin : g_unused
        assign active_full[port]  = 1'b0;
        assign pending_full[port] = 1'b0;
      end
    end
  endgenerate

  // Mark the port whose copy-back ends
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_done
      assign copy_done[port] = copy_write_accept && copy_last_write && (copy_port_reg == port);
    end
  endgenerate

  assign commit_flip = commit_apply[NUM_PORTS-1:0] & ~pending_reg;
  assign active_bank = active_full;
  assign copy_busy   = pending_full;
  assign init_done   = &bank_init_done;

  // Flip a port's banks at its commit and queue its copy-back. The frame
  // logic holds a commit while the port's copy-back runs.
  always @(posedge clk) begin
    if (rst) begin
      active_reg  <= {NUM_PORTS{1'b0}};
      pending_reg <= {NUM_PORTS{1'b0}};
    end else begin
      active_reg  <= active_reg ^ commit_flip;
      pending_reg <= (pending_reg & ~copy_done) | commit_flip;
    end
  end

  // Pick the lowest port waiting for its copy-back
  integer scan;
  always @(*) begin
    copy_start = 1'b0;
    copy_start_port = {PORT_W{1'b0}};
    for (scan = NUM_PORTS - 1; scan >= 0; scan = scan - 1) begin
      if (pending_reg[scan]) begin
        copy_start = !copy_run_reg;
        copy_start_port = scan[PORT_W-1:0];
      end
    end
  end

  // Read the active bank as far as the buffer has room
  assign copy_read_valid = copy_run_reg && !copy_read_count_reg[LOCAL_W] &&
      (copy_outstanding_reg != COPY_LIMIT);
  assign copy_read_ready = copy_source_reg ? bank_cr_ready[1] : bank_cr_ready[0];
  assign copy_read_accept = copy_read_valid && copy_read_ready;
  assign copy_read_wide = {copy_port_reg, copy_read_count_reg[LOCAL_W-1:0]};
  assign copy_rsp_valid = |bank_cr_rsp_valid;

  eld_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(COPY_DEPTH)
  ) u_copy_buffer (
      .clk    (clk),
      .rst    (rst),
      .s_valid(copy_rsp_valid),
      .s_ready(copy_buffer_ready),
      .s_data ({copy_rsp_ue, copy_rsp_data}),
      .m_valid(copy_buffer_valid),
      .m_ready(copy_write_ready),
      .m_data (copy_buffer_data),
      .count  (copy_buffer_count)
  );

  // Write the shadow bank in order
  assign copy_write_ready  = copy_source_reg ? bank_cw_ready[0] : bank_cw_ready[1];
  assign copy_write_accept = copy_buffer_valid && copy_write_ready;
  assign copy_write_wide   = {copy_port_reg, copy_write_count_reg[LOCAL_W-1:0]};
  assign copy_last_write   = (copy_write_count_reg[LOCAL_W-1:0] == {LOCAL_W{1'b1}});

  always @(*) begin
    copy_outstanding_next = copy_outstanding_reg;
    if (copy_read_accept && !copy_write_accept) begin
      copy_outstanding_next = copy_outstanding_reg + COUNT_ONE;
    end else if (!copy_read_accept && copy_write_accept) begin
      copy_outstanding_next = copy_outstanding_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      copy_run_reg <= 1'b0;
      copy_port_reg <= {PORT_W{1'b0}};
      copy_source_reg <= 1'b0;
      copy_read_count_reg <= {(LOCAL_W + 1) {1'b0}};
      copy_write_count_reg <= {(LOCAL_W + 1) {1'b0}};
      copy_outstanding_reg <= 3'd0;
    end else begin
      copy_outstanding_reg <= copy_outstanding_next;
      if (copy_start) begin
        copy_run_reg <= 1'b1;
        copy_port_reg <= copy_start_port;
        copy_source_reg <= active_full[copy_start_port];
        copy_read_count_reg <= {(LOCAL_W + 1) {1'b0}};
        copy_write_count_reg <= {(LOCAL_W + 1) {1'b0}};
      end else begin
        if (copy_read_accept) begin
          copy_read_count_reg <= copy_read_count_reg + INDEX_ONE;
        end
        if (copy_write_accept) begin
          copy_write_count_reg <= copy_write_count_reg + INDEX_ONE;
          if (copy_last_write) begin
            copy_run_reg <= 1'b0;
          end
        end
      end
    end
  end

  // Route the DBA read to the port's active bank
  assign dba_wide = {dba_rd_port, dba_rd_index[LOCAL_W-1:0]};
  assign dba_addr = dba_wide[ADDR_W-1:0];
  assign dba_bank = active_full[dba_rd_port];
  assign dba_rd_ready = dba_bank ? bank_rd_ready[1] : bank_rd_ready[0];

  assign dba_rsp_valid = |bank_rd_rsp_valid;

  // Arm the next DBA read or the target entry's write for fault injection
  eld_table_inject #(
      .NUM_PORTS     (NUM_PORTS),
      .LOCAL_W       (LOCAL_W),
      .GLOBAL_LOCAL_W(`ELD_ALLOC_W),
      .NUM_RAMS      (2),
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
  assign host_window = (host_req_table == TABLE_SLA_SHADOW) || (host_req_table == TABLE_SLA_ACTIVE);
  assign host_shadow_window = (host_req_table == TABLE_SLA_SHADOW);
  assign host_bank = active_full[host_req_port] ^ host_shadow_window;
  assign host_error = !host_in_range ||
      (host_req_write && (!host_shadow_window || (host_req_wstrb != 8'hFF)));
  assign host_stage = host_req_write && !host_req_word;
  assign host_to_ctrl = !host_error && !host_stage;
  assign host_stage_match = stage_valid_reg && (stage_port_reg == host_req_port) &&
      (stage_index_reg == host_req_index);
  assign host_wait_copy = host_req_write && pending_full[host_req_port];

  // A staged word 0 lets word 1 write the whole entry without reading it
  assign host_op = !host_req_write ? HOST_READ : host_stage_match ? HOST_WRITE : HOST_RMW;
  assign host_data = {host_req_wdata[DATA_W-65:0], stage_data_reg};
  assign host_wide = {host_req_port, host_req_index[LOCAL_W-1:0]};
  assign host_addr = host_wide[ADDR_W-1:0];

  assign host_ctrl_ready = host_bank ? bank_host_ready[1] : bank_host_ready[0];

  // Answer refused requests and staged words here, and pass the rest on
  eld_table_host #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_ENTRIES(ALLOCS_PER_PORT)
  ) u_host (
      .clk         (clk),
      .rst         (rst),
      .init_done   (init_done),
      .s_valid     (host_req_valid),
      .s_ready     (host_req_ready),
      .s_select    (host_window),
      .s_port      (host_req_port),
      .s_index     (host_req_index),
      .s_in_range  (host_in_range),
      .s_local     (!host_to_ctrl),
      .s_local_okay(!host_error),
      .s_hold      (host_wait_copy),
      .s_accept    (host_accept),
      .s_rsp_valid (host_rsp_valid),
      .s_rsp_resp  (host_rsp_resp),
      .m_valid     (host_ctrl_valid),
      .m_ready     (host_ctrl_ready),
      .m_rsp_valid (ctrl_host_rsp_valid),
      .m_rsp_ue    (ctrl_host_rsp_ue)
  );

  // Hold a staged word 0 until its word 1 comes
  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
    end else begin
      if (host_accept && !host_error && host_stage) begin
        stage_valid_reg <= 1'b1;
      end else if (host_accept && host_to_ctrl && host_req_write && host_stage_match) begin
        stage_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (host_accept) begin
      host_read_reg <= !host_req_write;
      host_word_reg <= host_req_word;
    end
    if (host_accept && !host_error && host_stage) begin
      stage_port_reg  <= host_req_port;
      stage_index_reg <= host_req_index;
      stage_data_reg  <= host_req_wdata;
    end
  end

  // Answer the host
  assign ctrl_host_rsp_valid = |bank_host_rsp_valid;
  assign ctrl_host_rsp_ue = |bank_host_rsp_ue;
  assign host_rsp_rdata = (!ctrl_host_rsp_valid || !host_read_reg || ctrl_host_rsp_ue) ?
      {`ELD_AXIL_DATA_W{1'b0}} :
      host_word_reg ? {{(128 - DATA_W) {1'b0}}, host_rsp_data[DATA_W-1:64]} :
      host_rsp_data[63:0];

  // Take each client's response from the bank that answers it
  assign dba_rsp_data = bank_rd_rsp_valid[1] ? bank_rsp_data[1] : bank_rsp_data[0];
  assign dba_rsp_ue = bank_rd_rsp_valid[1] ? bank_rsp_ue[1] : bank_rsp_ue[0];
  assign copy_rsp_data = bank_cr_rsp_valid[1] ? bank_rsp_data[1] : bank_rsp_data[0];
  assign copy_rsp_ue = bank_cr_rsp_valid[1] ? bank_rsp_ue[1] : bank_rsp_ue[0];
  assign host_rsp_data = bank_host_rsp_valid[1] ? bank_rsp_data[1] : bank_rsp_data[0];

  // Pace the scrubber over both banks
  eld_table_scrub #(
      .NUM_RAMS(2)
  ) u_scrub (
      .clk           (clk),
      .rst           (rst),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .scrub_tick    (bank_scrub_tick)
  );

  // Bank controllers
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [63:0] BANK_FLAG = (bank == 1) ? 64'h1_0000 : 64'h0;

      assign bank_rd_valid[bank]   = dba_rd_valid && (dba_bank == bank);
      assign bank_host_valid[bank] = host_ctrl_valid && (host_bank == bank);
      assign bank_cr_valid[bank]   = copy_read_valid && (copy_source_reg == bank);
      assign bank_cw_valid[bank]   = copy_buffer_valid && (copy_source_reg != bank);

      // The SLA table has no hardware writer
      /* verilator lint_off PINCONNECTEMPTY */
      eld_table_ctrl #(
          .NUM_PORTS     (NUM_PORTS),
          .LOCAL_W       (LOCAL_W),
          .GLOBAL_LOCAL_W(`ELD_ALLOC_W),
          .DATA_W        (DATA_W),
          .CHECK_W       (CHECK_W),
          .EV_ADDR_FLAGS (BANK_FLAG),
          .DEPTH         (DEPTH),
          .ADDR_W        (ADDR_W)
      ) u_ctrl (
          .clk            (clk),
          .rst            (rst),
          .init_done      (bank_init_done[bank]),
          .wa_valid       (1'b0),
          .wa_ready       (),
          .wa_addr        ({ADDR_W{1'b0}}),
          .wa_data        ({DATA_W{1'b0}}),
          .wb_valid       (1'b0),
          .wb_ready       (),
          .wb_addr        ({ADDR_W{1'b0}}),
          .wb_data        ({DATA_W{1'b0}}),
          .rd_valid       (bank_rd_valid[bank]),
          .rd_ready       (bank_rd_ready[bank]),
          .rd_addr        (dba_addr),
          .rd_flip        (dba_flip),
          .rd_rsp_valid   (bank_rd_rsp_valid[bank]),
          .rmw_valid      (1'b0),
          .rmw_ready      (),
          .rmw_addr       ({ADDR_W{1'b0}}),
          .rmw_mask       ({DATA_W{1'b0}}),
          .rmw_data       ({DATA_W{1'b0}}),
          .rmw_rsp_valid  (),
          .rmw_rsp_dropped(),
          .host_valid     (bank_host_valid[bank]),
          .host_ready     (bank_host_ready[bank]),
          .host_op        (host_op),
          .host_addr      (host_addr),
          .host_mask      (WORD1_MASK),
          .host_data      (host_data),
          .host_rsp_valid (bank_host_rsp_valid[bank]),
          .host_rsp_ue    (bank_host_rsp_ue[bank]),
          .cw_valid       (bank_cw_valid[bank]),
          .cw_ready       (bank_cw_ready[bank]),
          .cw_addr        (copy_write_wide[ADDR_W-1:0]),
          .cw_data        (copy_buffer_data[DATA_W-1:0]),
          .cw_poison      (copy_buffer_data[DATA_W]),
          .cr_valid       (bank_cr_valid[bank]),
          .cr_ready       (bank_cr_ready[bank]),
          .cr_addr        (copy_read_wide[ADDR_W-1:0]),
          .cr_rsp_valid   (bank_cr_rsp_valid[bank]),
          .rsp_data       (bank_rsp_data[bank]),
          .rsp_ue         (bank_rsp_ue[bank]),
          .scrub_tick     (bank_scrub_tick[bank]),
          .store_valid    (ram_store_valid[bank]),
          .store_addr     (ram_store_addr),
          .store_flip     (ram_store_flip),
          .store_taken    (ram_store_taken[bank]),
          .ev_valid       (bank_ev_valid[bank]),
          .ev_ready       (bank_ev_ready[bank]),
          .ev_sev         (bank_ev_sev[bank]),
          .ev_ierr        (bank_ev_ierr[bank]),
          .ev_addr        (bank_ev_addr[bank]),
          .ev_covered     (bank_ev_covered[bank]),
          .ev_lost        (bank_ev_lost[bank])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // Merge the banks' events
  eld_table_ev_merge u_ev_merge (
      .clk       (clk),
      .rst       (rst),
      .s0_valid  (bank_ev_valid[0]),
      .s0_ready  (bank_ev_ready[0]),
      .s0_sev    (bank_ev_sev[0]),
      .s0_ierr   (bank_ev_ierr[0]),
      .s0_addr   (bank_ev_addr[0]),
      .s0_covered(bank_ev_covered[0]),
      .s1_valid  (bank_ev_valid[1]),
      .s1_ready  (bank_ev_ready[1]),
      .s1_sev    (bank_ev_sev[1]),
      .s1_ierr   (bank_ev_ierr[1]),
      .s1_addr   (bank_ev_addr[1]),
      .s1_covered(bank_ev_covered[1]),
      .m_valid   (ev_valid),
      .m_ready   (ev_ready),
      .m_sev     (ev_sev),
      .m_ierr    (ev_ierr),
      .m_addr    (ev_addr),
      .m_covered (ev_covered)
  );

  assign ev_record = RECORD;
  assign ev_lost   = {1'b0, bank_ev_lost[0]} + {1'b0, bank_ev_lost[1]};

endmodule
