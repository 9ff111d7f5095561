// Line capture and input crossing

`include "eld_defs.vh"

module eld_up_input #(
    parameter NUM_PORTS  = 8,
    parameter FIFO_DEPTH = 16
) (
    input  wire                                   line_clk,
    input  wire                                   line_rst,
    input  wire                                   line_running,
    input  wire                                   frame_start,
    input  wire [                  NUM_PORTS-1:0] line_boundary,
    input  wire [  `ELD_PHY_DATA_W*NUM_PORTS-1:0] phy_data,
    input  wire [                  NUM_PORTS-1:0] phy_rate,
    input  wire [                  NUM_PORTS-1:0] phy_valid,
    input  wire [                  NUM_PORTS-1:0] phy_burst_start,
    input  wire [                  NUM_PORTS-1:0] phy_delim_found,
    input  wire [                  NUM_PORTS-1:0] phy_signal_detect,
    input  wire [                  NUM_PORTS-1:0] phy_fec_valid,
    input  wire [  `ELD_FEC_CORR_W*NUM_PORTS-1:0] phy_fec_corrected,
    input  wire [                  NUM_PORTS-1:0] phy_fec_uncorrectable,
    input  wire                                   clk,
    input  wire                                   rst,
    output wire                                   line_up,
    output wire [                  NUM_PORTS-1:0] line_valid,
    output wire [`ELD_LINE_ENTRY_W*NUM_PORTS-1:0] line_entry,
    output wire                                   ev_valid,
    input  wire                                   ev_ready,
    output wire [                            3:0] ev_record,
    output wire [                            1:0] ev_sev,
    output wire [                            7:0] ev_ierr,
    output wire [                           63:0] ev_addr,
    output wire                                   ev_covered
);

  localparam ENTRY_W = `ELD_LINE_ENTRY_W;
  localparam PORT_INDEX_W = `ELD_PORT_W;
  localparam HOLD_COUNT_W = 5;
  localparam [HOLD_COUNT_W-1:0] HOLD_MIN_CYCLES = 16;
  localparam [HOLD_COUNT_W-1:0] ONE_COUNT = 1;

  // Restart of the FIFOs
  reg                     hold_reg;
  reg                     hold_next;
  reg  [HOLD_COUNT_W-1:0] hold_count_reg;
  wire                    hold_long;
  wire                    write_down;
  wire                    write_down_seen;
  wire                    read_rst;
  wire                    overflow_src_rst;

  // Lockstep crossing
  wire [   NUM_PORTS-1:0] write_ready;
  wire                    write_all_ready;
  wire [   NUM_PORTS-1:0] read_valid;
  wire                    read_all_valid;

  // Overflow events
  wire [   NUM_PORTS-1:0] overflow_pulse;
  reg  [   NUM_PORTS-1:0] overflow_pending_reg;
  reg  [   NUM_PORTS-1:0] overflow_pending_next;
  reg  [   NUM_PORTS-1:0] overflow_second_reg;
  reg  [   NUM_PORTS-1:0] overflow_second_next;
  wire [   NUM_PORTS-1:0] pending_kept;
  wire [   NUM_PORTS-1:0] second_kept;
  reg  [   NUM_PORTS-1:0] last_port_reg;
  wire [   NUM_PORTS-1:0] pick;
  reg  [PORT_INDEX_W-1:0] pick_index;
  reg                     ev_valid_reg;
  reg  [PORT_INDEX_W-1:0] ev_port_reg;
  wire                    ev_load;

  function [NUM_PORTS-1:0] round_robin;
    input [NUM_PORTS-1:0] request;
    input [NUM_PORTS-1:0] last;
    reg [NUM_PORTS-1:0] above;
    reg [NUM_PORTS-1:0] masked;
    integer bit_index;
    begin
      above = {NUM_PORTS{1'b0}};
      for (bit_index = 1; bit_index < NUM_PORTS; bit_index = bit_index + 1) begin
        above[bit_index] = above[bit_index-1] | last[bit_index-1];
      end
      masked = request & above;
      if (masked != {NUM_PORTS{1'b0}}) begin
        round_robin = masked & (~masked + {{(NUM_PORTS - 1) {1'b0}}, 1'b1});
      end else begin
        round_robin = request & (~request + {{(NUM_PORTS - 1) {1'b0}}, 1'b1});
      end
    end
  endfunction

  // Hold both sides of every FIFO from a core reset until the line side has
  // seen it. The minimum length makes sure the acknowledgement belongs to
  // this hold and not to one just before it.
  assign hold_long = (hold_count_reg == HOLD_MIN_CYCLES);

  always @(*) begin
    hold_next = hold_reg;
    if (hold_long && write_down_seen) begin
      hold_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hold_reg       <= 1'b1;
      hold_count_reg <= {HOLD_COUNT_W{1'b0}};
    end else begin
      hold_reg <= hold_next;
      if (hold_reg && !hold_long) begin
        hold_count_reg <= hold_count_reg + ONE_COUNT;
      end
    end
  end

  assign read_rst = rst || hold_reg;

  // Both chains run through either reset so each side sees the other
  eld_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_hold_sync (
      .clk(line_clk),
      .rst(1'b0),
      .d  (hold_reg),
      .q  (write_down)
  );

  eld_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_hold_ack_sync (
      .clk(clk),
      .rst(1'b0),
      .d  (write_down),
      .q  (write_down_seen)
  );

  // Report the frame timer to the core
  eld_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_line_up_sync (
      .clk(clk),
      .rst(rst),
      .d  (line_running),
      .q  (line_up)
  );

  // A toggle reset by the line reset alone would give a false pulse
  assign overflow_src_rst = line_rst && write_down;

  // Write every FIFO in the same line cycle and pop them all together, so the
  // ports never differ by an entry whatever the skew of their pointer
  // synchronizers. A sample that finds any FIFO full is dropped at every port.
  assign write_all_ready  = &write_ready;
  assign read_all_valid   = &read_valid;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire               capture_valid;
      wire [ENTRY_W-1:0] capture_entry;
      wire               write_valid;
      wire               write_overflow;
      reg                drop_reg;
      wire [ENTRY_W-1:0] read_entry;
      reg                line_valid_reg;
      reg  [ENTRY_W-1:0] line_entry_reg;

      eld_up_capture u_capture (
          .line_clk             (line_clk),
          .line_rst             (line_rst),
          .line_running         (line_running),
          .frame_start          (frame_start),
          .boundary             (line_boundary[port]),
          .phy_data             (phy_data[`ELD_PHY_DATA_W*port+:`ELD_PHY_DATA_W]),
          .phy_rate             (phy_rate[port]),
          .phy_valid            (phy_valid[port]),
          .phy_burst_start      (phy_burst_start[port]),
          .phy_delim_found      (phy_delim_found[port]),
          .phy_signal_detect    (phy_signal_detect[port]),
          .phy_fec_valid        (phy_fec_valid[port]),
          .phy_fec_corrected    (phy_fec_corrected[`ELD_FEC_CORR_W*port+:`ELD_FEC_CORR_W]),
          .phy_fec_uncorrectable(phy_fec_uncorrectable[port]),
          .entry_valid          (capture_valid),
          .entry                (capture_entry)
      );

      assign write_valid = capture_valid && write_all_ready;

      // Flag a sample dropped because a FIFO was full
      always @(posedge line_clk) begin
        if (write_down) begin
          drop_reg <= 1'b0;
        end else begin
          drop_reg <= capture_valid && !write_all_ready;
        end
      end

      // The FIFO never sees a write while any FIFO is full, so its own flag stays low
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_write_overflow = write_overflow;
      /* verilator lint_on UNUSEDSIGNAL */

      eld_async_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(FIFO_DEPTH)
      ) u_fifo (
          .wr_clk     (line_clk),
          .wr_rst     (write_down),
          .wr_flush   (1'b0),
          .wr_valid   (write_valid),
          .wr_ready   (write_ready[port]),
          .wr_data    (capture_entry),
          .wr_overflow(write_overflow),
          .rd_clk     (clk),
          .rd_rst     (read_rst),
          .rd_flush   (1'b0),
          .rd_valid   (read_valid[port]),
          .rd_ready   (read_all_valid),
          .rd_data    (read_entry)
      );

      eld_sync_pulse u_overflow_sync (
          .src_clk  (line_clk),
          .src_rst  (overflow_src_rst),
          .src_pulse(drop_reg),
          .dst_clk  (clk),
          .dst_rst  (read_rst),
          .dst_pulse(overflow_pulse[port])
      );

      // Present each entry for one cycle. Entries left from before a line
      // reset are emptied while line_up is low, at every port in the same
      // cycle. After the release line_up rises at least two core cycles
      // before word 0 can come out of the slowest FIFO, so nothing new is lost.
      always @(posedge clk) begin
        if (rst) begin
          line_valid_reg <= 1'b0;
        end else begin
          line_valid_reg <= read_all_valid && line_up;
        end
      end

      always @(posedge clk) begin
        if (read_all_valid) begin
          line_entry_reg <= read_entry;
        end
      end

      assign line_valid[port]                  = line_valid_reg;
      assign line_entry[ENTRY_W*port+:ENTRY_W] = line_entry_reg;
    end
  endgenerate

  // Keep up to two overflow events pending per port. A record shows nothing
  // more after its second error, which sets OF, so further drops can merge.
  assign pick = round_robin(overflow_pending_reg, last_port_reg);
  assign ev_load = (overflow_pending_reg != {NUM_PORTS{1'b0}}) && (!ev_valid_reg || ev_ready);
  assign pending_kept = ev_load ? (overflow_pending_reg & ~(pick & ~overflow_second_reg))
                                : overflow_pending_reg;
  assign second_kept = ev_load ? (overflow_second_reg & ~pick) : overflow_second_reg;

  always @(*) begin
    overflow_pending_next = pending_kept | overflow_pulse;
    overflow_second_next  = second_kept | (pending_kept & overflow_pulse);
  end

  integer i;
  always @(*) begin
    pick_index = {PORT_INDEX_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (pick[i]) begin
        pick_index = i[PORT_INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      overflow_pending_reg <= {NUM_PORTS{1'b0}};
      overflow_second_reg  <= {NUM_PORTS{1'b0}};
      last_port_reg        <= {NUM_PORTS{1'b0}};
      ev_valid_reg         <= 1'b0;
      ev_port_reg          <= {PORT_INDEX_W{1'b0}};
    end else begin
      overflow_pending_reg <= overflow_pending_next;
      overflow_second_reg  <= overflow_second_next;
      if (ev_load) begin
        last_port_reg <= pick;
        ev_valid_reg  <= 1'b1;
        ev_port_reg   <= pick_index;
      end else if (ev_ready) begin
        ev_valid_reg <= 1'b0;
      end
    end
  end

  assign ev_valid   = ev_valid_reg;
  assign ev_record  = {1'b0, ev_port_reg};
  assign ev_sev     = `ELD_SEV_UE;
  assign ev_ierr    = `ELD_IERR_IN_OVERFLOW;
  assign ev_addr    = 64'd0;
  assign ev_covered = 1'b0;

endmodule
