// Error record proof

`include "eld_defs.vh"

module eld_err_formal #(
    parameter NUM_EVENT_CHANNELS = 2
) (
    input logic                             clk,
    input logic                             rst,
    input logic [   NUM_EVENT_CHANNELS-1:0] ev_valid,
    input logic [ 4*NUM_EVENT_CHANNELS-1:0] ev_record,
    input logic [ 2*NUM_EVENT_CHANNELS-1:0] ev_sev,
    input logic [ 8*NUM_EVENT_CHANNELS-1:0] ev_ierr,
    input logic [64*NUM_EVENT_CHANNELS-1:0] ev_addr,
    input logic [   NUM_EVENT_CHANNELS-1:0] ev_covered,
    input logic                             rec_req_valid,
    input logic                             rec_req_write,
    input logic [                      3:0] rec_req_record,
    input logic [                      2:0] rec_req_offset,
    input logic [                     63:0] rec_req_wdata,
    input logic [                      7:0] rec_req_wstrb
);

  logic [NUM_EVENT_CHANNELS-1:0] ev_ready;
  logic                          rec_rsp_valid;
  logic [                  63:0] rec_rsp_rdata;
  logic [  `ELD_NUM_RECORDS-1:0] errgsr;
  logic                          irq_fhi;
  logic                          irq_eri;
  logic                          irq_cri;
  logic [                   3:0] inject_arm;
  logic [                   3:0] inject_double;
  logic [3:0] store_wait;
  logic [3:0] store_double;
  logic [67:0] store_target;
  logic [3:0] store_taken;

  eld_err_records #(
      .NUM_EVENT_CHANNELS(NUM_EVENT_CHANNELS)
  ) u_records (
      .clk           (clk),
      .rst           (rst),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev_record     (ev_record),
      .ev_sev        (ev_sev),
      .ev_ierr       (ev_ierr),
      .ev_addr       (ev_addr),
      .ev_covered    (ev_covered),
      .rec_req_valid (rec_req_valid),
      .rec_req_write (rec_req_write),
      .rec_req_record(rec_req_record),
      .rec_req_offset(rec_req_offset),
      .rec_req_wdata (rec_req_wdata),
      .rec_req_wstrb (rec_req_wstrb),
      .rec_rsp_valid (rec_rsp_valid),
      .rec_rsp_rdata (rec_rsp_rdata),
      .errgsr        (errgsr),
      .irq_fhi       (irq_fhi),
      .irq_eri       (irq_eri),
      .irq_cri       (irq_cri),
      .inject_arm    (inject_arm),
      .inject_double(inject_double),
      .store_wait(store_wait),
      .store_double(store_double),
      .store_target(store_target),
      .store_taken(store_taken)
  );

  // Start in reset
  logic initial_reg = 1'b1;

  always_ff @(posedge clk) begin
    initial_reg <= 1'b0;
  end

  always_comb begin
    if (initial_reg) assume (rst);
  end

endmodule
