// Line frame timer

`include "eld_defs.vh"

module eld_frame_line #(
    parameter NUM_PORTS = 8
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire [`ELD_OFFSET_W*NUM_PORTS-1:0] port_offset,
    input  wire                               line_up,
    input  wire                               line_clk,
    input  wire                               line_rst,
    output wire                               frame_start,
    output wire [              NUM_PORTS-1:0] line_boundary,
    output wire                               line_running
);

  localparam BUNDLE_W = `ELD_OFFSET_W * NUM_PORTS;
  localparam WORD_W = `ELD_POS_W;
  localparam integer LAST_WORD_VALUE = `ELD_FRAME_WORDS - 1;
  localparam [WORD_W-1:0] LAST_WORD = LAST_WORD_VALUE[WORD_W-1:0];
  localparam [WORD_W-1:0] ONE_WORD = 1;

  // Core side
  reg  [ BUNDLE_W-1:0] sent_offset_reg;
  reg                  resend_reg;
  reg                  resend_next;
  reg                  line_up_reg;
  wire                 send_valid;
  wire                 send_ready;
  wire                 send_accept;

  // Line side
  wire                 bundle_valid;
  wire [ BUNDLE_W-1:0] bundle_data;
  wire                 core_rst_line;
  reg  [ BUNDLE_W-1:0] pending_offset_reg;
  reg                  pending_reg;
  reg                  pending_next;
  reg  [ BUNDLE_W-1:0] offset_reg;
  wire [ BUNDLE_W-1:0] offset_next;
  reg                  running_reg;
  reg  [   WORD_W-1:0] word_reg;
  wire [   WORD_W-1:0] word_next;
  wire                 apply_pending;
  reg                  frame_start_reg;
  reg  [NUM_PORTS-1:0] boundary_reg;
  wire [NUM_PORTS-1:0] boundary_next;

  // Send the bundle when it changes, after a core reset and when the line
  // comes back. A line reset can swallow a toggle in flight, so the resend
  // on line_up repairs that case.
  assign send_valid  = resend_reg || (port_offset != sent_offset_reg);
  assign send_accept = send_valid && send_ready;

  always @(*) begin
    resend_next = resend_reg;
    if (send_accept) begin
      resend_next = 1'b0;
    end
    if (line_up && !line_up_reg) begin
      resend_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sent_offset_reg <= {BUNDLE_W{1'b0}};
      resend_reg      <= 1'b1;
      line_up_reg     <= 1'b0;
    end else begin
      if (send_accept) begin
        sent_offset_reg <= port_offset;
      end
      resend_reg  <= resend_next;
      line_up_reg <= line_up;
    end
  end

  eld_sync_handshake #(
      .WIDTH(BUNDLE_W)
  ) u_offset_sync (
      .src_clk  (clk),
      .src_rst  (rst),
      .src_valid(send_valid),
      .src_ready(send_ready),
      .src_data (port_offset),
      .dst_clk  (line_clk),
      .dst_rst  (line_rst),
      .dst_valid(bundle_valid),
      .dst_data (bundle_data)
  );

  // Offsets follow the core registers, so they return to zero with a core
  // reset and survive a line reset. The chain is not reset, to see the core
  // reset while the line is in reset too.
  eld_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_core_rst_sync (
      .clk(line_clk),
      .rst(1'b0),
      .d  (rst),
      .q  (core_rst_line)
  );

  // Hold a received bundle until the next word 0
  always @(*) begin
    pending_next = pending_reg;
    if (apply_pending) begin
      pending_next = 1'b0;
    end
    if (bundle_valid) begin
      pending_next = 1'b1;
    end
  end

  assign offset_next = apply_pending ? pending_offset_reg : offset_reg;

  always @(posedge line_clk) begin
    if (core_rst_line) begin
      pending_reg        <= 1'b0;
      pending_offset_reg <= {BUNDLE_W{1'b0}};
      offset_reg         <= {BUNDLE_W{1'b0}};
    end else begin
      pending_reg <= pending_next;
      if (bundle_valid) begin
        pending_offset_reg <= bundle_data;
      end
      offset_reg <= offset_next;
    end
  end

  // Count words, restarting at word 0 after reset
  assign word_next     = !running_reg ? {WORD_W{1'b0}} : (word_reg == LAST_WORD) ? {WORD_W{1'b0}} : word_reg + ONE_WORD;
  assign apply_pending = pending_reg && !line_rst && (word_next == {WORD_W{1'b0}});

  // Mark each port boundary
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [`ELD_OFFSET_W-1:0] port_offset_next;

      assign port_offset_next = offset_next[`ELD_OFFSET_W*port+:`ELD_OFFSET_W];
      assign boundary_next[port] = (word_next == {{(WORD_W - `ELD_OFFSET_W) {1'b0}}, port_offset_next});
    end
  endgenerate

  always @(posedge line_clk) begin
    if (line_rst) begin
      running_reg     <= 1'b0;
      word_reg        <= {WORD_W{1'b0}};
      frame_start_reg <= 1'b0;
      boundary_reg    <= {NUM_PORTS{1'b0}};
    end else begin
      running_reg     <= 1'b1;
      word_reg        <= word_next;
      frame_start_reg <= (word_next == {WORD_W{1'b0}});
      boundary_reg    <= boundary_next;
    end
  end

  assign frame_start   = frame_start_reg;
  assign line_boundary = boundary_reg;
  assign line_running  = running_reg;

endmodule
