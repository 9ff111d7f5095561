// Per-port register bank

`include "eld_defs.vh"

module eld_regs_port (
    input  wire                     clk,
    input  wire                     rst,
    // Register access
    input  wire                     write_en,
    input  wire [              6:0] reg_offset,
    input  wire [             63:0] wdata,
    input  wire [              7:0] wstrb,
    output reg  [             63:0] rdata,
    // Status
    input  wire                     commit_pending,
    input  wire [ `ELD_FRAME_W-1:0] commit_frame,
    input  wire                     commit_bank,
    input  wire                     copy_busy,
    input  wire [ `ELD_ALLOC_W-1:0] rotation,
    input  wire [             31:0] burst_count,
    input  wire [             31:0] reports_written,
    input  wire [             31:0] reports_discarded,
    input  wire [             31:0] drift_written,
    input  wire [             31:0] maps_sent,
    input  wire [             31:0] maps_withheld,
    input  wire [             31:0] packets_sent,
    input  wire [             31:0] packets_closed,
    input  wire [             31:0] ranging_ranged,
    input  wire [             31:0] ranging_failed,
    input  wire [             31:0] lost_events,
    input  wire                     window_taken,
    // Effective configuration
    output reg                      port_enable,
    output reg  [   `ELD_POS_W-1:0] capacity,
    output reg  [              7:0] guard,
    output reg  [  `ELD_RATE_W-1:0] min_grant,
    output reg  [   `ELD_AGE_W-1:0] age_limit,
    output reg  [`ELD_OFFSET_W-1:0] offset,
    output reg  [   `ELD_OCC_W-1:0] occ_max,
    output reg  [   `ELD_OCC_W-1:0] occ_max25,
    output wire [              1:0] window_kind,
    output wire [   `ELD_ONU_W-1:0] window_onu,
    output wire [   `ELD_POS_W-1:0] window_length,
    output wire                     window_rate
);

  // Register images and writable bits
  localparam [0:0] CTRL_MASK = 1'b1;
  localparam [15:0] CAPACITY_MASK = 16'hFFFF;
  localparam [27:0] BURST_MASK = 28'hFFF_FFFF;
  localparam [11:0] OFFSET_MASK = 12'hFFF;
  localparam [21:0] OCC_MAX_MASK = 22'h3F_FFFF;
  localparam [31:0] WINDOW_MASK = 32'hFFFF_FF07;

  // Reset values
  localparam [15:0] CAPACITY_RESET = `ELD_FRAME_WORDS;
  localparam [27:0] BURST_RESET = {4'd4, 16'd16, 8'd16};
  localparam [21:0] OCC_MAX_RESET = 22'h3F_FFFF;

  // Fields
  localparam BURST_GUARD_LSB = 0;
  localparam BURST_MIN_GRANT_LSB = 8;
  localparam BURST_AGE_LSB = 24;
  localparam WINDOW_KIND_LSB = 0;
  localparam WINDOW_RATE_BIT = 2;
  localparam WINDOW_ONU_LSB = 8;
  localparam WINDOW_LENGTH_LSB = 16;

  reg  [ 0:0] ctrl_reg;
  reg  [15:0] capacity_reg;
  reg  [27:0] burst_reg;
  reg  [11:0] offset_reg;
  reg  [21:0] occ_max_reg;
  reg  [21:0] occ_max25_reg;
  reg  [31:0] window_reg;
  reg  [31:0] window_next;

  wire [63:0] byte_mask;
  // No port register is wider than 32 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        write_ctrl;
  wire        write_capacity;
  wire        write_burst;
  wire        write_offset;
  wire        write_occ_max;
  wire        write_occ_max25;
  wire        write_window;
  wire [15:0] min_grant_raw;
  wire [ 1:0] kind_raw;

  // Expand the byte strobes
  genvar b;
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_mask
      assign byte_mask[8*b+:8] = {8{wstrb[b]}};
    end
  endgenerate

  // Merge the strobed bytes into the current value
  assign merged = (wdata & byte_mask) | (rdata & ~byte_mask);

  assign write_ctrl = write_en && (reg_offset == `ELD_PREG_CTRL);
  assign write_capacity = write_en && (reg_offset == `ELD_PREG_CAPACITY);
  assign write_burst = write_en && (reg_offset == `ELD_PREG_BURST);
  assign write_offset = write_en && (reg_offset == `ELD_PREG_OFFSET);
  assign write_occ_max = write_en && (reg_offset == `ELD_PREG_OCC_MAX);
  assign write_window = write_en && (reg_offset == `ELD_PREG_WINDOW);
  assign write_occ_max25 = write_en && (reg_offset == `ELD_PREG_OCC_MAX25);

  // Take the window request unless the host rewrites it in the same cycle
  always @* begin
    window_next = window_reg;
    if (window_taken) begin
      window_next[WINDOW_KIND_LSB+:2] = 2'd0;
    end
    if (write_window) begin
      window_next = merged[31:0] & WINDOW_MASK;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg      <= 1'b0;
      capacity_reg  <= CAPACITY_RESET;
      burst_reg     <= BURST_RESET;
      offset_reg    <= 12'd0;
      occ_max_reg   <= OCC_MAX_RESET;
      occ_max25_reg <= OCC_MAX_RESET;
      window_reg    <= 32'd0;
    end else begin
      if (write_ctrl) begin
        ctrl_reg <= merged[0:0] & CTRL_MASK;
      end
      if (write_capacity) begin
        capacity_reg <= merged[15:0] & CAPACITY_MASK;
      end
      if (write_burst) begin
        burst_reg <= merged[27:0] & BURST_MASK;
      end
      if (write_offset) begin
        offset_reg <= merged[11:0] & OFFSET_MASK;
      end
      if (write_occ_max) begin
        occ_max_reg <= merged[21:0] & OCC_MAX_MASK;
      end
      if (write_occ_max25) begin
        occ_max25_reg <= merged[21:0] & OCC_MAX_MASK;
      end
      window_reg <= window_next;
    end
  end

  // Read back the addressed register
  always @* begin
    case (reg_offset)
      `ELD_PREG_CTRL: rdata = {63'd0, ctrl_reg};
      `ELD_PREG_CAPACITY: rdata = {48'd0, capacity_reg};
      `ELD_PREG_BURST: rdata = {36'd0, burst_reg};
      `ELD_PREG_OFFSET: rdata = {52'd0, offset_reg};
      `ELD_PREG_OCC_MAX: rdata = {42'd0, occ_max_reg};
      `ELD_PREG_WINDOW: rdata = {32'd0, window_reg};
      `ELD_PREG_COMMIT_STATUS:
      rdata = {29'd0, copy_busy, commit_bank, commit_pending, commit_frame};
      `ELD_PREG_ROTATION: rdata = {54'd0, rotation};
      `ELD_PREG_BURST_COUNT: rdata = {32'd0, burst_count};
      `ELD_PREG_REPORTS: rdata = {reports_discarded, reports_written};
      `ELD_PREG_DRIFT: rdata = {32'd0, drift_written};
      `ELD_PREG_MAPS: rdata = {maps_withheld, maps_sent};
      `ELD_PREG_PAYLOAD: rdata = {packets_closed, packets_sent};
      `ELD_PREG_RANGING: rdata = {ranging_failed, ranging_ranged};
      `ELD_PREG_LOST_EVENTS: rdata = {32'd0, lost_events};
      `ELD_PREG_OCC_MAX25: rdata = {42'd0, occ_max25_reg};
      default: rdata = 64'd0;
    endcase
  end

  // Turn the images into effective values
  assign min_grant_raw = burst_reg[BURST_MIN_GRANT_LSB+:16];
  assign kind_raw = window_reg[WINDOW_KIND_LSB+:2];

  always @(posedge clk) begin
    if (rst) begin
      port_enable <= 1'b0;
      capacity    <= CAPACITY_RESET;
      guard       <= BURST_RESET[BURST_GUARD_LSB+:8];
      min_grant   <= BURST_RESET[BURST_MIN_GRANT_LSB+:16];
      age_limit   <= BURST_RESET[BURST_AGE_LSB+:4];
      offset      <= 12'd0;
      occ_max     <= OCC_MAX_RESET;
      occ_max25   <= OCC_MAX_RESET;
    end else begin
      port_enable <= ctrl_reg[0];
      if (capacity_reg > CAPACITY_RESET) begin
        capacity <= CAPACITY_RESET;
      end else begin
        capacity <= capacity_reg;
      end
      guard <= burst_reg[BURST_GUARD_LSB+:8];
      if (min_grant_raw < `ELD_MIN_GRANT_FLOOR) begin
        min_grant <= `ELD_MIN_GRANT_FLOOR;
      end else begin
        min_grant <= min_grant_raw;
      end
      age_limit <= burst_reg[BURST_AGE_LSB+:4];
      offset    <= offset_reg;
      occ_max   <= occ_max_reg;
      occ_max25 <= occ_max25_reg;
    end
  end

  // Drive the window request straight from its register, because the tick
  // clears exactly the request that it samples in the same cycle. Kind 3 is
  // not a window and acts as none.
  assign window_kind = (kind_raw == 2'd3) ? `ELD_WIN_QUIET : kind_raw;
  assign window_onu = window_reg[WINDOW_ONU_LSB+:8];
  assign window_length = window_reg[WINDOW_LENGTH_LSB+:16];
  assign window_rate = window_reg[WINDOW_RATE_BIT];

endmodule
