// Ranging and discovery

`include "eld_defs.vh"

module eld_rng #(
    parameter NUM_PORTS     = 8,
    parameter ONUS_PER_PORT = 256
) (
    input wire                  clk,
    input wire                  rst,
    input wire [`ELD_EQD_W-1:0] eqd_target,

    // Discovery responses and ranged ONUs from the supervisor lanes
    input wire [             NUM_PORTS-1:0] s_disc_valid,
    input wire [          64*NUM_PORTS-1:0] s_disc_sn,
    input wire [  `ELD_POS_W*NUM_PORTS-1:0] s_disc_xr,
    input wire [`ELD_FRAME_W*NUM_PORTS-1:0] s_disc_frame,
    input wire [             NUM_PORTS-1:0] s_range_valid,
    input wire [  `ELD_ONU_W*NUM_PORTS-1:0] s_range_onu,
    input wire [  `ELD_POS_W*NUM_PORTS-1:0] s_range_xr,

    // Drift samples from the supervisor lanes
    input  wire [            NUM_PORTS-1:0] s_drift_valid,
    output wire [            NUM_PORTS-1:0] s_drift_ready,
    input  wire [`ELD_GONU_W*NUM_PORTS-1:0] s_drift_onu,
    input  wire [          9*NUM_PORTS-1:0] s_drift_offset,
    input  wire [ `ELD_EQD_W*NUM_PORTS-1:0] s_drift_eqd,

    // Equalization-delay writes to the ONU table
    output wire                   m_rmw_valid,
    input  wire                   m_rmw_ready,
    output wire [`ELD_PORT_W-1:0] m_rmw_port,
    output wire [ `ELD_ONU_W-1:0] m_rmw_onu,
    output wire [ `ELD_EQD_W-1:0] m_rmw_eqd,

    // Discovery FIFO head for the register block
    output wire                    disc_valid,
    output wire [            63:0] disc_sn,
    output wire [ `ELD_PORT_W-1:0] disc_port,
    output wire [  `ELD_POS_W-1:0] disc_position,
    output wire [`ELD_FRAME_W-1:0] disc_frame,
    input  wire                    disc_pop,
    output wire [            15:0] disc_dropped,

    // Drift samples taken per port
    output wire [32*NUM_PORTS-1:0] drift_written
);

  // Lanes to the discovery FIFO and the ranging writer
  wire [             NUM_PORTS-1:0] lane_disc_valid;
  wire [             NUM_PORTS-1:0] lane_disc_taken;
  wire [          64*NUM_PORTS-1:0] lane_disc_sn;
  wire [  `ELD_POS_W*NUM_PORTS-1:0] lane_disc_delim;
  wire [`ELD_FRAME_W*NUM_PORTS-1:0] lane_disc_frame;
  wire [             NUM_PORTS-1:0] lane_disc_overrun;
  wire [             NUM_PORTS-1:0] lane_range_valid;
  wire [             NUM_PORTS-1:0] lane_range_taken;
  wire [  `ELD_ONU_W*NUM_PORTS-1:0] lane_range_onu;
  wire [  `ELD_EQD_W*NUM_PORTS-1:0] lane_range_eqd;

  // Drift queue head
  wire                              drift_head_valid;
  wire                              drift_head_ready;
  wire [           `ELD_PORT_W-1:0] drift_head_port;
  wire [            `ELD_ONU_W-1:0] drift_head_onu;
  wire [            `ELD_EQD_W-1:0] drift_head_eqd;

  // Write register to the ONU table
  reg                               write_valid_reg;
  reg  [           `ELD_PORT_W-1:0] write_port_reg;
  reg  [            `ELD_ONU_W-1:0] write_onu_reg;
  reg  [            `ELD_EQD_W-1:0] write_eqd_reg;
  wire                              write_load;
  wire                              range_pending;
  reg  [           `ELD_PORT_W-1:0] range_port;
  reg  [            `ELD_ONU_W-1:0] range_onu;
  reg  [            `ELD_EQD_W-1:0] range_eqd;

  // Check responses per lane
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_lane
      eld_rng_lane #(
          .ONUS_PER_PORT(ONUS_PER_PORT)
      ) u_lane (
          .clk          (clk),
          .rst          (rst),
          .eqd_target   (eqd_target),
          .s_disc_valid (s_disc_valid[p]),
          .s_disc_sn    (s_disc_sn[64*p+:64]),
          .s_disc_xr    (s_disc_xr[`ELD_POS_W*p+:`ELD_POS_W]),
          .s_disc_frame (s_disc_frame[`ELD_FRAME_W*p+:`ELD_FRAME_W]),
          .s_range_valid(s_range_valid[p]),
          .s_range_onu  (s_range_onu[`ELD_ONU_W*p+:`ELD_ONU_W]),
          .s_range_xr   (s_range_xr[`ELD_POS_W*p+:`ELD_POS_W]),
          .disc_valid   (lane_disc_valid[p]),
          .disc_taken   (lane_disc_taken[p]),
          .disc_sn      (lane_disc_sn[64*p+:64]),
          .disc_delim   (lane_disc_delim[`ELD_POS_W*p+:`ELD_POS_W]),
          .disc_frame   (lane_disc_frame[`ELD_FRAME_W*p+:`ELD_FRAME_W]),
          .disc_overrun (lane_disc_overrun[p]),
          .range_valid  (lane_range_valid[p]),
          .range_taken  (lane_range_taken[p]),
          .range_onu    (lane_range_onu[`ELD_ONU_W*p+:`ELD_ONU_W]),
          .range_eqd    (lane_range_eqd[`ELD_EQD_W*p+:`ELD_EQD_W])
      );
    end
  endgenerate

  // Discovery FIFO
  eld_rng_discovery #(
      .NUM_PORTS(NUM_PORTS)
  ) u_discovery (
      .clk          (clk),
      .rst          (rst),
      .lane_valid   (lane_disc_valid),
      .lane_taken   (lane_disc_taken),
      .lane_sn      (lane_disc_sn),
      .lane_delim   (lane_disc_delim),
      .lane_frame   (lane_disc_frame),
      .lane_overrun (lane_disc_overrun),
      .disc_valid   (disc_valid),
      .disc_sn      (disc_sn),
      .disc_port    (disc_port),
      .disc_position(disc_position),
      .disc_frame   (disc_frame),
      .disc_pop     (disc_pop),
      .disc_dropped (disc_dropped)
  );

  // Drift tracking
  eld_rng_drift #(
      .NUM_PORTS    (NUM_PORTS),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_drift (
      .clk           (clk),
      .rst           (rst),
      .s_drift_valid (s_drift_valid),
      .s_drift_ready (s_drift_ready),
      .s_drift_onu   (s_drift_onu),
      .s_drift_offset(s_drift_offset),
      .s_drift_eqd   (s_drift_eqd),
      .m_rmw_valid   (drift_head_valid),
      .m_rmw_ready   (drift_head_ready),
      .m_rmw_port    (drift_head_port),
      .m_rmw_onu     (drift_head_onu),
      .m_rmw_eqd     (drift_head_eqd),
      .drift_written (drift_written)
  );

  // Load the write register whenever it is empty or taken
  assign write_load = !write_valid_reg || m_rmw_ready;

  // Pick one ranging lane each time the register loads
  eld_rng_round_robin #(
      .WIDTH(NUM_PORTS)
  ) u_range_arbiter (
      .clk    (clk),
      .rst    (rst),
      .request(lane_range_valid),
      .enable (write_load),
      .grant  (lane_range_taken)
  );

  integer lane;
  always @(*) begin
    range_port = {`ELD_PORT_W{1'b0}};
    range_onu  = {`ELD_ONU_W{1'b0}};
    range_eqd  = {`ELD_EQD_W{1'b0}};
    for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin
      if (lane_range_taken[lane]) begin
        range_port = range_port | lane[`ELD_PORT_W-1:0];
        range_onu  = range_onu | lane_range_onu[`ELD_ONU_W*lane+:`ELD_ONU_W];
        range_eqd  = range_eqd | lane_range_eqd[`ELD_EQD_W*lane+:`ELD_EQD_W];
      end
    end
  end

  // Ranging goes ahead of the drift queue
  assign range_pending = |lane_range_valid;
  assign drift_head_ready = write_load && !range_pending;

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
    end else if (write_load) begin
      write_valid_reg <= range_pending || drift_head_valid;
    end
  end

  always @(posedge clk) begin
    if (write_load) begin
      if (range_pending) begin
        write_port_reg <= range_port;
        write_onu_reg  <= range_onu;
        write_eqd_reg  <= range_eqd;
      end else if (drift_head_valid) begin
        write_port_reg <= drift_head_port;
        write_onu_reg  <= drift_head_onu;
        write_eqd_reg  <= drift_head_eqd;
      end
    end
  end

  assign m_rmw_valid = write_valid_reg;
  assign m_rmw_port  = write_port_reg;
  assign m_rmw_onu   = write_onu_reg;
  assign m_rmw_eqd   = write_eqd_reg;

endmodule
