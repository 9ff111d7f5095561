// DBA hint gap counts, read interlock and counters

`include "eld_defs.vh"

module eld_dba_hint #(
    parameter NUM_PORTS = 8,
    parameter USED_W    = 14
) (
    input  wire                 clk,
    input  wire                 rst,
    // Pass control
    input  wire                 frame_tick,
    input  wire                 tick_slot,
    input  wire                 pass_accept,
    input  wire                 tick_enable,
    input  wire [NUM_PORTS-1:0] sweep,
    input  wire                 pass_running,
    input  wire                 pass_end,
    input  wire                 pass_slot,
    input  wire [          1:0] hint_write_pending,
    // Hints as pass 1 reads them
    input  wire                 hint_used,
    input  wire                 hint_ignored,
    // Results
    output wire                 hint_open,
    output wire [NUM_PORTS-1:0] hgap_all,
    output wire [         31:0] hint_used_last,
    output wire [         31:0] hint_used_total,
    output wire [         31:0] hint_ignored_count
);

  localparam UNREAD_W = 8;
  localparam [UNREAD_W-1:0] GAP_FRAMES = 8'd254;
  localparam [UNREAD_W-1:0] GAP_FRAMES_BEFORE = 8'd253;

  reg  [UNREAD_W*2*NUM_PORTS-1:0] unread_reg;
  wire [           NUM_PORTS-1:0] gap_found;
  reg  [           NUM_PORTS-1:0] hgap_all_reg;
  // Only bit 0 of the shifted flags is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                     1:0] pending_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                             open_reg;
  reg  [              USED_W-1:0] used_pass_reg;
  reg  [              USED_W-1:0] ignored_pass_reg;
  reg  [                    31:0] used_last_reg;
  reg  [                    31:0] used_total_reg;
  reg  [                    31:0] ignored_reg;

  // Count the frames since each port's last pass of each hint parity, as for
  // the report slots, with the parity of the map frame that the tick's pass
  // builds. A pass without hints leaves the counts running.
  genvar unread_port;
  generate
    for (unread_port = 0; unread_port < NUM_PORTS; unread_port = unread_port + 1) begin : g_unread
      wire [UNREAD_W-1:0] count_even = unread_reg[(2*unread_port)*UNREAD_W+:UNREAD_W];
      wire [UNREAD_W-1:0] count_odd = unread_reg[(2*unread_port+1)*UNREAD_W+:UNREAD_W];
      wire [UNREAD_W-1:0] count_read;
      wire swept_even;
      wire swept_odd;

      assign count_read = tick_slot ? count_odd : count_even;
      assign gap_found[unread_port] = (count_read == GAP_FRAMES)
          || (frame_tick && (count_read == GAP_FRAMES_BEFORE));
      assign swept_even = pass_accept && tick_enable && sweep[unread_port] && !tick_slot;
      assign swept_odd = pass_accept && tick_enable && sweep[unread_port] && tick_slot;

      always @(posedge clk) begin
        if (rst) begin
          unread_reg[(2*unread_port)*UNREAD_W+:UNREAD_W]   <= {UNREAD_W{1'b0}};
          unread_reg[(2*unread_port+1)*UNREAD_W+:UNREAD_W] <= {UNREAD_W{1'b0}};
        end else begin
          if (swept_even) begin
            unread_reg[(2*unread_port)*UNREAD_W+:UNREAD_W] <= {UNREAD_W{1'b0}};
          end else if (frame_tick && (count_even != GAP_FRAMES)) begin
            unread_reg[(2*unread_port)*UNREAD_W+:UNREAD_W] <= count_even + 1'b1;
          end
          if (swept_odd) begin
            unread_reg[(2*unread_port+1)*UNREAD_W+:UNREAD_W] <= {UNREAD_W{1'b0}};
          end else if (frame_tick && (count_odd != GAP_FRAMES)) begin
            unread_reg[(2*unread_port+1)*UNREAD_W+:UNREAD_W] <= count_odd + 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      hgap_all_reg <= {NUM_PORTS{1'b0}};
    end else if (pass_accept) begin
      hgap_all_reg <= gap_found;
    end
  end

  // Open the hint reads once no admitted hint of the pass's parity waits for
  // its write. Admission holds that parity from the pass's first cycle, so the
  // flag stays set until the next pass.
  assign pending_shifted = hint_write_pending >> pass_slot;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
    end else if (pass_accept) begin
      open_reg <= 1'b0;
    end else if (pass_running && !pending_shifted[0]) begin
      open_reg <= 1'b1;
    end
  end

  // Count the pass's used and ignored hints, and add them when it ends
  always @(posedge clk) begin
    if (rst) begin
      used_pass_reg    <= {USED_W{1'b0}};
      ignored_pass_reg <= {USED_W{1'b0}};
      used_last_reg    <= 32'd0;
      used_total_reg   <= 32'd0;
      ignored_reg      <= 32'd0;
    end else begin
      if (pass_accept) begin
        used_pass_reg    <= {USED_W{1'b0}};
        ignored_pass_reg <= {USED_W{1'b0}};
      end else begin
        if (hint_used) begin
          used_pass_reg <= used_pass_reg + 1'b1;
        end
        if (hint_ignored) begin
          ignored_pass_reg <= ignored_pass_reg + 1'b1;
        end
      end
      if (pass_end) begin
        used_last_reg  <= {{(32 - USED_W) {1'b0}}, used_pass_reg};
        used_total_reg <= used_total_reg + {{(32 - USED_W) {1'b0}}, used_pass_reg};
        ignored_reg    <= ignored_reg + {{(32 - USED_W) {1'b0}}, ignored_pass_reg};
      end
    end
  end

  assign hint_open = open_reg;
  assign hgap_all = hgap_all_reg;
  assign hint_used_last = used_last_reg;
  assign hint_used_total = used_total_reg;
  assign hint_ignored_count = ignored_reg;

endmodule
