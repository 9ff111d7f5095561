// Table of two parity slots with clear after read

`include "eld_defs.vh"

module eld_table_slots #(
    parameter        NUM_PORTS       = 8,
    parameter        ALLOCS_PER_PORT = 1024,
    parameter        DATA_W          = 32,
    parameter        CHECK_W         = 7,
    parameter [ 3:0] RECORD          = 4'd0,
    parameter [ 2:0] HOST_TABLE      = 3'd0,
    parameter [63:0] SLOT_ADDR_FLAG  = 64'h0,
    // Cycles a host or scrubber access waits behind the slot writes, 0 for no limit
    parameter        WRITE_YIELD     = 0
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // DBA read
    input  wire                    dba_rd_valid,
    output wire                    dba_rd_ready,
    input  wire [ `ELD_PORT_W-1:0] dba_rd_port,
    // Unused: index bits above the build's size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`ELD_ALLOC_W-1:0] dba_rd_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    dba_rd_slot,
    output wire                    dba_rsp_valid,
    output wire [      DATA_W-1:0] dba_rsp_data,
    output wire                    dba_rsp_ue,

    // Slot write
    input  wire                    wr_valid,
    output wire                    wr_ready,
    input  wire [ `ELD_PORT_W-1:0] wr_port,
    // Unused: index bits above the build's size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`ELD_ALLOC_W-1:0] wr_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    wr_slot,
    input  wire [      DATA_W-1:0] wr_data,

    // Host reads
    input  wire                        host_req_valid,
    output wire                        host_req_ready,
    input  wire                        host_req_write,
    input  wire [                 2:0] host_req_table,
    input  wire [     `ELD_PORT_W-1:0] host_req_port,
    input  wire [    `ELD_ALLOC_W-1:0] host_req_index,
    input  wire                        host_req_word,
    output wire                        host_rsp_valid,
    output wire [`ELD_AXIL_DATA_W-1:0] host_rsp_rdata,
    output wire [                 1:0] host_rsp_resp,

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

    // Open clears by slot
    output wire [1:0] clear_pending,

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

  localparam PORT_W = `ELD_PORT_W;
  localparam LOCAL_W = $clog2(ALLOCS_PER_PORT);
  localparam DEPTH = NUM_PORTS * ALLOCS_PER_PORT;
  localparam ADDR_W = $clog2(DEPTH);
  localparam WIDE_W = PORT_W + LOCAL_W;

  // Reads whose clear is still open
  localparam CLEAR_DEPTH = 4;
  localparam CLEAR_PTR_W = 2;
  localparam CLEAR_COUNT_W = 3;
  localparam [CLEAR_COUNT_W-1:0] CLEAR_FULL = 3'd4;
  localparam [CLEAR_COUNT_W-1:0] CLEAR_ONE = 3'd1;
  localparam [CLEAR_PTR_W-1:0] CLEAR_STEP = 2'd1;

  // Host operations of the controller
  localparam [1:0] HOST_READ = 2'd0;

  genvar slot;
  genvar entry;

  // Addresses
  // Unused: index bits above the build's size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       WIDE_W-1:0] dba_rd_wide;
  wire [       WIDE_W-1:0] wr_wide;
  wire [       WIDE_W-1:0] host_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              1:0] dba_flip;
  wire [              1:0] ram_store_valid;
  wire [       ADDR_W-1:0] ram_store_addr;
  wire [              1:0] ram_store_flip;
  wire [              1:0] ram_store_taken;

  // Clear queue
  reg  [       ADDR_W-1:0] clear_addr_reg      [0:CLEAR_DEPTH-1];
  reg  [  CLEAR_DEPTH-1:0] clear_live_reg;
  reg  [  CLEAR_DEPTH-1:0] clear_slot_reg;
  reg  [  CLEAR_DEPTH-1:0] clear_read_reg;
  reg  [  CLEAR_PTR_W-1:0] clear_head_reg;
  reg  [  CLEAR_PTR_W-1:0] clear_tail_reg;
  reg  [  CLEAR_PTR_W-1:0] clear_answer_reg;
  reg  [CLEAR_COUNT_W-1:0] clear_count_reg;
  wire                     clear_room;
  wire                     read_fire;
  reg  [  CLEAR_DEPTH-1:0] clear_live_next;
  reg  [  CLEAR_DEPTH-1:0] clear_read_next;
  wire [  CLEAR_PTR_W-1:0] clear_head_next;
  reg  [              1:0] clear_wb_valid_reg;
  wire                     clear_wb_valid;
  wire                     head_slot;
  wire                     clear_wb_fire;
  wire                     head_pop;

  // Host
  wire                     host_in_range;
  wire                     host_error;
  wire                     host_ctrl_valid;
  wire                     host_ctrl_ready;
  wire                     ctrl_host_rsp_valid;
  wire                     ctrl_host_rsp_ue;
  wire [       DATA_W-1:0] host_rsp_data;

  // Per-slot controller signals
  wire [              1:0] slot_init_done;
  wire [              1:0] slot_wa_valid;
  wire [              1:0] slot_wa_ready;
  wire [              1:0] slot_wb_valid;
  wire [              1:0] slot_wb_ready;
  wire [              1:0] slot_rd_valid;
  wire [              1:0] slot_rd_ready;
  wire [              1:0] slot_rd_rsp_valid;
  wire [              1:0] slot_host_valid;
  wire [              1:0] slot_host_ready;
  wire [              1:0] slot_host_rsp_valid;
  wire [              1:0] slot_host_rsp_ue;
  wire [       DATA_W-1:0] slot_rsp_data       [            0:1];
  wire [              1:0] slot_rsp_ue;
  wire [              1:0] slot_scrub_tick;
  wire [              1:0] slot_ev_valid;
  wire [              1:0] slot_ev_ready;
  wire [              1:0] slot_ev_sev         [            0:1];
  wire [              7:0] slot_ev_ierr        [            0:1];
  wire [             63:0] slot_ev_addr        [            0:1];
  wire [              1:0] slot_ev_covered;
  wire [              1:0] slot_ev_lost;

  assign init_done = &slot_init_done;

  // Form the RAM addresses
  assign dba_rd_wide = {dba_rd_port, dba_rd_index[LOCAL_W-1:0]};
  assign wr_wide = {wr_port, wr_index[LOCAL_W-1:0]};
  assign host_wide = {host_req_port, host_req_index[LOCAL_W-1:0]};

  // Route every client to its slot's RAM
  assign wr_ready = wr_slot ? slot_wa_ready[1] : slot_wa_ready[0];
  assign dba_rd_ready = clear_room && (dba_rd_slot ? slot_rd_ready[1] : slot_rd_ready[0]);

  assign dba_rsp_valid = |slot_rd_rsp_valid;

  // Open an entry for every DBA read. An entry that leaves makes room in the
  // same cycle, so the clears keep up with back-to-back reads.
  assign clear_room = (clear_count_reg != CLEAR_FULL) || head_pop;
  assign read_fire = dba_rd_valid && dba_rd_ready;

  // Mark each entry once its read has returned. The writer must keep off an
  // open entry, or the clear would empty a slot that the pass never read.
  generate
    for (entry = 0; entry < CLEAR_DEPTH; entry = entry + 1) begin : g_clear
      always @* begin
        clear_live_next[entry] = clear_live_reg[entry];
        clear_read_next[entry] = clear_read_reg[entry];
        if (read_fire && (clear_tail_reg == entry)) begin
          clear_live_next[entry] = 1'b1;
          clear_read_next[entry] = 1'b0;
        end else begin
          if (head_pop && (clear_head_reg == entry)) begin
            clear_live_next[entry] = 1'b0;
          end
          if (dba_rsp_valid && (clear_answer_reg == entry)) begin
            clear_read_next[entry] = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          clear_live_reg[entry] <= 1'b0;
          clear_read_reg[entry] <= 1'b0;
        end else begin
          clear_live_reg[entry] <= clear_live_next[entry];
          clear_read_reg[entry] <= clear_read_next[entry];
        end
      end
    end
  endgenerate

  // Step the pointers and the count
  always @(posedge clk) begin
    if (rst) begin
      clear_head_reg   <= {CLEAR_PTR_W{1'b0}};
      clear_tail_reg   <= {CLEAR_PTR_W{1'b0}};
      clear_answer_reg <= {CLEAR_PTR_W{1'b0}};
      clear_count_reg  <= {CLEAR_COUNT_W{1'b0}};
    end else begin
      if (read_fire) begin
        clear_tail_reg <= clear_tail_reg + CLEAR_STEP;
      end
      if (dba_rsp_valid) begin
        clear_answer_reg <= clear_answer_reg + CLEAR_STEP;
      end
      if (head_pop) begin
        clear_head_reg <= clear_head_reg + CLEAR_STEP;
      end
      if (read_fire && !head_pop) begin
        clear_count_reg <= clear_count_reg + CLEAR_ONE;
      end else if (!read_fire && head_pop) begin
        clear_count_reg <= clear_count_reg - CLEAR_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      clear_addr_reg[clear_tail_reg] <= dba_rd_wide[ADDR_W-1:0];
      clear_slot_reg[clear_tail_reg] <= dba_rd_slot;
    end
  end

  // Empty the head's slot once its read has returned, then retire it. The
  // request is registered from the next head's state, because the clear's
  // valid ranks every lower client of the slot's RAM in the same cycle.
  assign clear_head_next = head_pop ? clear_head_reg + CLEAR_STEP : clear_head_reg;

  always @(posedge clk) begin
    if (rst) begin
      clear_wb_valid_reg <= 2'b00;
    end else begin
      clear_wb_valid_reg[0] <= clear_live_next[clear_head_next] &&
          clear_read_next[clear_head_next] && !clear_slot_reg[clear_head_next];
      clear_wb_valid_reg[1] <= clear_live_next[clear_head_next] &&
          clear_read_next[clear_head_next] && clear_slot_reg[clear_head_next];
    end
  end

  assign clear_wb_valid = |clear_wb_valid_reg;
  assign head_slot = clear_slot_reg[clear_head_reg];
  assign clear_wb_fire = clear_wb_valid && (head_slot ? slot_wb_ready[1] : slot_wb_ready[0]);
  assign head_pop = clear_wb_fire;

  // Flag each slot that an open entry will still write
  assign clear_pending[0] = |(clear_live_reg & ~clear_slot_reg);
  assign clear_pending[1] = |(clear_live_reg & clear_slot_reg);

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

  // Decode the host request, word 0 for slot 0 and word 1 for slot 1
  assign host_error = !host_in_range || host_req_write;
  assign host_ctrl_ready = host_req_word ? slot_host_ready[1] : slot_host_ready[0];

  // The window is read-only and keeps nothing of an accepted request
  /* verilator lint_off PINCONNECTEMPTY */
  eld_table_host #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_ENTRIES(ALLOCS_PER_PORT)
  ) u_host (
      .clk         (clk),
      .rst         (rst),
      .init_done   (init_done),
      .s_valid     (host_req_valid),
      .s_ready     (host_req_ready),
      .s_select    (host_req_table == HOST_TABLE),
      .s_port      (host_req_port),
      .s_index     (host_req_index),
      .s_in_range  (host_in_range),
      .s_local     (host_error),
      .s_local_okay(1'b0),
      .s_hold      (1'b0),
      .s_accept    (),
      .s_rsp_valid (host_rsp_valid),
      .s_rsp_resp  (host_rsp_resp),
      .m_valid     (host_ctrl_valid),
      .m_ready     (host_ctrl_ready),
      .m_rsp_valid (ctrl_host_rsp_valid),
      .m_rsp_ue    (ctrl_host_rsp_ue)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Answer the host
  assign ctrl_host_rsp_valid = |slot_host_rsp_valid;
  assign ctrl_host_rsp_ue = |slot_host_rsp_ue;
  assign host_rsp_rdata = (ctrl_host_rsp_valid && !ctrl_host_rsp_ue) ?
      {{(`ELD_AXIL_DATA_W - DATA_W) {1'b0}}, host_rsp_data} : {`ELD_AXIL_DATA_W{1'b0}};

  // Take each client's response from the slot that answers it
  assign dba_rsp_data = slot_rd_rsp_valid[1] ? slot_rsp_data[1] : slot_rsp_data[0];
  assign dba_rsp_ue = slot_rd_rsp_valid[1] ? slot_rsp_ue[1] : slot_rsp_ue[0];
  assign host_rsp_data = slot_host_rsp_valid[1] ? slot_rsp_data[1] : slot_rsp_data[0];

  // Pace the scrubber over both slots
  eld_table_scrub #(
      .NUM_RAMS(2)
  ) u_scrub (
      .clk           (clk),
      .rst           (rst),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .scrub_tick    (slot_scrub_tick)
  );

  // Slot controllers
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      assign slot_wa_valid[slot]   = wr_valid && (wr_slot == slot);
      assign slot_wb_valid[slot]   = clear_wb_valid_reg[slot];
      assign slot_rd_valid[slot]   = dba_rd_valid && clear_room && (dba_rd_slot == slot);
      assign slot_host_valid[slot] = host_ctrl_valid && (host_req_word == slot);

      // The clears use write port B, and there is no read-modify-write or copy client
      /* verilator lint_off PINCONNECTEMPTY */
      eld_table_ctrl #(
          .NUM_PORTS     (NUM_PORTS),
          .LOCAL_W       (LOCAL_W),
          .GLOBAL_LOCAL_W(`ELD_ALLOC_W),
          .DATA_W        (DATA_W),
          .CHECK_W       (CHECK_W),
          .EV_ADDR_FLAGS ((slot == 1) ? SLOT_ADDR_FLAG : 64'h0),
          .DEPTH         (DEPTH),
          .ADDR_W        (ADDR_W),
          .WRITE_YIELD   (WRITE_YIELD)
      ) u_ctrl (
          .clk            (clk),
          .rst            (rst),
          .init_done      (slot_init_done[slot]),
          .wa_valid       (slot_wa_valid[slot]),
          .wa_ready       (slot_wa_ready[slot]),
          .wa_addr        (wr_wide[ADDR_W-1:0]),
          .wa_data        (wr_data),
          .wb_valid       (slot_wb_valid[slot]),
          .wb_ready       (slot_wb_ready[slot]),
          .wb_addr        (clear_addr_reg[clear_head_reg]),
          .wb_data        ({DATA_W{1'b0}}),
          .rd_valid       (slot_rd_valid[slot]),
          .rd_ready       (slot_rd_ready[slot]),
          .rd_addr        (dba_rd_wide[ADDR_W-1:0]),
          .rd_flip        (dba_flip),
          .rd_rsp_valid   (slot_rd_rsp_valid[slot]),
          .rmw_valid      (1'b0),
          .rmw_ready      (),
          .rmw_addr       ({ADDR_W{1'b0}}),
          .rmw_mask       ({DATA_W{1'b0}}),
          .rmw_data       ({DATA_W{1'b0}}),
          .rmw_rsp_valid  (),
          .rmw_rsp_dropped(),
          .host_valid     (slot_host_valid[slot]),
          .host_ready     (slot_host_ready[slot]),
          .host_op        (HOST_READ),
          .host_addr      (host_wide[ADDR_W-1:0]),
          .host_mask      ({DATA_W{1'b0}}),
          .host_data      ({DATA_W{1'b0}}),
          .host_rsp_valid (slot_host_rsp_valid[slot]),
          .host_rsp_ue    (slot_host_rsp_ue[slot]),
          .cw_valid       (1'b0),
          .cw_ready       (),
          .cw_addr        ({ADDR_W{1'b0}}),
          .cw_data        ({DATA_W{1'b0}}),
          .cw_poison      (1'b0),
          .cr_valid       (1'b0),
          .cr_ready       (),
          .cr_addr        ({ADDR_W{1'b0}}),
          .cr_rsp_valid   (),
          .rsp_data       (slot_rsp_data[slot]),
          .rsp_ue         (slot_rsp_ue[slot]),
          .scrub_tick     (slot_scrub_tick[slot]),
          .store_valid    (ram_store_valid[slot]),
          .store_addr     (ram_store_addr),
          .store_flip     (ram_store_flip),
          .store_taken    (ram_store_taken[slot]),
          .ev_valid       (slot_ev_valid[slot]),
          .ev_ready       (slot_ev_ready[slot]),
          .ev_sev         (slot_ev_sev[slot]),
          .ev_ierr        (slot_ev_ierr[slot]),
          .ev_addr        (slot_ev_addr[slot]),
          .ev_covered     (slot_ev_covered[slot]),
          .ev_lost        (slot_ev_lost[slot])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // Merge the slots' events
  eld_table_ev_merge u_ev_merge (
      .clk       (clk),
      .rst       (rst),
      .s0_valid  (slot_ev_valid[0]),
      .s0_ready  (slot_ev_ready[0]),
      .s0_sev    (slot_ev_sev[0]),
      .s0_ierr   (slot_ev_ierr[0]),
      .s0_addr   (slot_ev_addr[0]),
      .s0_covered(slot_ev_covered[0]),
      .s1_valid  (slot_ev_valid[1]),
      .s1_ready  (slot_ev_ready[1]),
      .s1_sev    (slot_ev_sev[1]),
      .s1_ierr   (slot_ev_ierr[1]),
      .s1_addr   (slot_ev_addr[1]),
      .s1_covered(slot_ev_covered[1]),
      .m_valid   (ev_valid),
      .m_ready   (ev_ready),
      .m_sev     (ev_sev),
      .m_ierr    (ev_ierr),
      .m_addr    (ev_addr),
      .m_covered (ev_covered)
  );

  assign ev_record = RECORD;
  assign ev_lost   = {1'b0, slot_ev_lost[0]} + {1'b0, slot_ev_lost[1]};

endmodule
