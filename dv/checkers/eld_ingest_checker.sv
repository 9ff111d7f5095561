// Checkers for report ingest

module eld_ingest_checker #(
    parameter int NUM_PORTS = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic [   NUM_PORTS-1:0] s_rpt_valid,
    input logic [   NUM_PORTS-1:0] s_rpt_ready,
    input logic [   NUM_PORTS-1:0] s_bnd_valid,
    input logic [   NUM_PORTS-1:0] s_bnd_ready,
    input logic                    m_wr_valid,
    input logic                    m_wr_ready,
    input logic [             2:0] m_wr_port,
    input logic [             9:0] m_wr_index,
    input logic                    m_wr_slot,
    input logic [            31:0] m_wr_data,
    input logic                    m_ev_valid,
    input logic                    m_ev_ready,
    input logic [             7:0] m_ev_ierr,
    input logic [            63:0] m_ev_addr,
    input logic [32*NUM_PORTS-1:0] barrier_frame,
    input logic [            31:0] frame_number,
    input logic                    a_valid,
    input logic                    a_boundary,
    input logic [            31:0] a_frame
);

  // One grant per cycle, to one channel of one port
  a_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_rpt_ready | s_bnd_ready));
  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst) ((s_rpt_ready & ~s_rpt_valid) | (s_bnd_ready & ~s_bnd_valid)) == '0);

  // Outputs hold while stalled
  a_write_hold :
  assert property (@(posedge clk) disable iff (rst) m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable(
      {m_wr_port, m_wr_index, m_wr_slot, m_wr_data}
  ));
  a_event_hold :
  assert property (@(posedge clk) disable iff (rst) m_ev_valid && !m_ev_ready |=> m_ev_valid && $stable(
      {m_ev_ierr, m_ev_addr}
  ));

  // A written slot is valid and its parity follows its stamp
  a_slot_valid :
  assert property (@(posedge clk) disable iff (rst) m_wr_valid |-> m_wr_data[31] && (m_wr_slot == m_wr_data[23]) && !m_wr_data[22]);

  // A report in the check stage is of one of the last 16 frames, which the
  // line reset marks tell apart by the low four bits of the frame number
  a_report_recent :
  assert property (@(posedge clk) disable iff (rst) a_valid && !a_boundary |-> (frame_number - a_frame) < 32'd16);

  // Barriers only move forward by whole frames
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_barrier_forward :
    assert property (@(posedge clk) disable iff (rst) !$stable(
        barrier_frame[32*p+:32]
    ) |-> (barrier_frame[32*p+:32] - $past(
        barrier_frame[32*p+:32]
    )) < 32'h8000_0000);
  end

endmodule
