// Checkers for ranging and discovery

module eld_rng_checker #(
    parameter int NUM_PORTS = 8
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 m_rmw_valid,
    input logic                 m_rmw_ready,
    input logic [          2:0] m_rmw_port,
    input logic [          7:0] m_rmw_onu,
    input logic [         17:0] m_rmw_eqd,
    input logic                 write_load,
    input logic                 range_pending,
    input logic [NUM_PORTS-1:0] lane_range_valid,
    input logic [NUM_PORTS-1:0] lane_range_taken,
    input logic                 drift_head_valid,
    input logic                 drift_head_ready
);

  // Writes hold while the table is busy
  a_rmw_hold :
  assert property (@(posedge clk) disable iff (rst) m_rmw_valid && !m_rmw_ready |=> m_rmw_valid && $stable(
      {m_rmw_port, m_rmw_onu, m_rmw_eqd}
  ));

  // One ranging lane a load, and only one that asks
  a_range_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(lane_range_taken));
  a_range_grant_asked :
  assert property (@(posedge clk) disable iff (rst) (lane_range_taken & ~lane_range_valid) == '0);
  a_range_on_load :
  assert property (@(posedge clk) disable iff (rst) write_load && range_pending |-> lane_range_taken != '0);
  a_range_only_on_load :
  assert property (@(posedge clk) disable iff (rst) lane_range_taken != '0 |-> write_load);

  // The drift queue waits for every ranging write
  a_drift_behind_range :
  assert property (@(posedge clk) disable iff (rst) drift_head_ready && drift_head_valid |-> !range_pending);

  // The register never idles while work waits
  a_load_progress :
  assert property (@(posedge clk) disable iff (rst) write_load && (range_pending || drift_head_valid) |=> m_rmw_valid);

endmodule

module eld_rng_discovery_checker #(
    parameter int NUM_PORTS = 8,
    parameter int ENTRY_W   = 115
) (
    input logic                 clk,
    input logic                 rst,
    input logic [NUM_PORTS-1:0] lane_valid,
    input logic [NUM_PORTS-1:0] grant,
    input logic                 push_valid,
    input logic                 push_ready,
    input logic                 disc_valid,
    input logic                 disc_pop,
    input logic [  ENTRY_W-1:0] head,
    input logic [         15:0] dropped_reg
);

  // The register block pops only a valid head
  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) disc_pop |-> disc_valid);

  // The head holds until popped
  a_head_hold :
  assert property (@(posedge clk) disable iff (rst) disc_valid && !disc_pop |=> disc_valid && $stable(
      head
  ));

  // One waiting lane served every cycle
  a_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant));
  a_grant_asked :
  assert property (@(posedge clk) disable iff (rst) (grant & ~lane_valid) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (rst) lane_valid != '0 |-> grant != '0);

  // A drop is counted two cycles later
  a_drop_counted :
  assert property (@(posedge clk) disable iff (rst) push_valid && !push_ready |=> ##1 dropped_reg != $past(
      dropped_reg
  ));

endmodule

module eld_rng_lane_checker (
    input logic        clk,
    input logic        rst,
    input logic        s_disc_valid,
    input logic        s_range_valid,
    input logic        disc_valid_reg,
    input logic        disc_taken,
    input logic        disc_overrun_reg,
    input logic [63:0] disc_sn_reg,
    input logic [15:0] disc_delim_reg,
    input logic [31:0] disc_frame_reg,
    input logic        range_valid_reg,
    input logic        range_taken,
    input logic [ 7:0] range_onu_reg,
    input logic [17:0] range_eqd_reg
);

  // Slots hold until taken
  a_disc_slot_hold :
  assert property (@(posedge clk) disable iff (rst) disc_valid_reg && !disc_taken && !s_disc_valid |=> disc_valid_reg &&
      $stable(
      {disc_sn_reg, disc_delim_reg, disc_frame_reg}
  ));
  a_range_slot_hold :
  assert property (@(posedge clk) disable iff (rst) range_valid_reg && !range_taken && !s_range_valid |=>
      range_valid_reg && $stable(
      {range_onu_reg, range_eqd_reg}
  ));
  a_disc_taken_valid :
  assert property (@(posedge clk) disable iff (rst) disc_taken |-> disc_valid_reg);
  a_range_taken_valid :
  assert property (@(posedge clk) disable iff (rst) range_taken |-> range_valid_reg);

  // An overrun needs a full slot
  a_overrun_full_slot :
  assert property (@(posedge clk) disable iff (rst) s_disc_valid && !(disc_valid_reg && !disc_taken) |=>
      !disc_overrun_reg);
  a_overrun_cause :
  assert property (@(posedge clk) disable iff (rst) s_disc_valid && disc_valid_reg && !disc_taken |=> disc_overrun_reg);

endmodule

bind eld_rng eld_rng_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_rng_checker (
    .clk             (clk),
    .rst             (rst),
    .m_rmw_valid     (m_rmw_valid),
    .m_rmw_ready     (m_rmw_ready),
    .m_rmw_port      (m_rmw_port),
    .m_rmw_onu       (m_rmw_onu),
    .m_rmw_eqd       (m_rmw_eqd),
    .write_load      (write_load),
    .range_pending   (range_pending),
    .lane_range_valid(lane_range_valid),
    .lane_range_taken(lane_range_taken),
    .drift_head_valid(drift_head_valid),
    .drift_head_ready(drift_head_ready)
);

bind eld_rng_discovery eld_rng_discovery_checker #(
    .NUM_PORTS(NUM_PORTS),
    .ENTRY_W  (ENTRY_W)
) u_discovery_checker (
    .clk        (clk),
    .rst        (rst),
    .lane_valid (lane_valid),
    .grant      (grant),
    .push_valid (push_valid),
    .push_ready (push_ready),
    .disc_valid (disc_valid),
    .disc_pop   (disc_pop),
    .head       (head),
    .dropped_reg(dropped_reg)
);

bind eld_rng_lane eld_rng_lane_checker u_lane_checker (
    .clk             (clk),
    .rst             (rst),
    .s_disc_valid    (s_disc_valid),
    .s_range_valid   (s_range_valid),
    .disc_valid_reg  (disc_valid_reg),
    .disc_taken      (disc_taken),
    .disc_overrun_reg(disc_overrun_reg),
    .disc_sn_reg     (disc_sn_reg),
    .disc_delim_reg  (disc_delim_reg),
    .disc_frame_reg  (disc_frame_reg),
    .range_valid_reg (range_valid_reg),
    .range_taken     (range_taken),
    .range_onu_reg   (range_onu_reg),
    .range_eqd_reg   (range_eqd_reg)
);
