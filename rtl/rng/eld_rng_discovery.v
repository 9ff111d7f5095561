// Discovery FIFO

`include "eld_defs.vh"

module eld_rng_discovery #(
    parameter NUM_PORTS = 8
) (
    input wire clk,
    input wire rst,

    // Good responses held per lane
    input  wire [             NUM_PORTS-1:0] lane_valid,
    output wire [             NUM_PORTS-1:0] lane_taken,
    input  wire [          64*NUM_PORTS-1:0] lane_sn,
    input  wire [  `ELD_POS_W*NUM_PORTS-1:0] lane_delim,
    input  wire [`ELD_FRAME_W*NUM_PORTS-1:0] lane_frame,
    input  wire [             NUM_PORTS-1:0] lane_overrun,

    // Head entry for the register block
    output wire                    disc_valid,
    output wire [            63:0] disc_sn,
    output wire [ `ELD_PORT_W-1:0] disc_port,
    output wire [  `ELD_POS_W-1:0] disc_position,
    output wire [`ELD_FRAME_W-1:0] disc_frame,
    input  wire                    disc_pop,

    output wire [15:0] disc_dropped
);

  localparam DEPTH = 16;
  localparam ENTRY_W = 64 + `ELD_PORT_W + `ELD_POS_W + `ELD_FRAME_W;
  localparam STEP_W = $clog2(NUM_PORTS + 2);

  wire [NUM_PORTS-1:0] grant;
  reg                  push_valid;
  reg  [  ENTRY_W-1:0] push_entry;
  wire                 push_ready;
  wire [  ENTRY_W-1:0] head;
  reg  [   STEP_W-1:0] drop_step;
  reg  [   STEP_W-1:0] drop_step_reg;
  reg  [         15:0] dropped_reg;

  // Offer one lane a cycle; a full FIFO drops it
  eld_rng_round_robin #(
      .WIDTH(NUM_PORTS)
  ) u_arbiter (
      .clk    (clk),
      .rst    (rst),
      .request(lane_valid),
      .enable (1'b1),
      .grant  (grant)
  );

  assign lane_taken = grant;

  // Select the granted lane
  integer lane;
  always @(*) begin
    push_valid = 1'b0;
    push_entry = {ENTRY_W{1'b0}};
    for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin
      if (grant[lane]) begin
        push_valid = 1'b1;
        push_entry = push_entry | {
          lane_sn[64*lane+:64],
          lane[`ELD_PORT_W-1:0],
          lane_delim[`ELD_POS_W*lane+:`ELD_POS_W],
          lane_frame[`ELD_FRAME_W*lane+:`ELD_FRAME_W]
        };
      end
    end
  end

  eld_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid),
      .s_ready(push_ready),
      .s_data (push_entry),
      .m_valid(disc_valid),
      .m_ready(disc_pop),
      .m_data (head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {disc_sn, disc_port, disc_position, disc_frame} = head;

  // Count drops, the sum registered ahead of the add
  integer source;
  always @(*) begin
    drop_step = (push_valid && !push_ready) ? {{(STEP_W - 1) {1'b0}}, 1'b1} : {STEP_W{1'b0}};
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      drop_step = drop_step + {{(STEP_W - 1) {1'b0}}, lane_overrun[source]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      drop_step_reg <= {STEP_W{1'b0}};
      dropped_reg   <= 16'd0;
    end else begin
      drop_step_reg <= drop_step;
      dropped_reg   <= dropped_reg + {{(16 - STEP_W) {1'b0}}, drop_step_reg};
    end
  end

  assign disc_dropped = dropped_reg;

endmodule
