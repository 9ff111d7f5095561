// Checkers for the table controllers

`include "eld_defs.vh"

module eld_table_ctrl_checker #(
    parameter int ADDR_W      = 8,
    parameter int CODE_W      = 16,
    parameter int WRITE_YIELD = 0
) (
    input logic clk,
    input logic rst,
    input logic init_active_reg,

    // Client handshakes
    input logic       wa_valid,
    input logic       wa_ready,
    input logic       wb_ready,
    input logic       rd_valid,
    input logic       rd_ready,
    input logic       rmw_ready,
    input logic       host_ready,
    input logic [1:0] host_op,
    input logic       cw_ready,
    input logic       cr_valid,
    input logic       cr_ready,
    input logic       rd_rsp_valid,
    input logic       cr_rsp_valid,

    // Grants and RAM
    input logic              grant_init,
    input logic              grant_wa,
    input logic              grant_wb,
    input logic              grant_rd,
    input logic              grant_rmw_wb,
    input logic              grant_rmw,
    input logic              grant_host,
    input logic              grant_cw,
    input logic              grant_cr,
    input logic              grant_scrub_wb,
    input logic              grant_scrub_rd,
    input logic              req_host,
    input logic              req_scrub_rd,
    input logic              req_scrub_wb,
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [CODE_W-1:0] ram_wdata,
    input logic [CODE_W-1:0] write_code,
    input logic              cw_poison,

    // Stored error injection
    input logic              store_valid,
    input logic [ADDR_W-1:0] store_addr,
    input logic [       1:0] store_flip,
    input logic              store_taken,

    // Events
    input logic        ev_valid,
    input logic        ev_ready,
    input logic [ 1:0] ev_sev,
    input logic [ 7:0] ev_ierr,
    input logic [63:0] ev_addr,
    input logic        ev_covered
);

  localparam logic [1:0] HOST_RMW = 2'd2;

  logic [      10:0] grants;
  logic              scrub_tracking;
  logic [ADDR_W-1:0] scrub_addr;
  logic              scrub_dirty;
  logic              rmw_tracking;
  logic [ADDR_W-1:0] rmw_addr;
  logic              rmw_dirty;

  assign grants = {
    grant_init,
    grant_wa,
    grant_wb,
    grant_rd,
    grant_rmw_wb,
    grant_rmw,
    grant_host,
    grant_cw,
    grant_cr,
    grant_scrub_wb,
    grant_scrub_rd
  };

  // One RAM operation a cycle
  a_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grants));
  a_ram_enable :
  assert property (@(posedge clk) disable iff (rst) ram_en == (grants != '0));
  a_write_only_when_granted :
  assert property (@(posedge clk) disable iff (rst) ram_we |-> ram_en);

  // Nothing is accepted during initialization
  a_no_ready_in_init :
  assert property (@(posedge clk) disable iff (rst) init_active_reg |-> !(wa_ready || wb_ready ||
      rd_ready || rmw_ready || host_ready || cw_ready || cr_ready));

  // Read responses exactly three cycles after acceptance
  a_rd_latency :
  assert property (@(posedge clk) disable iff (rst) rd_valid && rd_ready |-> ##3 rd_rsp_valid);
  a_rd_response_requested :
  assert property (@(posedge clk) disable iff (rst) rd_rsp_valid |-> $past(
      rd_valid && rd_ready, 3
  ));
  a_cr_latency :
  assert property (@(posedge clk) disable iff (rst) cr_valid && cr_ready |-> ##3 cr_rsp_valid);
  a_cr_response_requested :
  assert property (@(posedge clk) disable iff (rst) cr_rsp_valid |-> $past(
      cr_valid && cr_ready, 3
  ));

  // Events hold until taken
  a_event_hold :
  assert property (@(posedge clk) disable iff (rst) ev_valid && !ev_ready |=> ev_valid && $stable(
      {ev_sev, ev_ierr, ev_addr, ev_covered}
  ));

  // Track every other write to the entry under scrub since its read
  always_ff @(posedge clk) begin
    if (rst) begin
      scrub_tracking <= 1'b0;
      scrub_dirty <= 1'b0;
    end else if (grant_scrub_rd) begin
      scrub_tracking <= 1'b1;
      scrub_addr <= ram_addr;
      scrub_dirty <= 1'b0;
    end else if (grant_scrub_wb) begin
      scrub_tracking <= 1'b0;
    end else if (scrub_tracking && ram_we && ram_addr == scrub_addr) begin
      scrub_dirty <= 1'b1;
    end
  end

  a_scrub_writeback_clean :
  assert property (@(posedge clk) disable iff (rst) grant_scrub_wb |-> scrub_tracking &&
      !scrub_dirty && ram_addr == scrub_addr);

  // Never write back an update over a newer write
  always_ff @(posedge clk) begin
    if (rst) begin
      rmw_tracking <= 1'b0;
      rmw_dirty <= 1'b0;
    end else if (grant_rmw || (grant_host && host_op == HOST_RMW)) begin
      rmw_tracking <= 1'b1;
      rmw_addr <= ram_addr;
      rmw_dirty <= 1'b0;
    end else if (grant_rmw_wb) begin
      rmw_tracking <= 1'b0;
    end else if (rmw_tracking && ram_we && !grant_scrub_wb && ram_addr == rmw_addr) begin
      // A scrub write-back stores the same corrected data the update read
      rmw_dirty <= 1'b1;
    end
  end

  // A stored error is taken only by a data write to its entry, and the stored
  // codeword is the clean one with exactly the flipped data bits
  a_store_taken_by_data_write :
  assert property (@(posedge clk) disable iff (rst) store_taken |-> store_valid && ram_we &&
      !grant_init && !(grant_cw && cw_poison) && ram_addr == store_addr);
  a_store_taken_when_due :
  assert property (@(posedge clk) disable iff (rst) store_valid && ram_we && !grant_init &&
      !(grant_cw && cw_poison) && ram_addr == store_addr |-> store_taken);
  a_store_flips_data_only :
  assert property (@(posedge clk) disable iff (rst) ram_we && !grant_init &&
      !(grant_cw && cw_poison) |-> (ram_wdata ^ write_code) ==
      (store_taken ? CODE_W'(store_flip) : '0));
  a_store_flip_kind :
  assert property (@(posedge clk) disable iff (rst) store_valid |-> store_flip inside {2'b01, 2'b11});

  // Port A goes first, except for one cycle after a host or scrubber access
  // has waited behind it for WRITE_YIELD cycles
  int unsigned waited;
  logic        waiting;

  assign waiting = req_host || req_scrub_rd || req_scrub_wb;

  always_ff @(posedge clk) begin
    if (rst || !waiting || grant_host || grant_scrub_rd || grant_scrub_wb) begin
      waited <= 0;
    end else if (grant_wa) begin
      waited <= waited + 1;
    end
  end

  if (WRITE_YIELD != 0) begin : g_yield
    a_wa_first :
    assert property (@(posedge clk) disable iff (rst) !init_active_reg |->
        wa_ready == (waited != WRITE_YIELD));
    a_wait_bound :
    assert property (@(posedge clk) disable iff (rst) waited <= WRITE_YIELD);
  end else begin : g_no_yield
    a_wa_first :
    assert property (@(posedge clk) disable iff (rst) !init_active_reg |-> wa_ready);
  end
  a_wa_grant :
  assert property (@(posedge clk) disable iff (rst) grant_wa == (wa_valid && wa_ready));

  a_rmw_writeback_atomic :
  assert property (@(posedge clk) disable iff (rst) grant_rmw_wb |-> rmw_tracking && !rmw_dirty &&
      ram_addr == rmw_addr);

endmodule

module eld_table_inject_checker #(
    parameter int NUM_RAMS = 1
) (
    input logic                clk,
    input logic                rst,
    input logic                store_wait,
    input logic                store_taken,
    input logic [NUM_RAMS-1:0] ram_store_valid,
    input logic [NUM_RAMS-1:0] ram_store_taken
);

  logic taken_in_wait;

  // Exactly one write takes a wait: none after the first until the wait ends
  always_ff @(posedge clk) begin
    if (rst || !store_wait) begin
      taken_in_wait <= 1'b0;
    end else if (ram_store_taken != '0) begin
      taken_in_wait <= 1'b1;
    end
  end

  a_one_take_per_wait :
  assert property (@(posedge clk) disable iff (rst) taken_in_wait |-> ram_store_valid == '0);
  a_take_needs_valid :
  assert property (@(posedge clk) disable iff (rst) (ram_store_taken & ~ram_store_valid) == '0);
  a_one_ram_armed :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ram_store_valid));
  a_valid_needs_wait :
  assert property (@(posedge clk) disable iff (rst) ram_store_valid != '0 |-> store_wait);
  a_taken_reported :
  assert property (@(posedge clk) disable iff (rst) ram_store_taken != '0 |=> store_taken);

endmodule

module eld_table_port_checker (
    input logic        clk,
    input logic        rst,
    input logic        init_done,
    input logic        dba_rd_valid,
    input logic        dba_rd_ready,
    input logic [12:0] dba_rd_request,
    input logic        dba_rsp_valid,
    input logic        host_req_valid,
    input logic        host_req_ready,
    input logic        host_rsp_valid,
    input logic        ev_valid,
    input logic        ev_ready,
    input logic [73:0] ev_payload
);

  logic host_outstanding;

  // Requests hold until accepted
  a_dba_rd_hold :
  assert property (@(posedge clk) disable iff (rst) dba_rd_valid && !dba_rd_ready |=>
      dba_rd_valid && $stable(
      dba_rd_request
  ));

  // DBA responses exactly three cycles after acceptance
  a_dba_latency :
  assert property (@(posedge clk) disable iff (rst) dba_rd_valid && dba_rd_ready |-> ##3
      dba_rsp_valid);
  a_dba_response_requested :
  assert property (@(posedge clk) disable iff (rst) dba_rsp_valid |-> $past(
      dba_rd_valid && dba_rd_ready, 3
  ));

  // Nothing is accepted before initialization ends
  a_dba_wait_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !dba_rd_ready);
  a_host_wait_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !host_req_ready);

  // One host request at a time, one response each
  always_ff @(posedge clk) begin
    if (rst) begin
      host_outstanding <= 1'b0;
    end else if (host_req_valid && host_req_ready) begin
      host_outstanding <= 1'b1;
    end else if (host_rsp_valid) begin
      host_outstanding <= 1'b0;
    end
  end

  a_host_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst) host_outstanding |-> !host_req_ready);
  a_host_response_requested :
  assert property (@(posedge clk) disable iff (rst) host_rsp_valid |-> host_outstanding);

  // Events hold until taken
  a_event_hold :
  assert property (@(posedge clk) disable iff (rst) ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_payload
  ));

endmodule

module eld_table_clear_checker #(
    parameter int DEPTH   = 4,
    parameter int PTR_W   = 2,
    parameter int COUNT_W = 3,
    parameter int ADDR_W  = 7
) (
    input logic               clk,
    input logic               rst,
    input logic               read_fire,
    input logic               read_slot,
    input logic [ ADDR_W-1:0] read_addr,
    input logic               dba_rsp_valid,
    input logic               head_pop,
    input logic               head_slot,
    input logic               clear_wb_valid,
    input logic [        1:0] clear_wb_valid_reg,
    input logic               clear_wb_fire,
    input logic [        1:0] clear_pending,
    input logic               write_fire,
    input logic               write_slot,
    input logic [ ADDR_W-1:0] write_addr,
    input logic [ ADDR_W-1:0] clear_addr_reg [DEPTH],
    input logic [  DEPTH-1:0] clear_slot_reg,
    input logic [  DEPTH-1:0] clear_live_reg,
    input logic [  DEPTH-1:0] clear_read_reg,
    input logic [  PTR_W-1:0] clear_head_reg,
    input logic [  PTR_W-1:0] clear_answer_reg,
    input logic [COUNT_W-1:0] clear_count_reg
);

  localparam int LATENCY = 3;

  typedef struct packed {
    logic              slot;
    logic [ADDR_W-1:0] addr;
    logic [31:0]       granted;
  } read_t;

  read_t       reads_open[$];
  logic [31:0] cycle;
  logic        order_ok;
  logic        answered_ok;
  logic [ 1:0] open_slots;

  // Keep every DBA read until its clear is written
  always_ff @(posedge clk) begin
    if (rst) begin
      reads_open.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (clear_wb_fire && reads_open.size() != 0) void'(reads_open.pop_front());
      if (read_fire) reads_open.push_back('{slot: read_slot, addr: read_addr, granted: cycle});
    end
  end

  always_comb begin
    order_ok = 1'b0;
    answered_ok = 1'b0;
    open_slots = 2'b00;
    if (reads_open.size() != 0) begin
      order_ok = (reads_open[0].slot == head_slot) &&
          (reads_open[0].addr == clear_addr_reg[clear_head_reg]);
      answered_ok = (cycle - reads_open[0].granted) > LATENCY;
    end
    foreach (reads_open[i]) open_slots[reads_open[i].slot] = 1'b1;
  end

  // Each clear empties the oldest read's slot, after that read has returned
  a_clear_after_read_order :
  assert property (@(posedge clk) disable iff (rst) clear_wb_fire |-> order_ok && answered_ok);

  // A slot with a read still to be cleared shows as pending, and only such a slot
  a_clear_pending :
  assert property (@(posedge clk) disable iff (rst) clear_pending == open_slots);

  // The count matches the open entries, and a read needs room
  a_clear_count :
  assert property (@(posedge clk) disable iff (rst) clear_count_reg == $countones(clear_live_reg));
  a_clear_room :
  assert property (@(posedge clk) disable iff (rst) read_fire |-> clear_count_reg < DEPTH || head_pop);

  // Every response finds its open entry, in order
  a_clear_answer_open :
  assert property (@(posedge clk) disable iff (rst) dba_rsp_valid |->
      clear_live_reg[clear_answer_reg] && !clear_read_reg[clear_answer_reg]);

  // Only an entry whose read has returned leaves, the oldest first
  a_clear_pop_decided :
  assert property (@(posedge clk) disable iff (rst) head_pop |->
      clear_live_reg[clear_head_reg] && clear_read_reg[clear_head_reg]);

  // The registered clear request is that of the head entry, to its own slot
  a_clear_wb_registered :
  assert property (@(posedge clk) disable iff (rst)
      clear_wb_valid == (clear_live_reg[clear_head_reg] && clear_read_reg[clear_head_reg]) &&
      clear_wb_valid_reg != 2'b11 && (!clear_wb_valid || clear_wb_valid_reg[head_slot]));

  // A clear write holds until taken
  a_clear_wb_hold :
  assert property (@(posedge clk) disable iff (rst)
      clear_wb_valid && !clear_wb_fire |=> clear_wb_valid && $stable(
      clear_head_reg
  ));

  // No write reaches a slot between its read and its clear, which would
  // otherwise empty a report or hint that the pass never saw
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    a_clear_no_write :
    assert property (@(posedge clk) disable iff (rst) write_fire && clear_live_reg[entry]
        |-> write_slot != clear_slot_reg[entry] || write_addr != clear_addr_reg[entry]);
  end

endmodule

module eld_table_hint_checker (
    input logic        clk,
    input logic        rst,
    input logic        init_done,
    input logic        hint_wr_valid,
    input logic        hint_wr_ready,
    input logic        hint_wr_slot,
    input logic [ 1:0] hint_clear_pending,
    input logic        ev_valid,
    input logic [ 3:0] ev_record,
    input logic [63:0] ev_addr
);

  // No hint is taken before initialization ends
  a_hint_wait_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !hint_wr_ready);

  // No hint reaches a slot parity whose pass clears are still open
  a_hint_after_clears :
  assert property (@(posedge clk) disable iff (rst) hint_wr_valid && hint_wr_ready |->
      !hint_clear_pending[hint_wr_slot]);

  // Errors go to the hint record with the global index and the slot in bit 16
  a_hint_record :
  assert property (@(posedge clk) disable iff (rst) ev_valid |-> ev_record == 4'(`ELD_REC_HINT) &&
      ev_addr[63:17] == '0 && ev_addr[15:13] == '0);

