// Upstream payload path

`include "eld_defs.vh"

module eld_up_payload #(
    parameter NUM_PORTS = 8,
    parameter DEPTH     = 128,
    parameter LEVEL_W   = 8
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [                NUM_PORTS-1:0] s_pay_valid,
    input  wire [`ELD_PHY_DATA_W*NUM_PORTS-1:0] s_pay_word,
    input  wire [                NUM_PORTS-1:0] s_pay_rate,
    input  wire [                NUM_PORTS-1:0] s_pay_poison,
    input  wire [  `ELD_GALLOC_W*NUM_PORTS-1:0] s_pay_alloc,
    input  wire [                NUM_PORTS-1:0] s_pay_first,
    input  wire [                NUM_PORTS-1:0] s_pay_last,
    input  wire [                NUM_PORTS-1:0] s_pay_close,
    output wire                                 m_axis_up_tvalid,
    input  wire                                 m_axis_up_tready,
    output wire [                        255:0] m_axis_up_tdata,
    output wire [                         31:0] m_axis_up_tkeep,
    output wire                                 m_axis_up_tlast,
    output wire [                          2:0] m_axis_up_tdest,
    output wire [            `ELD_GALLOC_W-1:0] m_axis_up_tid,
    output wire [                          7:0] m_axis_up_tuser,
    output wire [                NUM_PORTS-1:0] ev_valid,
    input  wire [                NUM_PORTS-1:0] ev_ready,
    output wire [              4*NUM_PORTS-1:0] ev_record,
    output wire [              2*NUM_PORTS-1:0] ev_sev,
    output wire [              8*NUM_PORTS-1:0] ev_ierr,
    output wire [             64*NUM_PORTS-1:0] ev_addr,
    output wire [                NUM_PORTS-1:0] ev_covered,
    output wire [             32*NUM_PORTS-1:0] packets_sent,
    output wire [             32*NUM_PORTS-1:0] packets_closed,
    output wire [        LEVEL_W*NUM_PORTS-1:0] buffer_level
);

  localparam DATA_W = `ELD_BEAT_W;
  localparam WORD_W = `ELD_PHY_DATA_W;
  localparam ALLOC_W = `ELD_GALLOC_W;
  localparam COUNTER_W = 32;
  localparam [COUNTER_W-1:0] ONE = 1;

  // Buffer outputs toward the merge
  wire [        NUM_PORTS-1:0] beat_valid;
  wire [        NUM_PORTS-1:0] beat_ready;
  wire [ DATA_W*NUM_PORTS-1:0] beat_data;
  wire [      5*NUM_PORTS-1:0] beat_halves;
  wire [      8*NUM_PORTS-1:0] beat_user;
  wire [        NUM_PORTS-1:0] beat_last;
  wire [        NUM_PORTS-1:0] beat_close;
  wire [ALLOC_W*NUM_PORTS-1:0] beat_alloc;
  wire                         out_close;
  wire                         out_end;

  // Count packets as their last beat leaves
  assign out_end = m_axis_up_tvalid && m_axis_up_tready && m_axis_up_tlast;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire               pack_valid;
      wire [ DATA_W-1:0] pack_data;
      wire [        4:0] pack_halves;
      wire [        7:0] pack_user;
      wire               pack_first;
      wire               pack_last;
      wire               pack_close;
      wire [ALLOC_W-1:0] pack_alloc;
      wire               poisoned_valid;
      wire [ALLOC_W-1:0] poisoned_alloc;
      wire               overflow_valid;
      wire               dropped_valid;
      wire [ALLOC_W-1:0] loss_alloc;
      localparam [2:0] PORT_ID = port;
      wire                 port_end;
      reg                  sent_event_reg;
      reg                  closed_event_reg;
      reg  [COUNTER_W-1:0] sent_reg;
      reg  [COUNTER_W-1:0] closed_reg;
      reg  [COUNTER_W-1:0] closed_step;

      eld_up_pack u_pack (
          .clk           (clk),
          .rst           (rst),
          .s_pay_valid   (s_pay_valid[port]),
          .s_pay_word    (s_pay_word[WORD_W*port+:WORD_W]),
          .s_pay_rate    (s_pay_rate[port]),
          .s_pay_poison  (s_pay_poison[port]),
          .s_pay_alloc   (s_pay_alloc[ALLOC_W*port+:ALLOC_W]),
          .s_pay_first   (s_pay_first[port]),
          .s_pay_last    (s_pay_last[port]),
          .s_pay_close   (s_pay_close[port]),
          .m_beat_valid  (pack_valid),
          .m_beat_data   (pack_data),
          .m_beat_halves (pack_halves),
          .m_beat_user   (pack_user),
          .m_beat_first  (pack_first),
          .m_beat_last   (pack_last),
          .m_beat_close  (pack_close),
          .m_beat_alloc  (pack_alloc),
          .poisoned_valid(poisoned_valid),
          .poisoned_alloc(poisoned_alloc)
      );

      eld_up_buffer #(
          .DEPTH  (DEPTH),
          .COUNT_W(LEVEL_W)
      ) u_buffer (
          .clk           (clk),
          .rst           (rst),
          .s_beat_valid  (pack_valid),
          .s_beat_data   (pack_data),
          .s_beat_halves (pack_halves),
          .s_beat_user   (pack_user),
          .s_beat_first  (pack_first),
          .s_beat_last   (pack_last),
          .s_beat_close  (pack_close),
          .s_beat_alloc  (pack_alloc),
          .m_beat_valid  (beat_valid[port]),
          .m_beat_ready  (beat_ready[port]),
          .m_beat_data   (beat_data[DATA_W*port+:DATA_W]),
          .m_beat_halves (beat_halves[5*port+:5]),
          .m_beat_user   (beat_user[8*port+:8]),
          .m_beat_last   (beat_last[port]),
          .m_beat_close  (beat_close[port]),
          .m_beat_alloc  (beat_alloc[ALLOC_W*port+:ALLOC_W]),
          .level         (buffer_level[LEVEL_W*port+:LEVEL_W]),
          .overflow_valid(overflow_valid),
          .dropped_valid (dropped_valid),
          .event_alloc   (loss_alloc)
      );

      eld_up_event #(
          .PORT(port)
      ) u_event (
          .clk           (clk),
          .rst           (rst),
          .poisoned_valid(poisoned_valid),
          .poisoned_alloc(poisoned_alloc),
          .overflow_valid(overflow_valid),
          .dropped_valid (dropped_valid),
          .loss_alloc    (loss_alloc),
          .ev_valid      (ev_valid[port]),
          .ev_ready      (ev_ready[port]),
          .ev_record     (ev_record[4*port+:4]),
          .ev_sev        (ev_sev[2*port+:2]),
          .ev_ierr       (ev_ierr[8*port+:8]),
          .ev_addr       (ev_addr[64*port+:64]),
          .ev_covered    (ev_covered[port])
      );

      assign port_end = out_end && (m_axis_up_tdest == PORT_ID);

      // Count complete packets, and closed or dropped ones. The ends are
      // registered first to keep tready off the counter adders.
      always @(*) begin
        closed_step = {COUNTER_W{1'b0}};
        if (closed_event_reg) begin
          closed_step = closed_step + ONE;
        end
        if (dropped_valid) begin
          closed_step = closed_step + ONE;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          sent_event_reg   <= 1'b0;
          closed_event_reg <= 1'b0;
          sent_reg         <= {COUNTER_W{1'b0}};
          closed_reg       <= {COUNTER_W{1'b0}};
        end else begin
          sent_event_reg   <= port_end && !out_close;
          closed_event_reg <= port_end && out_close;
          if (sent_event_reg) begin
            sent_reg <= sent_reg + ONE;
          end
          closed_reg <= closed_reg + closed_step;
        end
      end

      assign packets_sent[COUNTER_W*port+:COUNTER_W]   = sent_reg;
      assign packets_closed[COUNTER_W*port+:COUNTER_W] = closed_reg;
    end
  endgenerate

  eld_up_merge #(
      .NUM_PORTS(NUM_PORTS)
  ) u_merge (
      .clk             (clk),
      .rst             (rst),
      .s_beat_valid    (beat_valid),
      .s_beat_ready    (beat_ready),
      .s_beat_data     (beat_data),
      .s_beat_halves   (beat_halves),
      .s_beat_user     (beat_user),
      .s_beat_last     (beat_last),
      .s_beat_close    (beat_close),
      .s_beat_alloc    (beat_alloc),
      .m_axis_up_tvalid(m_axis_up_tvalid),
      .m_axis_up_tready(m_axis_up_tready),
      .m_axis_up_tdata (m_axis_up_tdata),
      .m_axis_up_tkeep (m_axis_up_tkeep),
      .m_axis_up_tlast (m_axis_up_tlast),
      .m_axis_up_tdest (m_axis_up_tdest),
      .m_axis_up_tid   (m_axis_up_tid),
      .m_axis_up_tuser (m_axis_up_tuser),
      .m_close         (out_close)
  );

endmodule
