// Checkers for the table controllers

module eld_table_ctrl_checker #(
    parameter int ADDR_W = 8,
    parameter int CODE_W = 16
) (
    input logic clk,
    input logic rst,
    input logic init_active_reg,

    // Client handshakes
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
    input logic               dba_rsp_valid,
    input logic               head_pop,
    input logic               clear_wb_valid,
    input logic               clear_wb_fire,
    input logic               ingest_fire,
    input logic               ingest_slot,
    input logic [ ADDR_W-1:0] ingest_addr,
    input logic [ ADDR_W-1:0] clear_addr_reg [DEPTH],
    input logic [  DEPTH-1:0] clear_slot_reg,
    input logic [  DEPTH-1:0] clear_live_reg,
    input logic [  DEPTH-1:0] clear_read_reg,
    input logic [  PTR_W-1:0] clear_head_reg,
    input logic [  PTR_W-1:0] clear_answer_reg,
    input logic [COUNT_W-1:0] clear_count_reg
);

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

  // A clear write holds until taken
  a_clear_wb_hold :
  assert property (@(posedge clk) disable iff (rst)
      clear_wb_valid && !clear_wb_fire |=> clear_wb_valid && $stable(
      clear_head_reg
  ));

  // No ingest write reaches a slot between its read and its clear, which
  // would otherwise empty a report that the pass never saw
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    a_clear_no_ingest :
    assert property (@(posedge clk) disable iff (rst) ingest_fire && clear_live_reg[entry]
        |-> ingest_slot != clear_slot_reg[entry] || ingest_addr != clear_addr_reg[entry]);
  end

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
    .ADDR_W(ADDR_W),
    .CODE_W(CODE_W)
) u_table_ctrl_checker (
    .clk            (clk),
    .rst            (rst),
    .init_active_reg(init_active_reg),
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

bind eld_table_report eld_table_clear_checker #(
    .ADDR_W(ADDR_W)
) u_table_clear_checker (
    .clk             (clk),
    .rst             (rst),
    .read_fire       (read_fire),
    .dba_rsp_valid   (dba_rsp_valid),
    .head_pop        (head_pop),
    .clear_wb_valid  (clear_wb_valid),
    .clear_wb_fire   (clear_wb_fire),
    .ingest_fire     (ing_wr_valid && ing_wr_ready),
    .ingest_slot     (ing_wr_slot),
    .ingest_addr     (ing_wr_wide[ADDR_W-1:0]),
    .clear_addr_reg  (clear_addr_reg),
    .clear_slot_reg  (clear_slot_reg),
    .clear_live_reg  (clear_live_reg),
    .clear_read_reg  (clear_read_reg),
    .clear_head_reg  (clear_head_reg),
    .clear_answer_reg(clear_answer_reg),
    .clear_count_reg (clear_count_reg)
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