endmodule

module eld_table_commit_checker (
    input logic       clk,
    input logic       rst,
    input logic [7:0] commit_apply,
    input logic [7:0] copy_busy,
    input logic [7:0] active_bank
);

  // The frame logic holds a commit while its copy-back runs
  a_no_commit_while_copying :
  assert property (@(posedge clk) disable iff (rst) (commit_apply & copy_busy) == '0);

  // A commit flips the bank and starts the copy-back
  a_commit_flips :
  assert property (@(posedge clk) disable iff (rst) commit_apply != '0 |=> (active_bank ^ $past(
      active_bank
  )) == $past(
      commit_apply
  ) && (copy_busy & $past(
      commit_apply
  )) == $past(
      commit_apply
  ));
  a_flip_only_on_commit :
  assert property (@(posedge clk) disable iff (rst) commit_apply == '0 |=> $stable(active_bank));

endmodule

bind eld_table_ctrl eld_table_ctrl_checker #(
    .ADDR_W     (ADDR_W),
    .CODE_W     (CODE_W),
    .WRITE_YIELD(WRITE_YIELD)
) u_table_ctrl_checker (
    .clk            (clk),
    .rst            (rst),
    .init_active_reg(init_active_reg),
    .wa_valid       (wa_valid),
    .wa_ready       (wa_ready),
    .wb_ready       (wb_ready),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rmw_ready      (rmw_ready),
    .host_ready     (host_ready),
    .host_op        (host_op),
    .cw_ready       (cw_ready),
    .cr_valid       (cr_valid),
    .cr_ready       (cr_ready),
    .rd_rsp_valid   (rd_rsp_valid),
    .cr_rsp_valid   (cr_rsp_valid),
    .grant_init     (grant_init),
    .grant_wa       (grant_wa),
    .grant_wb       (grant_wb),
    .grant_rd       (grant_rd),
    .grant_rmw_wb   (grant_rmw_wb),
    .grant_rmw      (grant_rmw),
    .grant_host     (grant_host),
    .grant_cw       (grant_cw),
    .grant_cr       (grant_cr),
    .grant_scrub_wb (grant_scrub_wb),
    .grant_scrub_rd (grant_scrub_rd),
    .req_host       (req_host),
    .req_scrub_rd   (req_scrub_rd),
    .req_scrub_wb   (req_scrub_wb),
    .ram_en         (ram_en),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr),
    .ram_wdata      (ram_wdata),
    .write_code     (write_code),
    .cw_poison      (cw_poison),
    .store_valid    (store_valid),
    .store_addr     (store_addr),
    .store_flip     (store_flip),
    .store_taken    (store_taken),
    .ev_valid       (ev_valid),
    .ev_ready       (ev_ready),
    .ev_sev         (ev_sev),
    .ev_ierr        (ev_ierr),
    .ev_addr        (ev_addr),
    .ev_covered     (ev_covered)
);

