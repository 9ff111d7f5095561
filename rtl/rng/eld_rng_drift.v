// Drift tracking

`include "eld_defs.vh"

module eld_rng_drift #(
    parameter NUM_PORTS = 8
) (
    input  wire                               clk,
    input  wire                               rst,

    // Drift samples from the supervisor lanes
    input  wire [NUM_PORTS-1:0]               s_drift_valid,
    output wire [NUM_PORTS-1:0]               s_drift_ready,
    input  wire [`ELD_GONU_W*NUM_PORTS-1:0]   s_drift_onu,
    input  wire [9*NUM_PORTS-1:0]             s_drift_offset,
    input  wire [`ELD_EQD_W*NUM_PORTS-1:0]    s_drift_eqd,

    // Equalization-delay writes to the ONU table
    output wire                               m_rmw_valid,
    input  wire                               m_rmw_ready,
    output wire [`ELD_PORT_W-1:0]             m_rmw_port,
    output wire [`ELD_ONU_W-1:0]              m_rmw_onu,
    output wire [`ELD_EQD_W-1:0]              m_rmw_eqd,

    // Samples taken per port
    output wire [32*NUM_PORTS-1:0]            drift_written
);

  localparam QUEUE_DEPTH = 8;
  localparam ENTRY_W = `ELD_PORT_W + `ELD_ONU_W + `ELD_EQD_W;
  localparam [`ELD_EQD_W:0] EQD_MAX = {1'b0, {`ELD_EQD_W{1'b1}}};

  reg  [NUM_PORTS-1:0] turn_reg;
  wire [NUM_PORTS-1:0] grant;
  wire                 queue_ready;
  reg                  pick_valid;
  reg  [ENTRY_W-1:0]   pick_entry;
  reg  [31:0]          written_reg[0:NUM_PORTS-1];

  // Grant one lane a cycle, starting after the last one served
  function [NUM_PORTS-1:0] round_robin;
    input [NUM_PORTS-1:0] request;
    input [NUM_PORTS-1:0] turn;
    reg   [2*NUM_PORTS-1:0] doubled;
    reg   [2*NUM_PORTS-1:0] masked;
    reg   [NUM_PORTS-1:0]   first;
    integer i;
    begin
      doubled = {request, request} & ~({turn, turn} - 1'b1);
      masked = doubled & ~(doubled - 1'b1);
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        first[i] = masked[i] | masked[i+NUM_PORTS];
      end
      round_robin = first;
    end
  endfunction

  assign grant = queue_ready ? round_robin(s_drift_valid, turn_reg) : {NUM_PORTS{1'b0}};
  assign s_drift_ready = grant;

  // Turn the granted sample into an absolute delay
  integer lane;
  reg signed [`ELD_EQD_W+1:0] corrected;
  always @* begin
    pick_valid = 1'b0;
    pick_entry = {ENTRY_W{1'b0}};
    corrected = {(`ELD_EQD_W + 2) {1'b0}};
    for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin
      if (grant[lane]) begin
        corrected = $signed({2'b00, s_drift_eqd[lane*`ELD_EQD_W+:`ELD_EQD_W]}) -
                    $signed({{(`ELD_EQD_W - 7) {s_drift_offset[lane*9+8]}}, s_drift_offset[lane*9+:9]});
        pick_valid = 1'b1;
        pick_entry[`ELD_EQD_W-1:0] = (corrected < 0) ? {`ELD_EQD_W{1'b0}} :
                                     (corrected > $signed({1'b0, EQD_MAX})) ? EQD_MAX[`ELD_EQD_W-1:0] :
                                     corrected[`ELD_EQD_W-1:0];
        pick_entry[`ELD_EQD_W+:`ELD_ONU_W] = s_drift_onu[lane*`ELD_GONU_W+:`ELD_ONU_W];
        pick_entry[`ELD_EQD_W+`ELD_ONU_W+:`ELD_PORT_W] = lane[`ELD_PORT_W-1:0];
      end
    end
  end

  // Move the turn past the lane served
  wire [NUM_PORTS-1:0] turn_next;
  generate
    if (NUM_PORTS > 1) begin : g_rotate
      assign turn_next = {grant[NUM_PORTS-2:0], grant[NUM_PORTS-1]};
    end else begin : g_single
      assign turn_next = grant;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= {{(NUM_PORTS - 1) {1'b0}}, 1'b1};
    end else if (|grant) begin
      turn_reg <= turn_next;
    end
  end

  // Queue the writes for the ONU table
  wire [ENTRY_W-1:0] head;

  eld_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pick_valid),
      .s_ready(queue_ready),
      .s_data (pick_entry),
      .m_valid(m_rmw_valid),
      .m_ready(m_rmw_ready),
      .m_data (head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign m_rmw_eqd  = head[`ELD_EQD_W-1:0];
  assign m_rmw_onu  = head[`ELD_EQD_W+:`ELD_ONU_W];
  assign m_rmw_port = head[`ELD_EQD_W+`ELD_ONU_W+:`ELD_PORT_W];

  // Count samples taken per port
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_count
      always @(posedge clk) begin
        if (rst) begin
          written_reg[port] <= 32'd0;
        end else if (grant[port]) begin
          written_reg[port] <= written_reg[port] + 32'd1;
        end
      end
      assign drift_written[port*32+:32] = written_reg[port];
    end
  endgenerate

endmodule
