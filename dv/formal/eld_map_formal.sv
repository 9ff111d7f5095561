// Map builder proof

`include "eld_defs.vh"

module eld_map_formal #(
    parameter NUM_PORTS = 2
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    map_frame_valid,
    input logic [ `ELD_PORT_W-1:0] map_frame_port,
    input logic [`ELD_FRAME_W-1:0] map_frame_number,
    input logic [             1:0] map_frame_lead,
    input logic [             1:0] map_frame_win_kind,
    input logic [  `ELD_ONU_W-1:0] map_frame_win_onu,
    input logic [  `ELD_POS_W-1:0] map_frame_win_len,
    input logic                    map_frame_win_continued,
    input logic                    map_frame_win_rate,
    input logic [  `ELD_POS_W-1:0] map_frame_usable_end,
    input logic [  `ELD_POS_W-1:0] map_frame_quiet_start,
    input logic [  `ELD_POS_W-1:0] map_frame_quiet_len,
    input logic [             7:0] map_frame_guard,
    input logic                    map_grant_valid,
    input logic [`ELD_ALLOC_W-1:0] map_grant_alloc,
    input logic [  `ELD_ONU_W-1:0] map_grant_onu,
    input logic [ `ELD_RATE_W-1:0] map_grant_len,
    input logic [             5:0] map_grant_pre,
    input logic [             1:0] map_grant_delim,
    input logic                    map_grant_rate,
    input logic [  `ELD_EQD_W-1:0] map_grant_eqd,
    input logic                    map_grant_last,
    input logic [NUM_PORTS*11-1:0] map_fifo_count,
    input logic [NUM_PORTS*13-1:0] tl_fifo_count,
    input logic                    ev_ready
);

  logic                    map_frame_ready;
  logic                    map_frame_withhold;
  logic                    map_grant_ready;
  logic                    desc_valid;
  logic [ `ELD_PORT_W-1:0] desc_port;
  logic [            63:0] desc_data;
  logic                    desc_to_map;
  logic                    desc_to_timeline;
  logic [NUM_PORTS*64-1:0] map_desc;
  logic [NUM_PORTS*`ELD_TL_W-1:0] tl_desc;
  logic                    frame_done;
  logic [ `ELD_PORT_W-1:0] frame_done_port;
  logic                    frame_done_withheld;
  logic                    ev_valid;
  logic [             3:0] ev_record;
  logic [             1:0] ev_sev;
  logic [             7:0] ev_ierr;
  logic [            63:0] ev_addr;
  logic                    ev_covered;

  eld_map_builder #(
      .NUM_PORTS(NUM_PORTS)
  ) u_builder (
      .clk                  (clk),
      .rst                  (rst),
      .map_frame_valid      (map_frame_valid),
      .map_frame_ready      (map_frame_ready),
      .map_frame_port       (map_frame_port),
      .map_frame_number     (map_frame_number),
      .map_frame_lead       (map_frame_lead),
      .map_frame_win_kind   (map_frame_win_kind),
      .map_frame_win_onu    (map_frame_win_onu),
      .map_frame_win_len    (map_frame_win_len),
      .map_frame_win_continued(map_frame_win_continued),
      .map_frame_win_rate   (map_frame_win_rate),
      .map_frame_usable_end (map_frame_usable_end),
      .map_frame_quiet_start(map_frame_quiet_start),
      .map_frame_quiet_len  (map_frame_quiet_len),
      .map_frame_guard      (map_frame_guard),
      .map_frame_withhold   (map_frame_withhold),
      .map_grant_valid      (map_grant_valid),
      .map_grant_ready      (map_grant_ready),
      .map_grant_alloc      (map_grant_alloc),
      .map_grant_onu        (map_grant_onu),
      .map_grant_len        (map_grant_len),
      .map_grant_pre        (map_grant_pre),
      .map_grant_delim      (map_grant_delim),
      .map_grant_rate       (map_grant_rate),
      .map_grant_eqd        (map_grant_eqd),
      .map_grant_last       (map_grant_last),
      .map_fifo_count       (map_fifo_count),
      .tl_fifo_count        (tl_fifo_count),
      .desc_valid           (desc_valid),
      .desc_port            (desc_port),
      .desc_data            (desc_data),
      .desc_to_map          (desc_to_map),
      .desc_to_timeline     (desc_to_timeline),
      .map_desc             (map_desc),
      .tl_desc              (tl_desc),
      .frame_done           (frame_done),
      .frame_done_port      (frame_done_port),
      .frame_done_withheld  (frame_done_withheld),
      .ev_valid             (ev_valid),
      .ev_ready             (ev_ready),
      .ev_record            (ev_record),
      .ev_sev               (ev_sev),
      .ev_ierr              (ev_ierr),
      .ev_addr              (ev_addr),
      .ev_covered           (ev_covered)
  );

  // Start in reset
  logic initial_reg = 1'b1;

  always_ff @(posedge clk) begin
    initial_reg <= 1'b0;
  end

  always_comb begin
    if (initial_reg) assume (rst);
  end

  // Hold a frame and a grant until taken
  logic frame_wait_reg;
  logic [63:0] frame_payload_reg;
  logic grant_wait_reg;
  logic [63:0] grant_payload_reg;

  wire [63:0] frame_payload = {
    map_frame_port,
    map_frame_win_kind,
    map_frame_win_len,
    map_frame_win_continued,
    map_frame_win_rate,
    map_frame_usable_end,
    map_frame_quiet_start,
    map_frame_guard
  };
  wire [63:0] grant_payload = {
    map_grant_onu,
    map_grant_len,
    map_grant_pre,
    map_grant_delim,
    map_grant_rate,
    map_grant_last,
    map_grant_alloc
  };

  always_ff @(posedge clk) begin
    frame_wait_reg    <= !rst && map_frame_valid && !map_frame_ready;
    frame_payload_reg <= frame_payload;
    grant_wait_reg    <= !rst && map_grant_valid && !map_grant_ready;
    grant_payload_reg <= grant_payload;
  end

  always_comb begin
    if (!rst && frame_wait_reg) assume (map_frame_valid && (frame_payload == frame_payload_reg));
    if (!rst && grant_wait_reg) assume (map_grant_valid && (grant_payload == grant_payload_reg));
  end

  // Frame parameters that the DBA guarantees
  always_comb begin
    assume (map_frame_port < NUM_PORTS);
    assume (map_frame_quiet_start <= `ELD_FRAME_WORDS);
    assume (map_frame_usable_end <= map_frame_quiet_start);
  end

endmodule