bind eld_table_sla eld_table_port_checker u_table_port_checker (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .dba_rd_valid  (dba_rd_valid),
    .dba_rd_ready  (dba_rd_ready),
    .dba_rd_request({dba_rd_port, dba_rd_index}),
    .dba_rsp_valid (dba_rsp_valid),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_rsp_valid(host_rsp_valid),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_payload    ({ev_sev, ev_ierr, ev_addr})
);

bind eld_table_sla eld_table_commit_checker u_table_commit_checker (
    .clk         (clk),
    .rst         (rst),
    .commit_apply(commit_apply),
    .copy_busy   (copy_busy),
    .active_bank (active_bank)
);

bind eld_table_report eld_table_port_checker u_table_port_checker (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .dba_rd_valid  (dba_rd_valid),
    .dba_rd_ready  (dba_rd_ready),
    .dba_rd_request({dba_rd_slot, dba_rd_port, dba_rd_index[8:0]}),
    .dba_rsp_valid (dba_rsp_valid),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_rsp_valid(host_rsp_valid),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_payload    ({ev_sev, ev_ierr, ev_addr})
);

bind eld_table_slots eld_table_clear_checker #(
    .ADDR_W(ADDR_W)
) u_table_clear_checker (
    .clk             (clk),
    .rst             (rst),
    .read_fire       (read_fire),
    .read_slot       (dba_rd_slot),
    .read_addr       (dba_rd_wide[ADDR_W-1:0]),
    .dba_rsp_valid   (dba_rsp_valid),
    .head_pop        (head_pop),
    .head_slot       (head_slot),
    .clear_wb_valid  (clear_wb_valid),
    .clear_wb_valid_reg(clear_wb_valid_reg),
    .clear_wb_fire   (clear_wb_fire),
    .clear_pending   (clear_pending),
    .write_fire      (wr_valid && wr_ready),
    .write_slot      (wr_slot),
    .write_addr      (wr_wide[ADDR_W-1:0]),
    .clear_addr_reg  (clear_addr_reg),
    .clear_slot_reg  (clear_slot_reg),
    .clear_live_reg  (clear_live_reg),
    .clear_read_reg  (clear_read_reg),
    .clear_head_reg  (clear_head_reg),
    .clear_answer_reg(clear_answer_reg),
    .clear_count_reg (clear_count_reg)
);

