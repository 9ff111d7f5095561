// Report ingest

`include "eld_defs.vh"

module eld_ingest #(
    parameter NUM_PORTS = 8
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire [              NUM_PORTS-1:0] s_rpt_valid,
    output wire [              NUM_PORTS-1:0] s_rpt_ready,
    input  wire [           32*NUM_PORTS-1:0] s_rpt_word0,
    input  wire [           32*NUM_PORTS-1:0] s_rpt_word1,
    input  wire [ `ELD_FRAME_W*NUM_PORTS-1:0] s_rpt_frame,
    input  wire [`ELD_GALLOC_W*NUM_PORTS-1:0] s_rpt_galloc,
    input  wire [              NUM_PORTS-1:0] s_rpt_missing,
    input  wire [              NUM_PORTS-1:0] s_rpt_fec,
    input  wire [              NUM_PORTS-1:0] s_rpt_rate,
    input  wire [              NUM_PORTS-1:0] s_bnd_valid,
    output wire [              NUM_PORTS-1:0] s_bnd_ready,
    input  wire [ `ELD_FRAME_W*NUM_PORTS-1:0] s_bnd_frame,
    input  wire [   `ELD_OCC_W*NUM_PORTS-1:0] occ_max,
    input  wire [   `ELD_OCC_W*NUM_PORTS-1:0] occ_max25,
    input  wire                               line_up,
    input  wire                               frame_tick,
    // Unused: frame bits above the line reset marks, which the checker reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `ELD_FRAME_W-1:0] frame_number,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               m_wr_valid,
    input  wire                               m_wr_ready,
    output wire [            `ELD_PORT_W-1:0] m_wr_port,
    output wire [           `ELD_ALLOC_W-1:0] m_wr_index,
    output wire                               m_wr_slot,
    output wire [       `ELD_SLOT_DATA_W-1:0] m_wr_data,
    output wire                               m_ev_valid,
    input  wire                               m_ev_ready,
    output wire [                        3:0] m_ev_record,
    output wire [                        1:0] m_ev_sev,
    output wire [                        7:0] m_ev_ierr,
    output wire [                       63:0] m_ev_addr,
    output wire                               m_ev_covered,
    output wire [           32*NUM_PORTS-1:0] reports_written,
    output wire [           32*NUM_PORTS-1:0] reports_discarded,
    output wire [ `ELD_FRAME_W*NUM_PORTS-1:0] barrier_frame
);

  localparam PORT_W = `ELD_PORT_W;
  localparam [`ELD_REPORT_OCC_W-1:0] OCC_ZERO = {`ELD_REPORT_OCC_W{1'b0}};

  // Frames remembered by the low bits of their number
  localparam RESTART_W = 4;
  localparam RESTART_DEPTH = 16;
  localparam RESTART_DELAY = 3;

  // Arbiter
  reg  [           PORT_W-1:0] last_grant_reg;
  reg  [           PORT_W-1:0] pick;
  reg                          pick_valid;
  wire [        NUM_PORTS-1:0] request;
  wire                         take;
  wire                         pick_boundary;

  // Request stage
  reg                          a_valid_reg;
  reg  [           PORT_W-1:0] a_port_reg;
  reg                          a_boundary_reg;
  reg  [                 31:0] a_word0_reg;
  reg  [                 31:0] a_word1_reg;
  reg  [     `ELD_FRAME_W-1:0] a_frame_reg;
  reg  [    `ELD_GALLOC_W-1:0] a_galloc_reg;
  reg                          a_missing_reg;
  reg                          a_fec_reg;
  reg                          a_rate_reg;
  wire                         a_move;

  // Check stage
  reg                          b_valid_reg;
  reg  [           PORT_W-1:0] b_port_reg;
  reg                          b_boundary_reg;
  reg  [     `ELD_FRAME_W-1:0] b_frame_reg;
  reg  [    `ELD_GALLOC_W-1:0] b_galloc_reg;
  reg                          b_good_reg;
  reg                          b_event_reg;
  reg  [                  7:0] b_ierr_reg;
  reg  [       `ELD_OCC_W-1:0] b_occ_reg;
  reg                          b_write_done_reg;
  reg                          b_event_done_reg;
  wire                         b_write_ok;
  wire                         b_event_ok;
  wire                         b_done;

  // Checks
  wire [                 15:0] crc;
  wire                         crc_bad;
  wire                         alloc_bad;
  wire [`ELD_REPORT_OCC_W-1:0] occupancy;
  wire [       `ELD_OCC_W-1:0] limit;
  wire                         clamp;
  reg                          a_good;
  reg                          a_event;
  reg  [                  7:0] a_ierr;

  // Frames that a line reset started
  reg  [    RESTART_DELAY-1:0] down_delay_reg;
  reg                          down_seen_reg;
  reg  [    RESTART_DEPTH-1:0] restarted_reg;
  wire                         down_before_start;
  wire                         a_restarted;

  // Per-port counters and barriers
  reg  [     32*NUM_PORTS-1:0] written_reg;
  reg  [     32*NUM_PORTS-1:0] discarded_reg;
  reg  [        NUM_PORTS-1:0] written_step_reg;
  reg  [        NUM_PORTS-1:0] discarded_step_reg;
  wire [        NUM_PORTS-1:0] count_port;
  localparam [NUM_PORTS-1:0] PORT_ONE = 1;
  reg [`ELD_FRAME_W*NUM_PORTS-1:0] barrier_reg;

  function [15:0] crc16_48;
    input [47:0] bits;
    integer k;
    reg [15:0] value;
    begin
      value = `ELD_CRC16_INIT;
      for (k = 47; k >= 0; k = k - 1) begin
        if (value[15] ^ bits[k]) begin
          value = {value[14:0], 1'b0} ^ `ELD_CRC16_POLY;
        end else begin
          value = {value[14:0], 1'b0};
        end
      end
      crc16_48 = value;
    end
  endfunction

  // Select one port's flag without indexing past a narrow vector
  function port_bit;
    input [NUM_PORTS-1:0] flags;
    input [PORT_W-1:0] port;
    integer k;
    begin
      port_bit = 1'b0;
      for (k = 0; k < NUM_PORTS; k = k + 1) begin
        if ({29'd0, port} == k) begin
          port_bit = flags[k];
        end
      end
    end
  endfunction

  // Pick the next port after the last grant
  assign request = s_rpt_valid | s_bnd_valid;

  integer i;
  integer candidate;
  always @(*) begin
    pick = last_grant_reg;
    pick_valid = 1'b0;
    for (i = NUM_PORTS; i >= 1; i = i - 1) begin
      candidate = {29'd0, last_grant_reg} + i;
      if (candidate >= NUM_PORTS) begin
        candidate = candidate - NUM_PORTS;
      end
      if (request[candidate]) begin
        pick = candidate[PORT_W-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  assign a_move = !b_valid_reg || b_done;
  assign take = pick_valid && (!a_valid_reg || a_move);
  assign pick_boundary = port_bit(s_bnd_valid, pick);

  genvar g;
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_ready
      assign s_rpt_ready[g] = take && (pick == g) && !s_bnd_valid[g];
      assign s_bnd_ready[g] = take && (pick == g) && s_bnd_valid[g];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      last_grant_reg <= {PORT_W{1'b0}};
      a_valid_reg <= 1'b0;
    end else begin
      if (take) begin
        last_grant_reg <= pick;
        a_valid_reg <= 1'b1;
      end else if (a_move) begin
        a_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      a_port_reg <= pick;
      a_boundary_reg <= pick_boundary;
      a_word0_reg <= s_rpt_word0[32*pick+:32];
      a_word1_reg <= s_rpt_word1[32*pick+:32];
      a_frame_reg <= pick_boundary ? s_bnd_frame[`ELD_FRAME_W*pick+:`ELD_FRAME_W]
          : s_rpt_frame[`ELD_FRAME_W*pick+:`ELD_FRAME_W];
      a_galloc_reg <= s_rpt_galloc[`ELD_GALLOC_W*pick+:`ELD_GALLOC_W];
      a_missing_reg <= port_bit(s_rpt_missing, pick);
      a_fec_reg <= port_bit(s_rpt_fec, pick);
      a_rate_reg <= port_bit(s_rpt_rate, pick);
    end
  end

  // Mark every frame whose start follows a line reset. The tick comes two
  // cycles after its frame-start entry, and an entry in the cycle that line_up
  // falls still belongs to the frame before the reset, so line_up is taken
  // three cycles late.
  assign down_before_start = down_seen_reg || down_delay_reg[RESTART_DELAY-1];

  always @(posedge clk) begin
    if (rst) begin
      down_delay_reg <= {RESTART_DELAY{1'b0}};
      down_seen_reg  <= 1'b0;
      restarted_reg  <= {RESTART_DEPTH{1'b0}};
    end else begin
      down_delay_reg <= {down_delay_reg[RESTART_DELAY-2:0], !line_up};
      down_seen_reg  <= !frame_tick && down_before_start;
      if (frame_tick) begin
        restarted_reg[frame_number[RESTART_W-1:0]] <= down_before_start;
      end
    end
  end

  // Reports reach ingest within a few frames of their own, so the low bits name the frame
  assign a_restarted = restarted_reg[a_frame_reg[RESTART_W-1:0]];

  // Check the report in order: words present, codewords, CRC, allocation
  assign crc = crc16_48({a_word0_reg, a_word1_reg[31:16]});
  assign crc_bad = (crc != a_word1_reg[`ELD_RPT_CRC_MSB:`ELD_RPT_CRC_LSB]);
  assign alloc_bad = (a_word0_reg[`ELD_RPT_ALLOC_MSB:`ELD_RPT_ALLOC_LSB] != a_galloc_reg);
  assign occupancy = {
    a_word0_reg[`ELD_RPT_OCC_HI_MSB:`ELD_RPT_OCC_HI_LSB],
    a_word1_reg[`ELD_RPT_OCC_LO_MSB:`ELD_RPT_OCC_LO_LSB]
  };
  // Clamp against the limit of the rate the report arrived at
  assign limit = (a_rate_reg == `ELD_RATE_25G) ? occ_max25[`ELD_OCC_W*a_port_reg+:`ELD_OCC_W]
      : occ_max[`ELD_OCC_W*a_port_reg+:`ELD_OCC_W];
  assign clamp = (occupancy > {OCC_ZERO[`ELD_REPORT_OCC_W-1:`ELD_OCC_W], limit});

  always @(*) begin
    a_good  = 1'b0;
    a_event = 1'b1;
    a_ierr  = `ELD_IERR_RPT_CLAMP;
    if (a_missing_reg) begin
      a_ierr = `ELD_IERR_RPT_TRUNC;
    end else if (a_fec_reg) begin
      a_ierr = `ELD_IERR_RPT_FEC;
    end else if (crc_bad) begin
      a_ierr = `ELD_IERR_RPT_CRC;
    end else if (alloc_bad) begin
      a_ierr = `ELD_IERR_RPT_ALLOC;
    end else begin
      // Discard a good report of a frame that a line reset started, unrecorded
      a_good  = !a_restarted;
      a_event = clamp && !a_restarted;
    end
    if (a_boundary_reg) begin
      a_good  = 1'b0;
      a_event = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else if (a_move) begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_move && a_valid_reg) begin
      b_port_reg <= a_port_reg;
      b_boundary_reg <= a_boundary_reg;
      b_frame_reg <= a_frame_reg;
      b_galloc_reg <= a_galloc_reg;
      b_good_reg <= a_good;
      b_event_reg <= a_event;
      b_ierr_reg <= a_ierr;
      b_occ_reg <= clamp ? limit : occupancy[`ELD_OCC_W-1:0];
    end
  end

  // Write the slot and record the event, each once
  assign b_write_ok = !b_good_reg || b_write_done_reg || m_wr_ready;
  assign b_event_ok = !b_event_reg || b_event_done_reg || m_ev_ready;
  assign b_done = b_valid_reg && b_write_ok && b_event_ok;

  always @(posedge clk) begin
    if (rst || b_done || !b_valid_reg) begin
      b_write_done_reg <= 1'b0;
      b_event_done_reg <= 1'b0;
    end else begin
      b_write_done_reg <= b_write_done_reg || (m_wr_valid && m_wr_ready);
      b_event_done_reg <= b_event_done_reg || (m_ev_valid && m_ev_ready);
    end
  end

  assign m_wr_valid = b_valid_reg && b_good_reg && !b_write_done_reg;
  assign m_wr_port = b_galloc_reg[`ELD_GALLOC_W-1:`ELD_ALLOC_W];
  assign m_wr_index = b_galloc_reg[`ELD_ALLOC_W-1:0];
  assign m_wr_slot = b_frame_reg[0];
  assign m_wr_data = {1'b1, b_frame_reg[`ELD_STAMP_W-1:0], 1'b0, b_occ_reg};

  assign m_ev_valid = b_valid_reg && b_event_reg && !b_event_done_reg;
  assign m_ev_record = {1'b0, b_port_reg};
  assign m_ev_sev = `ELD_SEV_CE;
  assign m_ev_ierr = b_ierr_reg;
  assign m_ev_addr = {{(64 - `ELD_GALLOC_W) {1'b0}}, b_galloc_reg};
  assign m_ev_covered = 1'b0;

  // Move the barrier once earlier reports are written
  always @(posedge clk) begin
    if (rst) begin
      barrier_reg <= {(`ELD_FRAME_W * NUM_PORTS) {1'b1}};
    end else if (b_done && b_boundary_reg) begin
      barrier_reg[`ELD_FRAME_W*b_port_reg+:`ELD_FRAME_W] <= b_frame_reg;
    end
  end

  // Count reports a cycle later with one incrementer per port, to keep the port
  // decode out of the counters' carry
  assign count_port = PORT_ONE << b_port_reg;

  always @(posedge clk) begin
    if (rst) begin
      written_step_reg   <= {NUM_PORTS{1'b0}};
      discarded_step_reg <= {NUM_PORTS{1'b0}};
    end else begin
      written_step_reg   <= (b_done && !b_boundary_reg && b_good_reg) ? count_port : {NUM_PORTS{1'b0}};
      discarded_step_reg <= (b_done && !b_boundary_reg && !b_good_reg) ? count_port : {NUM_PORTS{1'b0}};
    end
  end

  genvar count_index;
  generate
    for (count_index = 0; count_index < NUM_PORTS; count_index = count_index + 1) begin : g_count
      always @(posedge clk) begin
        if (rst) begin
          written_reg[32*count_index+:32]   <= 32'd0;
          discarded_reg[32*count_index+:32] <= 32'd0;
        end else begin
          if (written_step_reg[count_index]) begin
            written_reg[32*count_index+:32] <= written_reg[32*count_index+:32] + 32'd1;
          end
          if (discarded_step_reg[count_index]) begin
            discarded_reg[32*count_index+:32] <= discarded_reg[32*count_index+:32] + 32'd1;
          end
        end
      end
    end
  endgenerate

  assign reports_written = written_reg;
  assign reports_discarded = discarded_reg;
  assign barrier_frame = barrier_reg;

endmodule
