// Checkers for the register block

`include "eld_defs.vh"

module eld_regs_checker #(
    parameter int NUM_PORTS = 8
) (
    input logic        clk,
    input logic        rst,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [19:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [63:0] s_axil_wdata,
    input logic [ 7:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [19:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [63:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        host_req_valid,
    input logic        host_req_ready,
    input logic        host_req_write,
    input logic [ 2:0] host_req_table,
    input logic        host_req_active,
    input logic [ 2:0] host_req_port,
    input logic [ 9:0] host_req_index,
    input logic        host_req_word,
    input logic        host_req_high,
    input logic [63:0] host_req_wdata,
    input logic [ 7:0] host_req_wstrb,
    input logic        rec_req_valid,
    input logic        disc_pop,
    input logic        disc_valid,
    input logic        global_write,
    input logic [11:0] global_offset,
    input logic [63:0] wdata_reg,
    input logic [ 7:0] wstrb_reg,
    input logic [ 7:0] commit_reg,
    input logic [ 7:0] commit_taken,
    input logic [ 1:0] map_lead,
    input logic [ 1:0] sup_rogue_count,
    input logic [11:0] sup_filter,
    input logic [ 7:0] sup_release,
    input logic [15:0] scrub_interval,
    input logic [ 7:0] sup_margin,
    input logic [15:0] quiet_words
);

  localparam logic [7:0] PORT_MASK = 8'((1 << NUM_PORTS) - 1);

  logic       aw_done;
  logic       w_done;
  logic       b_done;
  logic       ar_done;
  logic       r_done;
  logic       commit_set;
  logic [7:0] commit_bits;
  int         writes_open;
  int         data_open;
  int         reads_open;
  logic       reset_held = 1'b0;

  assign aw_done = s_axil_awvalid && s_axil_awready;
  assign w_done = s_axil_wvalid && s_axil_wready;
  assign b_done = s_axil_bvalid && s_axil_bready;
  assign ar_done = s_axil_arvalid && s_axil_arready;
  assign r_done = s_axil_rvalid && s_axil_rready;
  assign commit_set = global_write && global_offset == `ELD_REG_COMMIT && wstrb_reg[0];
  assign commit_bits = wdata_reg[7:0] & PORT_MASK;

  // Note a reset that has lasted one edge already
  always @(posedge clk) reset_held <= rst;

  // Count transactions in flight
  always @(posedge clk) begin
    if (rst) begin
      writes_open <= 0;
      data_open   <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(aw_done) - int'(b_done);
      data_open   <= data_open + int'(w_done) - int'(b_done);
      reads_open  <= reads_open + int'(ar_done) - int'(r_done);
    end
  end

  // Nothing is accepted or answered in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_no_response_in_reset :
  assert property (@(posedge clk) rst && reset_held |-> !s_axil_bvalid && !s_axil_rvalid);

  // One read and one write in flight
  a_one_write :
  assert property (@(posedge clk) disable iff (rst) writes_open <= 1 && data_open <= 1);
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) reads_open <= 1);
  a_b_after_write :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> writes_open == 1 &&
                   data_open == 1);
  a_r_after_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> reads_open == 1);

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready |=>
                   s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // The manager keeps its side of the rules
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_awvalid && !s_axil_awready |=>
                   s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_wvalid && !s_axil_wready |=>
                   s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_arvalid && !s_axil_arready |=>
                   s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Table requests hold until accepted
  a_host_hold :
  assert property (@(posedge clk) disable iff (rst) host_req_valid && !host_req_ready |=>
                   host_req_valid && $stable(
      {
        host_req_write,
        host_req_table,
        host_req_active,
        host_req_port,
        host_req_index,
        host_req_word,
        host_req_high,
        host_req_wdata,
        host_req_wstrb
      }
  ));
  // Five table selects, of which only the SLA shadow and ONU windows take writes
  a_host_table :
  assert property (@(posedge clk) disable iff (rst) host_req_valid |->
      host_req_table <= `ELD_TBL_HINT &&
      (host_req_active -> host_req_table == {1'b0, `ELD_TBL_SLA}));
  // The second state window reads the state table alone
  a_host_high_state :
  assert property (@(posedge clk) disable iff (rst) host_req_valid && host_req_high |->
      host_req_table == {1'b0, `ELD_TBL_STATE} && !host_req_active && !host_req_write);
  a_host_write_windows :
  assert property (@(posedge clk) disable iff (rst) host_req_valid && host_req_write |->
      host_req_table == {1'b0, `ELD_TBL_SLA} || host_req_table == {1'b0, `ELD_TBL_ONU});

  a_host_full_strobes :
  assert property (@(posedge clk) disable iff (rst) host_req_valid && host_req_write |->
                   host_req_wstrb == 8'hFF && !host_req_active);

  // Record requests are single pulses
  a_record_pulse :
  assert property (@(posedge clk) disable iff (rst) rec_req_valid |=> !rec_req_valid);

  // Commit requests: a set in the cycle of a take stays, a take alone clears
  a_commit_ports :
  assert property (@(posedge clk) disable iff (rst) (commit_reg & ~PORT_MASK) == 8'd0);
  a_commit_set :
  assert property (@(posedge clk) disable iff (rst) commit_set |=> (commit_reg & $past(
      commit_bits
  )) == $past(
      commit_bits
  ));
  a_commit_take :
  assert property (@(posedge clk) disable iff (rst) !commit_set |=> (commit_reg & $past(
      commit_taken
  )) == 8'd0);

  // Pops only with a head
  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) disc_pop |-> !$past(rst) && $past(disc_valid));

  // Effective values stay in their ranges
  a_lead_range :
  assert property (@(posedge clk) disable iff (rst) map_lead <= 2'd2);
  a_rogue_range :
  assert property (@(posedge clk) disable iff (rst) sup_rogue_count == 2'd1 ||
                   sup_rogue_count == 2'd2);
  a_filter_floor :
  assert property (@(posedge clk) disable iff (rst) 32'(sup_filter) >= 32'(sup_release) + 32'd21);
  a_quiet_ceiling :
  assert property (@(posedge clk) disable iff (rst) quiet_words <= 16'd38880);
  a_scrub_floor :
  assert property (@(posedge clk) disable iff (rst) scrub_interval >= 16'd5);
  a_quiet_floor :
  assert property (@(posedge clk) disable iff (rst) 32'(quiet_words) >= 2 * 32'(sup_filter) +
                   2 * 32'(sup_margin));

endmodule

module eld_regs_port_checker (
    input logic        clk,
    input logic        rst,
    input logic        write_window,
    input logic        window_taken,
    input logic [31:0] window_reg,
    input logic [63:0] merged,
    input logic [15:0] capacity,
    input logic [15:0] min_grant,
    input logic [ 1:0] window_kind
);

  // A window write in the cycle of a take wins
  a_window_write :
  assert property (@(posedge clk) disable iff (rst) write_window |=> window_reg == ($past(
      merged[31:0]
  ) & 32'hFFFF_FF07));
  a_window_take :
  assert property (@(posedge clk) disable iff (rst) window_taken && !write_window |=>
                   window_reg[1:0] == 2'd0 && window_reg[31:2] == $past(
      window_reg[31:2]
  ));

  // Effective values stay in their ranges
  a_capacity :
  assert property (@(posedge clk) disable iff (rst) capacity <= 16'd38880);
  a_min_grant :
  assert property (@(posedge clk) disable iff (rst) min_grant >= 16'd16);
  a_kind :
  assert property (@(posedge clk) disable iff (rst) window_kind != 2'd3);

endmodule