bind eld_table_hint eld_table_port_checker u_table_port_checker (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .dba_rd_valid  (dba_rd_valid),
    .dba_rd_ready  (dba_rd_ready),
    .dba_rd_request({dba_rd_slot, dba_rd_port, dba_rd_index[8:0]}),
    .dba_rsp_valid (dba_rsp_valid),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_rsp_valid(host_rsp_valid),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_payload    ({ev_sev, ev_ierr, ev_addr})
);

bind eld_table_hint eld_table_hint_checker u_table_hint_checker (
    .clk               (clk),
    .rst               (rst),
    .init_done         (init_done),
    .hint_wr_valid     (hint_wr_valid),
    .hint_wr_ready     (hint_wr_ready),
    .hint_wr_slot      (hint_wr_slot),
    .hint_clear_pending(hint_clear_pending),
    .ev_valid          (ev_valid),
    .ev_record         (ev_record),
    .ev_addr           (ev_addr)
);

bind eld_table_state eld_table_port_checker u_table_port_checker (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .dba_rd_valid  (dba_rd_valid),
    .dba_rd_ready  (dba_rd_ready),
    .dba_rd_request({dba_rd_port, dba_rd_index}),
    .dba_rsp_valid (dba_rsp_valid),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_rsp_valid(host_rsp_valid),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_payload    ({ev_sev, ev_ierr, ev_addr})
);

bind eld_table_onu eld_table_port_checker u_table_port_checker (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .dba_rd_valid  (dba_rd_valid),
    .dba_rd_ready  (dba_rd_ready),
    .dba_rd_request({2'b00, dba_rd_port, dba_rd_onu}),
    .dba_rsp_valid (dba_rsp_valid),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_rsp_valid(host_rsp_valid),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_payload    ({ev_sev, ev_ierr, ev_addr})
);

bind eld_table_inject eld_table_inject_checker #(
    .NUM_RAMS(NUM_RAMS)
) u_table_inject_checker (
    .clk            (clk),
    .rst            (rst),
    .store_wait     (store_wait),
    .store_taken    (store_taken),
    .ram_store_valid(ram_store_valid),
    .ram_store_taken(ram_store_taken)
);
