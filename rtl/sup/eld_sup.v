// Burst supervisor, one lane per port

`include "eld_defs.vh"

module eld_sup #(
    parameter NUM_PORTS       = 8,
    parameter ONUS_PER_PORT   = 256,
    parameter ALLOCS_PER_PORT = 1024
) (
    input wire clk,
    input wire rst,
    input wire line_up,
    input wire [3:0] sup_tolerance,
    input wire [7:0] sup_margin,
    input wire [7:0] sup_release,
    input wire [11:0] sup_filter,
    input wire [1:0] sup_rogue_count,
    input wire [NUM_PORTS-1:0] port_active,
    input wire [NUM_PORTS-1:0] line_valid,
    input wire [`ELD_LINE_ENTRY_W*NUM_PORTS-1:0] line_entry,
    input wire [NUM_PORTS-1:0] s_tl_valid,
    output wire [NUM_PORTS-1:0] s_tl_ready,
    input wire [`ELD_TL_W*NUM_PORTS-1:0] s_tl_data,
    output wire [NUM_PORTS-1:0] s_tl_skip,
    output wire [NUM_PORTS-1:0] m_rpt_valid,
    input wire [NUM_PORTS-1:0] m_rpt_ready,
    output wire [32*NUM_PORTS-1:0] m_rpt_word0,
    output wire [32*NUM_PORTS-1:0] m_rpt_word1,
    output wire [`ELD_FRAME_W*NUM_PORTS-1:0] m_rpt_frame,
    output wire [`ELD_GALLOC_W*NUM_PORTS-1:0] m_rpt_galloc,
    output wire [NUM_PORTS-1:0] m_rpt_missing,
    output wire [NUM_PORTS-1:0] m_rpt_fec,
    output wire [NUM_PORTS-1:0] m_rpt_rate,
    output wire [NUM_PORTS-1:0] m_bnd_valid,
    input wire [NUM_PORTS-1:0] m_bnd_ready,
    output wire [`ELD_FRAME_W*NUM_PORTS-1:0] m_bnd_frame,
    output wire [NUM_PORTS-1:0] m_pl_valid,
    output wire [`ELD_PHY_DATA_W*NUM_PORTS-1:0] m_pl_data,
    output wire [NUM_PORTS-1:0] m_pl_rate,
    output wire [NUM_PORTS-1:0] m_pl_poison,
    output wire [`ELD_GALLOC_W*NUM_PORTS-1:0] m_pl_galloc,
    output wire [NUM_PORTS-1:0] m_pl_first,
    output wire [NUM_PORTS-1:0] m_pl_last,
    output wire [NUM_PORTS-1:0] m_pl_close,
    output wire [NUM_PORTS-1:0] m_drift_valid,
    input wire [NUM_PORTS-1:0] m_drift_ready,
    output wire [`ELD_GONU_W*NUM_PORTS-1:0] m_drift_onu,
    output wire [9*NUM_PORTS-1:0] m_drift_offset,
    output wire [`ELD_EQD_W*NUM_PORTS-1:0] m_drift_eqd,
    output wire [NUM_PORTS-1:0] m_disc_valid,
    output wire [64*NUM_PORTS-1:0] m_disc_sn,
    output wire [`ELD_POS_W*NUM_PORTS-1:0] m_disc_xr,
    output wire [`ELD_FRAME_W*NUM_PORTS-1:0] m_disc_frame,
    output wire [NUM_PORTS-1:0] m_range_valid,
    output wire [`ELD_ONU_W*NUM_PORTS-1:0] m_range_onu,
    output wire [`ELD_POS_W*NUM_PORTS-1:0] m_range_xr,
    output wire [NUM_PORTS-1:0] m_ev_valid,
    input wire [NUM_PORTS-1:0] m_ev_ready,
    output wire [4*NUM_PORTS-1:0] m_ev_record,
    output wire [2*NUM_PORTS-1:0] m_ev_sev,
    output wire [8*NUM_PORTS-1:0] m_ev_ierr,
    output wire [64*NUM_PORTS-1:0] m_ev_addr,
    output wire [NUM_PORTS-1:0] m_ev_covered,
    output wire [32*NUM_PORTS-1:0] burst_count,
    output wire [32*NUM_PORTS-1:0] event_dropped,
    output wire [32*NUM_PORTS-1:0] ranged_count,
    output wire [32*NUM_PORTS-1:0] failed_count
);

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_lane
      eld_sup_lane #(
          .PORT           (p),
          .ONUS_PER_PORT  (ONUS_PER_PORT),
          .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
      ) u_lane (
          .clk(clk),
          .rst(rst),
          .line_up(line_up),
          .sup_tolerance(sup_tolerance),
          .sup_margin(sup_margin),
          .sup_release(sup_release),
          .sup_filter(sup_filter),
          .sup_rogue_count(sup_rogue_count),
          .port_active(port_active[p]),
          .line_valid(line_valid[p]),
          .line_entry(line_entry[`ELD_LINE_ENTRY_W*p+:`ELD_LINE_ENTRY_W]),
          .s_tl_valid(s_tl_valid[p]),
          .s_tl_ready(s_tl_ready[p]),
          .s_tl_data(s_tl_data[`ELD_TL_W*p+:`ELD_TL_W]),
          .s_tl_skip(s_tl_skip[p]),
          .m_rpt_valid(m_rpt_valid[p]),
          .m_rpt_ready(m_rpt_ready[p]),
          .m_rpt_word0(m_rpt_word0[32*p+:32]),
          .m_rpt_word1(m_rpt_word1[32*p+:32]),
          .m_rpt_frame(m_rpt_frame[`ELD_FRAME_W*p+:`ELD_FRAME_W]),
          .m_rpt_galloc(m_rpt_galloc[`ELD_GALLOC_W*p+:`ELD_GALLOC_W]),
          .m_rpt_missing(m_rpt_missing[p]),
          .m_rpt_fec(m_rpt_fec[p]),
          .m_bnd_valid(m_bnd_valid[p]),
          .m_bnd_ready(m_bnd_ready[p]),
          .m_bnd_frame(m_bnd_frame[`ELD_FRAME_W*p+:`ELD_FRAME_W]),
          .m_pl_valid(m_pl_valid[p]),
          .m_pl_data(m_pl_data[`ELD_PHY_DATA_W*p+:32]),
          .m_pl_poison(m_pl_poison[p]),
          .m_pl_galloc(m_pl_galloc[`ELD_GALLOC_W*p+:`ELD_GALLOC_W]),
          .m_pl_first(m_pl_first[p]),
          .m_pl_last(m_pl_last[p]),
          .m_pl_close(m_pl_close[p]),
          .m_drift_valid(m_drift_valid[p]),
          .m_drift_ready(m_drift_ready[p]),
          .m_drift_onu(m_drift_onu[`ELD_GONU_W*p+:`ELD_GONU_W]),
          .m_drift_offset(m_drift_offset[9*p+:9]),
          .m_drift_eqd(m_drift_eqd[`ELD_EQD_W*p+:`ELD_EQD_W]),
          .m_disc_valid(m_disc_valid[p]),
          .m_disc_sn(m_disc_sn[64*p+:64]),
          .m_disc_xr(m_disc_xr[`ELD_POS_W*p+:`ELD_POS_W]),
          .m_disc_frame(m_disc_frame[`ELD_FRAME_W*p+:`ELD_FRAME_W]),
          .m_range_valid(m_range_valid[p]),
          .m_range_onu(m_range_onu[`ELD_ONU_W*p+:`ELD_ONU_W]),
          .m_range_xr(m_range_xr[`ELD_POS_W*p+:`ELD_POS_W]),
          .m_ev_valid(m_ev_valid[p]),
          .m_ev_ready(m_ev_ready[p]),
          .m_ev_record(m_ev_record[4*p+:4]),
          .m_ev_sev(m_ev_sev[2*p+:2]),
          .m_ev_ierr(m_ev_ierr[8*p+:8]),
          .m_ev_addr(m_ev_addr[64*p+:64]),
          .m_ev_covered(m_ev_covered[p]),
          .burst_count(burst_count[32*p+:32]),
          .event_dropped(event_dropped[32*p+:32]),
          .ranged_count(ranged_count[32*p+:32]),
          .failed_count(failed_count[32*p+:32])
      );
    end
  endgenerate

  // Parsing at 25G is not built yet: every word is read as a 10G word
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_rate_stub
      assign m_pl_data[`ELD_PHY_DATA_W*p+32+:`ELD_PHY_DATA_W-32] = {(`ELD_PHY_DATA_W - 32) {1'b0}};
    end
  endgenerate
  assign m_rpt_rate = {NUM_PORTS{1'b0}};
  assign m_pl_rate  = {NUM_PORTS{1'b0}};

endmodule
