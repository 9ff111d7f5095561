// Core frame tick and commit

`include "eld_defs.vh"

module eld_frame_core (
    input  wire                                   clk,
    input  wire                                   rst,
    // Port 0 line entries
    input  wire                                   line_valid,
    // Only the frame-start flag of the entry is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `ELD_LINE_ENTRY_W-1:0] line_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pass conditions
    input  wire                                   init_done,
    input  wire                                   dba_enable,
    // Commit requests
    input  wire [             `ELD_MAX_PORTS-1:0] commit_pending,
    input  wire [             `ELD_MAX_PORTS-1:0] copy_busy,
    output wire [             `ELD_MAX_PORTS-1:0] commit_taken,
    // Port enables and window requests
    input  wire [             `ELD_MAX_PORTS-1:0] port_enable,
    input  wire                                   pass_busy,
    input  wire [             `ELD_MAX_PORTS-1:0] port_hold,
    input  wire [             `ELD_MAX_PORTS-1:0] port_stale,
    input  wire [           `ELD_MAX_PORTS*2-1:0] window_kind,
    input  wire [  `ELD_MAX_PORTS*`ELD_ONU_W-1:0] window_onu,
    input  wire [  `ELD_MAX_PORTS*`ELD_POS_W-1:0] window_length,
    input  wire [             `ELD_MAX_PORTS-1:0] window_rate,
    output wire [             `ELD_MAX_PORTS-1:0] window_taken,
    // Frame outputs
    output reg                                    tick,
    output reg                                    pass_start,
    output reg  [               `ELD_FRAME_W-1:0] frame_number,
    output reg  [             `ELD_MAX_PORTS-1:0] commit_apply,
    output reg  [`ELD_MAX_PORTS*`ELD_FRAME_W-1:0] commit_frame,
    output reg  [             `ELD_MAX_PORTS-1:0] port_active,
    output reg  [           `ELD_MAX_PORTS*2-1:0] frame_window_kind,
    output reg  [  `ELD_MAX_PORTS*`ELD_ONU_W-1:0] frame_window_onu,
    output reg  [  `ELD_MAX_PORTS*`ELD_POS_W-1:0] frame_window_length,
    output reg  [             `ELD_MAX_PORTS-1:0] frame_window_rate
);

  localparam PORTS = `ELD_MAX_PORTS;

  reg                        start_reg;
  wire                       take;
  wire    [`ELD_FRAME_W-1:0] frame_next;
  wire    [       PORTS-1:0] window_requested;
  integer                    i;

  // Register the frame-start flag of port 0
  always @(posedge clk) begin
    if (rst) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= line_valid && line_entry[`ELD_LINE_FRAME_START];
    end
  end

  // Take commits and windows from the same register state that regs clears
  assign take = start_reg && dba_enable && init_done;
  assign frame_next = frame_number + 1'b1;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_request
      assign window_requested[p] = (window_kind[2*p+:2] != `ELD_WIN_QUIET);
    end
  endgenerate

  // Leave commits pending at an overrun, so the running pass never sees its bank flip
  assign commit_taken = {PORTS{take && !pass_busy}} & commit_pending & ~copy_busy;
  // Take a request only for a port that the coming pass maps without a remainder
  assign window_taken = {PORTS{take && !pass_busy}} & port_enable & ~port_hold & ~port_stale & window_requested;

  always @(posedge clk) begin
    if (rst) begin
      tick         <= 1'b0;
      pass_start   <= 1'b0;
      frame_number <= {`ELD_FRAME_W{1'b1}};
      commit_apply <= {PORTS{1'b0}};
      commit_frame <= {(PORTS * `ELD_FRAME_W) {1'b0}};
      port_active  <= {PORTS{1'b0}};
    end else begin
      tick         <= start_reg;
      pass_start   <= take;
      commit_apply <= commit_taken;
      if (start_reg) begin
        frame_number <= frame_next;
        port_active  <= port_enable;
      end
      for (i = 0; i < PORTS; i = i + 1) begin
        if (commit_taken[i]) begin
          commit_frame[`ELD_FRAME_W*i+:`ELD_FRAME_W] <= frame_next;
        end
      end
    end
  end

  // Latch the windows that the tick takes, and none for the other ports
  always @(posedge clk) begin
    if (rst) begin
      frame_window_kind   <= {(PORTS * 2) {1'b0}};
      frame_window_onu    <= {(PORTS * `ELD_ONU_W) {1'b0}};
      frame_window_length <= {(PORTS * `ELD_POS_W) {1'b0}};
      frame_window_rate   <= {PORTS{1'b0}};
    end else if (take) begin
      for (i = 0; i < PORTS; i = i + 1) begin
        frame_window_kind[2*i+:2] <= window_taken[i] ? window_kind[2*i+:2] : `ELD_WIN_QUIET;
      end
      frame_window_onu    <= window_onu;
      frame_window_length <= window_length;
      frame_window_rate   <= window_rate;
    end
  end

endmodule
