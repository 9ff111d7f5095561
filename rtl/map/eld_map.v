// Map unit with per-port map and timeline FIFOs

`include "eld_defs.vh"

module eld_map #(
    parameter NUM_PORTS = 8
) (
    input wire clk,
    input wire rst,

    // Frame start from the DBA
    input  wire                    map_frame_valid,
    output wire                    map_frame_ready,
    input  wire [ `ELD_PORT_W-1:0] map_frame_port,
    input  wire [`ELD_FRAME_W-1:0] map_frame_number,
    input  wire [             1:0] map_frame_lead,
    input  wire [             1:0] map_frame_win_kind,
    input  wire [  `ELD_ONU_W-1:0] map_frame_win_onu,
    input  wire [  `ELD_POS_W-1:0] map_frame_win_len,
    input  wire                    map_frame_win_continued,
    input  wire                    map_frame_win_rate,
    input  wire [  `ELD_POS_W-1:0] map_frame_usable_end,
    input  wire [  `ELD_POS_W-1:0] map_frame_quiet_start,
    input  wire [  `ELD_POS_W-1:0] map_frame_quiet_len,
    input  wire [             7:0] map_frame_guard,
    output wire                    map_frame_withhold,

    // Grants from DBA pass 2
    input  wire                    map_grant_valid,
    output wire                    map_grant_ready,
    input  wire [`ELD_ALLOC_W-1:0] map_grant_alloc,
    input  wire [  `ELD_ONU_W-1:0] map_grant_onu,
    input  wire [ `ELD_RATE_W-1:0] map_grant_len,
    input  wire [             5:0] map_grant_pre,
    input  wire [             1:0] map_grant_delim,
    input  wire                    map_grant_rate,
    input  wire [  `ELD_EQD_W-1:0] map_grant_eqd,
    input  wire                    map_grant_last,

    // Map streams
    output wire [   NUM_PORTS-1:0] m_axis_map_tvalid,
    input  wire [   NUM_PORTS-1:0] m_axis_map_tready,
    output wire [NUM_PORTS*64-1:0] m_axis_map_tdata,
    output wire [   NUM_PORTS-1:0] m_axis_map_tlast,

    // Timelines to the supervisor lanes
    output wire [          NUM_PORTS-1:0] tl_valid,
    input  wire [          NUM_PORTS-1:0] tl_ready,
    output wire [NUM_PORTS*`ELD_TL_W-1:0] tl_data,
    input  wire [          NUM_PORTS-1:0] tl_skip,

    // Per-port frame counters
    output wire [NUM_PORTS*32-1:0] maps_sent,
    output wire [NUM_PORTS*32-1:0] maps_withheld,

    // Error events
    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [ 3:0] ev_record,
    output wire [ 1:0] ev_sev,
    output wire [ 7:0] ev_ierr,
    output wire [63:0] ev_addr,
    output wire        ev_covered
);

  localparam MAP_COUNT_W = 11;
  localparam TL_COUNT_W = 13;

  wire                             desc_valid;
  wire [          `ELD_PORT_W-1:0] desc_port;
  wire                             desc_to_map;
  wire                             desc_to_timeline;
  wire                             frame_done;
  wire [          `ELD_PORT_W-1:0] frame_done_port;
  wire                             frame_done_withheld;
  wire [NUM_PORTS*MAP_COUNT_W-1:0] map_count;
  wire [ NUM_PORTS*TL_COUNT_W-1:0] tl_count;
  wire [        8*MAP_COUNT_W-1:0] map_count_all;
  wire [         8*TL_COUNT_W-1:0] tl_count_all;

  // Only the bound checker reads the shared descriptor register, and small builds leave the
  // copies of the missing ports unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                     63:0] desc_data;
  wire [                 8*64-1:0] map_desc_all;
  wire [          8*`ELD_TL_W-1:0] tl_desc_all;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad counts to eight ports
  generate
    if (NUM_PORTS < 8) begin : g_pad
      assign map_count_all = {{(8 - NUM_PORTS) * MAP_COUNT_W{1'b1}}, map_count};
      assign tl_count_all  = {{(8 - NUM_PORTS) * TL_COUNT_W{1'b1}}, tl_count};
    end else begin : g_full
      assign map_count_all = map_count;
      assign tl_count_all  = tl_count;
    end
  endgenerate

  eld_map_builder #(
      .NUM_PORTS(8)
  ) u_builder (
      .clk                    (clk),
      .rst                    (rst),
      .map_frame_valid        (map_frame_valid),
      .map_frame_ready        (map_frame_ready),
      .map_frame_port         (map_frame_port),
      .map_frame_number       (map_frame_number),
      .map_frame_lead         (map_frame_lead),
      .map_frame_win_kind     (map_frame_win_kind),
      .map_frame_win_onu      (map_frame_win_onu),
      .map_frame_win_len      (map_frame_win_len),
      .map_frame_win_continued(map_frame_win_continued),
      .map_frame_win_rate     (map_frame_win_rate),
      .map_frame_usable_end   (map_frame_usable_end),
      .map_frame_quiet_start  (map_frame_quiet_start),
      .map_frame_quiet_len    (map_frame_quiet_len),
      .map_frame_guard        (map_frame_guard),
      .map_frame_withhold     (map_frame_withhold),
      .map_grant_valid        (map_grant_valid),
      .map_grant_ready        (map_grant_ready),
      .map_grant_alloc        (map_grant_alloc),
      .map_grant_onu          (map_grant_onu),
      .map_grant_len          (map_grant_len),
      .map_grant_pre          (map_grant_pre),
      .map_grant_delim        (map_grant_delim),
      .map_grant_rate         (map_grant_rate),
      .map_grant_eqd          (map_grant_eqd),
      .map_grant_last         (map_grant_last),
      .map_fifo_count         (map_count_all),
      .tl_fifo_count          (tl_count_all),
      .desc_valid             (desc_valid),
      .desc_port              (desc_port),
      .desc_data              (desc_data),
      .desc_to_map            (desc_to_map),
      .desc_to_timeline       (desc_to_timeline),
      .map_desc               (map_desc_all),
      .tl_desc                (tl_desc_all),
      .frame_done             (frame_done),
      .frame_done_port        (frame_done_port),
      .frame_done_withheld    (frame_done_withheld),
      .ev_valid               (ev_valid),
      .ev_ready               (ev_ready),
      .ev_record              (ev_record),
      .ev_sev                 (ev_sev),
      .ev_ierr                (ev_ierr),
      .ev_addr                (ev_addr),
      .ev_covered             (ev_covered)
  );

  // Room for a whole frame is checked before the frame starts, so a write never meets a
  // full FIFO; the bound checker asserts this.
  wire [NUM_PORTS-1:0] map_write;
  wire [NUM_PORTS-1:0] tl_write;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PORTS-1:0] map_in_ready;
  wire [NUM_PORTS-1:0] tl_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      assign map_write[port] = desc_valid && desc_to_map && (desc_port == port);
      assign tl_write[port]  = desc_valid && desc_to_timeline && (desc_port == port);
      wire [63:0] map_out;
      reg  [31:0] sent_reg;
      reg  [31:0] withheld_reg;

      // Map FIFO, one full frame deep
      eld_fifo #(
          .WIDTH  (64),
          .DEPTH  (`ELD_MAP_FIFO_DEPTH),
          .COUNT_W(MAP_COUNT_W)
      ) u_map_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(map_write[port]),
          .s_ready(map_in_ready[port]),
          .s_data (map_desc_all[port*64+:64]),
          .m_valid(m_axis_map_tvalid[port]),
          .m_ready(m_axis_map_tready[port]),
          .m_data (map_out),
          .count  (map_count[port*MAP_COUNT_W+:MAP_COUNT_W])
      );

      assign m_axis_map_tdata[port*64+:64] = map_out;
      assign m_axis_map_tlast[port] = (map_out[`ELD_DESC_TYPE_MSB:`ELD_DESC_TYPE_LSB] == `ELD_DESC_TRAILER);

      // Timeline FIFO, four frames of the worst case for the largest lead. Each
      // frame header is marked, so the lane can skip a cut frame in bulk.
      wire [`ELD_TL_W-1:0] tl_in;
      wire                 tl_in_header;

      assign tl_in = tl_desc_all[port*`ELD_TL_W+:`ELD_TL_W];
      assign tl_in_header = !tl_in[`ELD_TL_BURST] &&
          (tl_in[`ELD_TL_KIND_MSB:`ELD_TL_KIND_LSB] == `ELD_TL_HEADER);

      eld_fifo_skip #(
          .WIDTH     (`ELD_TL_W),
          .DEPTH     (`ELD_TIMELINE_DEPTH),
          .MARK_DEPTH(`ELD_TIMELINE_FRAMES),
          .COUNT_W   (TL_COUNT_W)
      ) u_tl_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(tl_write[port]),
          .s_ready(tl_in_ready[port]),
          .s_data (tl_in),
          .s_mark (tl_in_header),
          .m_valid(tl_valid[port]),
          .m_ready(tl_ready[port]),
          .m_data (tl_data[port*`ELD_TL_W+:`ELD_TL_W]),
          // The lane decodes headers itself
          /* verilator lint_off PINCONNECTEMPTY */
          .m_mark (),
          /* verilator lint_on PINCONNECTEMPTY */
          .skip   (tl_skip[port]),
          .count  (tl_count[port*TL_COUNT_W+:TL_COUNT_W])
      );

      // Count sent and withheld maps
      always @(posedge clk) begin
        if (rst) begin
          sent_reg     <= 32'd0;
          withheld_reg <= 32'd0;
        end else if (frame_done && (frame_done_port == port)) begin
          if (frame_done_withheld) begin
            withheld_reg <= withheld_reg + 32'd1;
          end else begin
            sent_reg <= sent_reg + 32'd1;
          end
        end
      end

      assign maps_sent[port*32+:32] = sent_reg;
      assign maps_withheld[port*32+:32] = withheld_reg;
    end
  endgenerate

endmodule
