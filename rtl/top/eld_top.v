// Erlian-DBA top level

`include "eld_defs.vh"

module eld_top #(
    parameter NUM_PORTS       = 8,
    parameter ONUS_PER_PORT   = 256,
    parameter ALLOCS_PER_PORT = 1024
) (
    input  wire clk,
    input  wire rst,
    input  wire line_clk,
    input  wire line_rst,
    output wire frame_start,

    // Host port
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`ELD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [`ELD_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 7:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`ELD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [`ELD_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    // Burst-mode receivers
    input wire [`ELD_PHY_DATA_W*NUM_PORTS-1:0] phy_data,
    input wire [                NUM_PORTS-1:0] phy_rate,
    input wire [                NUM_PORTS-1:0] phy_valid,
    input wire [                NUM_PORTS-1:0] phy_burst_start,
    input wire [                NUM_PORTS-1:0] phy_delim_found,
    input wire [                NUM_PORTS-1:0] phy_signal_detect,
    input wire [                NUM_PORTS-1:0] phy_fec_valid,
    input wire [`ELD_FEC_CORR_W*NUM_PORTS-1:0] phy_fec_corrected,
    input wire [                NUM_PORTS-1:0] phy_fec_uncorrectable,

    // Maps to the framers
    output wire [   NUM_PORTS-1:0] m_axis_map_tvalid,
    input  wire [   NUM_PORTS-1:0] m_axis_map_tready,
    output wire [64*NUM_PORTS-1:0] m_axis_map_tdata,
    output wire [   NUM_PORTS-1:0] m_axis_map_tlast,

    // Upstream payload
    output wire                     m_axis_up_tvalid,
    input  wire                     m_axis_up_tready,
    output wire [            255:0] m_axis_up_tdata,
    output wire [             31:0] m_axis_up_tkeep,
    output wire                     m_axis_up_tlast,
    output wire [              2:0] m_axis_up_tdest,
    output wire [`ELD_GALLOC_W-1:0] m_axis_up_tid,
    output wire [              7:0] m_axis_up_tuser,

    // Fronthaul hints
    input  wire                         s_axis_hint_tvalid,
    output wire                         s_axis_hint_tready,
    input  wire [      `ELD_HINT_W-1:0] s_axis_hint_tdata,
    output wire [`ELD_HINT_FRAME_W-1:0] hint_frame,

    // Interrupts
    output wire irq_fhi,
    output wire irq_eri,
    output wire irq_cri
);

  localparam P = NUM_PORTS;
  localparam MAXP = `ELD_MAX_PORTS;
  localparam PAD = MAXP - P;

  // Event channels: input FIFOs, ingest, DBA, map, five tables, payload and lanes per port
  localparam CH_INPUT = 0;
  localparam CH_INGEST = 1;
  localparam CH_DBA = 2;
  localparam CH_MAP = 3;
  localparam CH_SLA = 4;
  localparam CH_REPORT = 5;
  localparam CH_STATE = 6;
  localparam CH_ONU = 7;
  localparam CH_HINT = 8;
  localparam CH_PAYLOAD = 9;
  localparam CH_LANE = 9 + P;
  localparam CHANNELS = 9 + 2 * P;

  // Synchronize the resets
  wire core_rst;
  wire line_rst_sync;

  eld_sync_reset u_core_reset (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(core_rst)
  );

  eld_sync_reset u_line_reset (
      .clk    (line_clk),
      .rst_in (line_rst),
      .rst_out(line_rst_sync)
  );

  // Error event channels
  wire [CHANNELS-1:0] ev_valid;
  wire [CHANNELS-1:0] ev_ready;
  wire [4*CHANNELS-1:0] ev_record;
  wire [2*CHANNELS-1:0] ev_sev;
  wire [8*CHANNELS-1:0] ev_ierr;
  wire [64*CHANNELS-1:0] ev_addr;
  wire [CHANNELS-1:0] ev_covered;

  // Register block outputs
  wire dba_enable;
  wire [1:0] map_lead;
  wire [3:0] sup_tolerance;
  wire [7:0] sup_margin;
  wire [7:0] sup_release;
  wire [11:0] sup_filter;
  wire [1:0] sup_rogue_count;
  wire [`ELD_POS_W-1:0] quiet_words;
  wire scrub_enable;
  wire [15:0] scrub_interval;
  wire [`ELD_EQD_W-1:0] eqd_target;
  wire [MAXP-1:0] port_enable;

  // The register block always has eight port banks, so a smaller build leaves the upper ones unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAXP*`ELD_POS_W-1:0] port_capacity;
  wire [MAXP*8-1:0] port_guard;
  wire [MAXP*`ELD_RATE_W-1:0] port_min_grant;
  wire [MAXP*`ELD_AGE_W-1:0] port_age_limit;
  wire [MAXP*`ELD_OFFSET_W-1:0] port_offset;
  wire [MAXP*`ELD_OCC_W-1:0] port_occ_max;
  wire [MAXP*`ELD_OCC_W-1:0] port_occ_max25;
  wire [MAXP-1:0] port_active_all;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAXP*2-1:0] port_window_kind;
  wire [MAXP*`ELD_ONU_W-1:0] port_window_onu;
  wire [MAXP*`ELD_POS_W-1:0] port_window_length;
  wire [MAXP-1:0] port_window_rate;
  wire [MAXP-1:0] commit_pending;
  wire [MAXP-1:0] commit_taken;
  wire [MAXP-1:0] window_taken;

  // Host table port
  wire host_req_valid;
  wire host_req_ready;
  wire host_req_write;
  wire [2:0] host_req_table;
  wire host_req_active;
  wire [`ELD_PORT_W-1:0] host_req_port;
  wire [`ELD_ALLOC_W-1:0] host_req_index;
  wire host_req_word;
  wire host_req_high;
  wire [63:0] host_req_wdata;
  wire [7:0] host_req_wstrb;
  wire host_rsp_valid;
  wire [63:0] host_rsp_rdata;
  wire [1:0] host_rsp_resp;

  // Record register port
  wire rec_req_valid;
  wire rec_req_write;
  wire [3:0] rec_req_record;
  wire [2:0] rec_req_offset;
  wire [63:0] rec_req_wdata;
  wire [7:0] rec_req_wstrb;
  wire rec_rsp_valid;
  wire [63:0] rec_rsp_rdata;
  wire [`ELD_NUM_RECORDS-1:0] errgsr;
  wire [4:0] inject_arm;
  wire [4:0] inject_double;
  wire [4:0] store_wait;
  wire [4:0] store_double;
  wire [84:0] store_target;
  wire [4:0] store_taken;

  // Frame timing
  wire line_up;
  wire line_running;
  wire [P-1:0] line_boundary;
  wire [P-1:0] line_valid;
  wire [`ELD_LINE_ENTRY_W*P-1:0] line_entry;
  wire frame_tick;
  wire pass_start;
  wire [`ELD_FRAME_W-1:0] frame_number;
  wire [MAXP-1:0] commit_apply;
  wire [MAXP*`ELD_FRAME_W-1:0] commit_frame;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAXP*2-1:0] frame_window_kind;
  wire [MAXP*`ELD_ONU_W-1:0] frame_window_onu;
  wire [MAXP*`ELD_POS_W-1:0] frame_window_length;
  wire [MAXP-1:0] frame_window_rate;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [P-1:0] port_active = port_active_all[P-1:0];

  // Table status
  wire sla_init_done;
  wire report_init_done;
  wire state_init_done;
  wire onu_init_done;
  wire hint_init_done;
  wire init_done = sla_init_done && report_init_done && state_init_done && onu_init_done && hint_init_done;
  wire [MAXP-1:0] active_bank;
  wire [MAXP-1:0] copy_busy;

  // DBA status
  wire pass_running;
  wire [P-1:0] port_hold;
  wire [P-1:0] port_stale;
  wire [31:0] pass_cycles_last;
  wire [31:0] pass_cycles_max;
  wire [31:0] dba_passes;
  wire [15:0] dba_overruns;
  wire [`ELD_ALLOC_W*P-1:0] rotation;
  wire pass_hint_slot;
  wire pass_hint_active;
  wire [31:0] hint_used_last;
  wire [31:0] hint_used_total;
  wire [31:0] hint_ignored;

  // Hint admission
  wire tick_advance;
  wire [1:0] hint_write_pending;
  wire [1:0] hint_clear_pending;
  wire hint_wr_valid;
  wire hint_wr_ready;
  wire [`ELD_PORT_W-1:0] hint_wr_port;
  wire [`ELD_ALLOC_W-1:0] hint_wr_index;
  wire hint_wr_slot;
  wire [`ELD_SLOT_DATA_W-1:0] hint_wr_data;
  wire [31:0] hints_admitted;
  wire [31:0] hints_late;
  wire [31:0] hints_range;

  // Per-port counters
  wire [32*P-1:0] burst_count;
  wire [32*P-1:0] reports_written;
  wire [32*P-1:0] reports_discarded;
  wire [32*P-1:0] drift_written;
  wire [32*P-1:0] ranging_ranged;
  wire [32*P-1:0] ranging_failed;
  wire [32*P-1:0] maps_sent;
  wire [32*P-1:0] maps_withheld;
  wire [32*P-1:0] packets_sent;
  wire [32*P-1:0] packets_closed;
  wire [32*P-1:0] lane_events_lost;

  // Discovery results
  wire disc_valid;
  wire [63:0] disc_sn;
  wire [`ELD_PORT_W-1:0] disc_port;
  wire [`ELD_POS_W-1:0] disc_position;
  wire [`ELD_FRAME_W-1:0] disc_frame;
  wire [15:0] disc_dropped;
  wire disc_pop;

  // Pad per-port vectors to the register block's eight ports
  function [MAXP*32-1:0] pad32;
    input [P*32-1:0] value;
    begin
      pad32 = {MAXP * 32{1'b0}};
      pad32[P*32-1:0] = value;
    end
  endfunction

  function [MAXP-1:0] pad1;
    input [P-1:0] value;
    begin
      pad1 = {MAXP{1'b0}};
      pad1[P-1:0] = value;
    end
  endfunction

  wire [MAXP*`ELD_ALLOC_W-1:0] rotation_all;
  generate
    if (PAD > 0) begin : g_pad
      assign rotation_all = {{PAD * `ELD_ALLOC_W{1'b0}}, rotation};
    end else begin : g_nopad
      assign rotation_all = rotation;
    end
  endgenerate

  eld_regs #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_regs (
      .clk               (clk),
      .rst               (core_rst),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .dba_enable        (dba_enable),
      .map_lead          (map_lead),
      .sup_tolerance     (sup_tolerance),
      .sup_margin        (sup_margin),
      .sup_release       (sup_release),
      .sup_filter        (sup_filter),
      .sup_rogue_count   (sup_rogue_count),
      .quiet_words       (quiet_words),
      .scrub_enable      (scrub_enable),
      .scrub_interval    (scrub_interval),
      .eqd_target        (eqd_target),
      .port_enable       (port_enable),
      .port_capacity     (port_capacity),
      .port_guard        (port_guard),
      .port_min_grant    (port_min_grant),
      .port_age_limit    (port_age_limit),
      .port_offset       (port_offset),
      .port_occ_max      (port_occ_max),
      .port_occ_max25    (port_occ_max25),
      .port_window_kind  (port_window_kind),
      .port_window_onu   (port_window_onu),
      .port_window_length(port_window_length),
      .port_window_rate  (port_window_rate),
      .commit_pending    (commit_pending),
      .commit_taken      (commit_taken),
      .window_taken      (window_taken),
      .init_done         (init_done),
      .line_up           (line_up),
      .pass_running      (pass_running),
      .frame_number      (frame_number),
      .pass_cycles_last  (pass_cycles_last),
      .pass_cycles_max   (pass_cycles_max),
      .dba_passes        (dba_passes),
      .dba_overruns      (dba_overruns),
      .disc_dropped      (disc_dropped),
      .irq_fhi           (irq_fhi),
      .irq_eri           (irq_eri),
      .irq_cri           (irq_cri),
      .disc_valid        (disc_valid),
      .disc_sn           (disc_sn),
      .disc_port         (disc_port),
      .disc_position     (disc_position),
      .disc_frame        (disc_frame),
      .disc_pop          (disc_pop),
      .commit_frame      (commit_frame),
      .commit_bank       (active_bank),
      .copy_busy         (copy_busy),
      .rotation          (rotation_all),
      .burst_count       (pad32(burst_count)),
      .reports_written   (pad32(reports_written)),
      .reports_discarded (pad32(reports_discarded)),
      .drift_written     (pad32(drift_written)),
      .maps_sent         (pad32(maps_sent)),
      .maps_withheld     (pad32(maps_withheld)),
      .packets_sent      (pad32(packets_sent)),
      .packets_closed    (pad32(packets_closed)),
      .ranging_ranged    (pad32(ranging_ranged)),
      .ranging_failed    (pad32(ranging_failed)),
      .lost_events       (pad32(lane_events_lost)),
      .count_admitted    (hints_admitted),
      .count_late        (hints_late),
      .count_range       (hints_range),
      .hint_ignored      (hint_ignored),
      .hint_used_last    (hint_used_last),
      .hint_used_total   (hint_used_total),
      .host_req_valid    (host_req_valid),
      .host_req_ready    (host_req_ready),
      .host_req_write    (host_req_write),
      .host_req_table    (host_req_table),
      .host_req_active   (host_req_active),
      .host_req_port     (host_req_port),
      .host_req_index    (host_req_index),
      .host_req_word     (host_req_word),
      .host_req_high     (host_req_high),
      .host_req_wdata    (host_req_wdata),
      .host_req_wstrb    (host_req_wstrb),
      .host_rsp_valid    (host_rsp_valid),
      .host_rsp_rdata    (host_rsp_rdata),
      .host_rsp_resp     (host_rsp_resp),
      .rec_req_valid     (rec_req_valid),
      .rec_req_write     (rec_req_write),
      .rec_req_record    (rec_req_record),
      .rec_req_offset    (rec_req_offset),
      .rec_req_wdata     (rec_req_wdata),
      .rec_req_wstrb     (rec_req_wstrb),
      .rec_rsp_valid     (rec_rsp_valid),
      .rec_rsp_rdata     (rec_rsp_rdata),
      .errgsr            (errgsr)
  );

  eld_err_records #(
      .NUM_EVENT_CHANNELS(CHANNELS)
  ) u_records (
      .clk           (clk),
      .rst           (core_rst),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev_record     (ev_record),
      .ev_sev        (ev_sev),
      .ev_ierr       (ev_ierr),
      .ev_addr       (ev_addr),
      .ev_covered    (ev_covered),
      .rec_req_valid (rec_req_valid),
      .rec_req_write (rec_req_write),
      .rec_req_record(rec_req_record),
      .rec_req_offset(rec_req_offset),
      .rec_req_wdata (rec_req_wdata),
      .rec_req_wstrb (rec_req_wstrb),
      .rec_rsp_valid (rec_rsp_valid),
      .rec_rsp_rdata (rec_rsp_rdata),
      .errgsr        (errgsr),
      .irq_fhi       (irq_fhi),
      .irq_eri       (irq_eri),
      .irq_cri       (irq_cri),
      .inject_arm    (inject_arm),
      .inject_double (inject_double),
      .store_wait    (store_wait),
      .store_double  (store_double),
      .store_target  (store_target),
      .store_taken   (store_taken)
  );

  // Line frame timer and input crossing
  eld_frame_line #(
      .NUM_PORTS(NUM_PORTS)
  ) u_frame_line (
      .clk          (clk),
      .rst          (core_rst),
      .port_offset  (port_offset[P*`ELD_OFFSET_W-1:0]),
      .line_up      (line_up),
      .line_clk     (line_clk),
      .line_rst     (line_rst_sync),
      .frame_start  (frame_start),
      .line_boundary(line_boundary),
      .line_running (line_running)
  );

  eld_up_input #(
      .NUM_PORTS(NUM_PORTS)
  ) u_input (
      .line_clk             (line_clk),
      .line_rst             (line_rst_sync),
      .line_running         (line_running),
      .frame_start          (frame_start),
      .line_boundary        (line_boundary),
      .phy_data             (phy_data),
      .phy_rate             (phy_rate),
      .phy_valid            (phy_valid),
      .phy_burst_start      (phy_burst_start),
      .phy_delim_found      (phy_delim_found),
      .phy_signal_detect    (phy_signal_detect),
      .phy_fec_valid        (phy_fec_valid),
      .phy_fec_corrected    (phy_fec_corrected),
      .phy_fec_uncorrectable(phy_fec_uncorrectable),
      .clk                  (clk),
      .rst                  (core_rst),
      .line_up              (line_up),
      .line_valid           (line_valid),
      .line_entry           (line_entry),
      .ev_valid             (ev_valid[CH_INPUT]),
      .ev_ready             (ev_ready[CH_INPUT]),
      .ev_record            (ev_record[4*CH_INPUT+:4]),
      .ev_sev               (ev_sev[2*CH_INPUT+:2]),
      .ev_ierr              (ev_ierr[8*CH_INPUT+:8]),
      .ev_addr              (ev_addr[64*CH_INPUT+:64]),
      .ev_covered           (ev_covered[CH_INPUT])
  );

  // Core frame tick from port 0
  eld_frame_core u_frame_core (
      .clk                (clk),
      .rst                (core_rst),
      .line_valid         (line_valid[0]),
      .line_entry         (line_entry[`ELD_LINE_ENTRY_W-1:0]),
      .init_done          (init_done),
      .dba_enable         (dba_enable),
      .commit_pending     (commit_pending),
      .copy_busy          (copy_busy),
      .commit_taken       (commit_taken),
      .port_enable        (port_enable),
      .pass_busy          (pass_running),
      .port_hold          (pad1(port_hold)),
      .port_stale         (pad1(port_stale)),
      .window_kind        (port_window_kind),
      .window_onu         (port_window_onu),
      .window_length      (port_window_length),
      .window_rate        (port_window_rate),
      .window_taken       (window_taken),
      .tick               (frame_tick),
      .pass_start         (pass_start),
      .frame_number       (frame_number),
      .commit_apply       (commit_apply),
      .commit_frame       (commit_frame),
      .port_active        (port_active_all),
      .frame_window_kind  (frame_window_kind),
      .frame_window_onu   (frame_window_onu),
      .frame_window_length(frame_window_length),
      .frame_window_rate  (frame_window_rate)
  );

  // Tables, selected for the host as 0 SLA shadow, 1 SLA active, 2 report, 3 state, 4 ONU, 5 hint
  wire [2:0] host_table_select = (host_req_table == {1'b0, `ELD_TBL_SLA}) ? {2'b00, host_req_active} :
                                 host_req_table + 3'd1;

  wire sla_host_ready;
  wire sla_host_rsp_valid;
  wire [63:0] sla_host_rdata;
  wire [1:0] sla_host_resp;
  wire report_host_ready;
  wire report_host_rsp_valid;
  wire [63:0] report_host_rdata;
  wire [1:0] report_host_resp;
  wire state_host_ready;
  wire state_host_rsp_valid;
  wire [63:0] state_host_rdata;
  wire [1:0] state_host_resp;
  wire onu_host_ready;
  wire onu_host_rsp_valid;
  wire [63:0] onu_host_rdata;
  wire [1:0] onu_host_resp;
  wire hint_host_ready;
  wire hint_host_rsp_valid;
  wire [63:0] hint_host_rdata;
  wire [1:0] hint_host_resp;

  assign host_req_ready = (host_req_table == {1'b0, `ELD_TBL_SLA}) ? sla_host_ready :
                          (host_req_table == {1'b0, `ELD_TBL_REPORT}) ? report_host_ready :
                          (host_req_table == {1'b0, `ELD_TBL_STATE}) ? state_host_ready :
                          (host_req_table == {1'b0, `ELD_TBL_ONU}) ? onu_host_ready : hint_host_ready;
  assign host_rsp_valid = sla_host_rsp_valid | report_host_rsp_valid | state_host_rsp_valid |
                          onu_host_rsp_valid | hint_host_rsp_valid;
  assign host_rsp_rdata = ({64{sla_host_rsp_valid}} & sla_host_rdata) |
                          ({64{report_host_rsp_valid}} & report_host_rdata) |
                          ({64{state_host_rsp_valid}} & state_host_rdata) |
                          ({64{onu_host_rsp_valid}} & onu_host_rdata) |
                          ({64{hint_host_rsp_valid}} & hint_host_rdata);
  assign host_rsp_resp = ({2{sla_host_rsp_valid}} & sla_host_resp) |
                         ({2{report_host_rsp_valid}} & report_host_resp) |
                         ({2{state_host_rsp_valid}} & state_host_resp) |
                         ({2{onu_host_rsp_valid}} & onu_host_resp) |
                         ({2{hint_host_rsp_valid}} & hint_host_resp);

  // DBA table ports
  wire                         sla_rd_valid;
  wire                         sla_rd_ready;
  wire [      `ELD_PORT_W-1:0] sla_rd_port;
  wire [     `ELD_ALLOC_W-1:0] sla_rd_index;
  wire                         sla_rsp_valid;
  wire [  `ELD_SLA_DATA_W-1:0] sla_rsp_data;
  wire                         sla_rsp_ue;
  wire                         rpt_rd_valid;
  wire                         rpt_rd_ready;
  wire [      `ELD_PORT_W-1:0] rpt_rd_port;
  wire [     `ELD_ALLOC_W-1:0] rpt_rd_index;
  wire                         rpt_rd_slot;
  wire                         rpt_rsp_valid;
  wire [ `ELD_SLOT_DATA_W-1:0] rpt_rsp_data;
  wire                         rpt_rsp_ue;
  wire                         state_rd_valid;
  wire                         state_rd_ready;
  wire [      `ELD_PORT_W-1:0] state_rd_port;
  wire [     `ELD_ALLOC_W-1:0] state_rd_index;
  wire                         state_rsp_valid;
  wire [`ELD_STATE_DATA_W-1:0] state_rsp_data;
  wire                         state_rsp_ue;
  wire                         state_wr_valid;
  wire                         state_wr_ready;
  wire [      `ELD_PORT_W-1:0] state_wr_port;
  wire [     `ELD_ALLOC_W-1:0] state_wr_index;
  wire [`ELD_STATE_DATA_W-1:0] state_wr_data;
  wire                         onu_rd_valid;
  wire                         onu_rd_ready;
  wire [      `ELD_PORT_W-1:0] onu_rd_port;
  wire [       `ELD_ONU_W-1:0] onu_rd_index;
  wire                         onu_rsp_valid;
  wire [  `ELD_ONU_DATA_W-1:0] onu_rsp_data;
  wire                         onu_rsp_ue;
  wire                         hint_rd_valid;
  wire                         hint_rd_ready;
  wire [      `ELD_PORT_W-1:0] hint_rd_port;
  wire [     `ELD_ALLOC_W-1:0] hint_rd_index;
  wire                         hint_rd_slot;
  wire                         hint_rsp_valid;
  wire [ `ELD_SLOT_DATA_W-1:0] hint_rsp_data;
  wire                         hint_rsp_ue;

  // Ingest and drift writers
  wire                         ing_wr_valid;
  wire                         ing_wr_ready;
  wire [      `ELD_PORT_W-1:0] ing_wr_port;
  wire [     `ELD_ALLOC_W-1:0] ing_wr_index;
  wire                         ing_wr_slot;
  wire [ `ELD_SLOT_DATA_W-1:0] ing_wr_data;
  wire                         rmw_valid;
  wire                         rmw_ready;
  wire [      `ELD_PORT_W-1:0] rmw_port;
  wire [       `ELD_ONU_W-1:0] rmw_onu;
  wire [       `ELD_EQD_W-1:0] rmw_eqd;

  // Table event losses are counted inside the controllers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  1:0] sla_ev_lost;
  wire [                  1:0] report_ev_lost;
  wire [                  1:0] state_ev_lost;
  wire [                  1:0] onu_ev_lost;
  wire [                  1:0] hint_ev_lost;
  wire                         rmw_rsp_valid;
  wire                         rmw_rsp_dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  eld_table_sla #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_sla (
      .clk           (clk),
      .rst           (core_rst),
      .init_done     (sla_init_done),
      .dba_rd_valid  (sla_rd_valid),
      .dba_rd_ready  (sla_rd_ready),
      .dba_rd_port   (sla_rd_port),
      .dba_rd_index  (sla_rd_index),
      .dba_rsp_valid (sla_rsp_valid),
      .dba_rsp_data  (sla_rsp_data),
      .dba_rsp_ue    (sla_rsp_ue),
      .commit_apply  (commit_apply),
      .active_bank   (active_bank),
      .copy_busy     (copy_busy),
      .host_req_valid(host_req_valid),
      .host_req_ready(sla_host_ready),
      .host_req_write(host_req_write),
      .host_req_table(host_table_select),
      .host_req_port (host_req_port),
      .host_req_index(host_req_index),
      .host_req_word (host_req_word),
      .host_req_wdata(host_req_wdata),
      .host_req_wstrb(host_req_wstrb),
      .host_rsp_valid(sla_host_rsp_valid),
      .host_rsp_rdata(sla_host_rdata),
      .host_rsp_resp (sla_host_resp),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .inject_arm    (inject_arm[0]),
      .inject_double (inject_double[0]),
      .store_wait    (store_wait[0]),
      .store_double  (store_double[0]),
      .store_target  (store_target[16:0]),
      .store_taken   (store_taken[0]),
      .ev_valid      (ev_valid[CH_SLA]),
      .ev_ready      (ev_ready[CH_SLA]),
      .ev_record     (ev_record[4*CH_SLA+:4]),
      .ev_sev        (ev_sev[2*CH_SLA+:2]),
      .ev_ierr       (ev_ierr[8*CH_SLA+:8]),
      .ev_addr       (ev_addr[64*CH_SLA+:64]),
      .ev_covered    (ev_covered[CH_SLA]),
      .ev_lost       (sla_ev_lost)
  );

  eld_table_report #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_report (
      .clk           (clk),
      .rst           (core_rst),
      .init_done     (report_init_done),
      .dba_rd_valid  (rpt_rd_valid),
      .dba_rd_ready  (rpt_rd_ready),
      .dba_rd_port   (rpt_rd_port),
      .dba_rd_index  (rpt_rd_index),
      .dba_rd_slot   (rpt_rd_slot),
      .dba_rsp_valid (rpt_rsp_valid),
      .dba_rsp_data  (rpt_rsp_data),
      .dba_rsp_ue    (rpt_rsp_ue),
      .ing_wr_valid  (ing_wr_valid),
      .ing_wr_ready  (ing_wr_ready),
      .ing_wr_port   (ing_wr_port),
      .ing_wr_index  (ing_wr_index),
      .ing_wr_slot   (ing_wr_slot),
      .ing_wr_data   (ing_wr_data),
      .host_req_valid(host_req_valid),
      .host_req_ready(report_host_ready),
      .host_req_write(host_req_write),
      .host_req_table(host_table_select),
      .host_req_port (host_req_port),
      .host_req_index(host_req_index),
      .host_req_word (host_req_word),
      .host_req_wdata(host_req_wdata),
      .host_req_wstrb(host_req_wstrb),
      .host_rsp_valid(report_host_rsp_valid),
      .host_rsp_rdata(report_host_rdata),
      .host_rsp_resp (report_host_resp),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .inject_arm    (inject_arm[1]),
      .inject_double (inject_double[1]),
      .store_wait    (store_wait[1]),
      .store_double  (store_double[1]),
      .store_target  (store_target[33:17]),
      .store_taken   (store_taken[1]),
      .ev_valid      (ev_valid[CH_REPORT]),
      .ev_ready      (ev_ready[CH_REPORT]),
      .ev_record     (ev_record[4*CH_REPORT+:4]),
      .ev_sev        (ev_sev[2*CH_REPORT+:2]),
      .ev_ierr       (ev_ierr[8*CH_REPORT+:8]),
      .ev_addr       (ev_addr[64*CH_REPORT+:64]),
      .ev_covered    (ev_covered[CH_REPORT]),
      .ev_lost       (report_ev_lost)
  );

  eld_table_state #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_state (
      .clk           (clk),
      .rst           (core_rst),
      .init_done     (state_init_done),
      .dba_rd_valid  (state_rd_valid),
      .dba_rd_ready  (state_rd_ready),
      .dba_rd_port   (state_rd_port),
      .dba_rd_index  (state_rd_index),
      .dba_rsp_valid (state_rsp_valid),
      .dba_rsp_data  (state_rsp_data),
      .dba_rsp_ue    (state_rsp_ue),
      .dba_wr_valid  (state_wr_valid),
      .dba_wr_ready  (state_wr_ready),
      .dba_wr_port   (state_wr_port),
      .dba_wr_index  (state_wr_index),
      .dba_wr_data   (state_wr_data),
      .host_req_valid(host_req_valid),
      .host_req_ready(state_host_ready),
      .host_req_write(host_req_write),
      .host_req_table(host_table_select),
      .host_req_port (host_req_port),
      .host_req_index(host_req_index),
      .host_req_word (host_req_word),
      .host_req_high (host_req_high),
      .host_req_wdata(host_req_wdata),
      .host_req_wstrb(host_req_wstrb),
      .host_rsp_valid(state_host_rsp_valid),
      .host_rsp_rdata(state_host_rdata),
      .host_rsp_resp (state_host_resp),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .inject_arm    (inject_arm[2]),
      .inject_double (inject_double[2]),
      .store_wait    (store_wait[2]),
      .store_double  (store_double[2]),
      .store_target  (store_target[50:34]),
      .store_taken   (store_taken[2]),
      .ev_valid      (ev_valid[CH_STATE]),
      .ev_ready      (ev_ready[CH_STATE]),
      .ev_record     (ev_record[4*CH_STATE+:4]),
      .ev_sev        (ev_sev[2*CH_STATE+:2]),
      .ev_ierr       (ev_ierr[8*CH_STATE+:8]),
      .ev_addr       (ev_addr[64*CH_STATE+:64]),
      .ev_covered    (ev_covered[CH_STATE]),
      .ev_lost       (state_ev_lost)
  );

  eld_table_onu #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_onu (
      .clk            (clk),
      .rst            (core_rst),
      .init_done      (onu_init_done),
      .dba_rd_valid   (onu_rd_valid),
      .dba_rd_ready   (onu_rd_ready),
      .dba_rd_port    (onu_rd_port),
      .dba_rd_onu     (onu_rd_index),
      .dba_rsp_valid  (onu_rsp_valid),
      .dba_rsp_data   (onu_rsp_data),
      .dba_rsp_ue     (onu_rsp_ue),
      .rmw_valid      (rmw_valid),
      .rmw_ready      (rmw_ready),
      .rmw_port       (rmw_port),
      .rmw_onu        (rmw_onu),
      .rmw_eqd        (rmw_eqd),
      .rmw_rsp_valid  (rmw_rsp_valid),
      .rmw_rsp_dropped(rmw_rsp_dropped),
      .host_req_valid (host_req_valid),
      .host_req_ready (onu_host_ready),
      .host_req_write (host_req_write),
      .host_req_table (host_table_select),
      .host_req_port  (host_req_port),
      .host_req_index (host_req_index),
      .host_req_word  (host_req_word),
      .host_req_wdata (host_req_wdata),
      .host_req_wstrb (host_req_wstrb),
      .host_rsp_valid (onu_host_rsp_valid),
      .host_rsp_rdata (onu_host_rdata),
      .host_rsp_resp  (onu_host_resp),
      .scrub_enable   (scrub_enable),
      .scrub_interval (scrub_interval),
      .inject_arm     (inject_arm[3]),
      .inject_double  (inject_double[3]),
      .store_wait     (store_wait[3]),
      .store_double   (store_double[3]),
      .store_target   (store_target[67:51]),
      .store_taken    (store_taken[3]),
      .ev_valid       (ev_valid[CH_ONU]),
      .ev_ready       (ev_ready[CH_ONU]),
      .ev_record      (ev_record[4*CH_ONU+:4]),
      .ev_sev         (ev_sev[2*CH_ONU+:2]),
      .ev_ierr        (ev_ierr[8*CH_ONU+:8]),
      .ev_addr        (ev_addr[64*CH_ONU+:64]),
      .ev_covered     (ev_covered[CH_ONU]),
      .ev_lost        (onu_ev_lost)
  );

  eld_table_hint #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_hint_table (
      .clk               (clk),
      .rst               (core_rst),
      .init_done         (hint_init_done),
      .dba_rd_valid      (hint_rd_valid),
      .dba_rd_ready      (hint_rd_ready),
      .dba_rd_port       (hint_rd_port),
      .dba_rd_index      (hint_rd_index),
      .dba_rd_slot       (hint_rd_slot),
      .dba_rsp_valid     (hint_rsp_valid),
      .dba_rsp_data      (hint_rsp_data),
      .dba_rsp_ue        (hint_rsp_ue),
      .hint_wr_valid     (hint_wr_valid),
      .hint_wr_ready     (hint_wr_ready),
      .hint_wr_port      (hint_wr_port),
      .hint_wr_index     (hint_wr_index),
      .hint_wr_slot      (hint_wr_slot),
      .hint_wr_data      (hint_wr_data),
      .hint_clear_pending(hint_clear_pending),
      .host_req_valid    (host_req_valid),
      .host_req_ready    (hint_host_ready),
      .host_req_write    (host_req_write),
      .host_req_table    (host_table_select),
      .host_req_port     (host_req_port),
      .host_req_index    (host_req_index),
      .host_req_word     (host_req_word),
      .host_req_wdata    (host_req_wdata),
      .host_req_wstrb    (host_req_wstrb),
      .host_rsp_valid    (hint_host_rsp_valid),
      .host_rsp_rdata    (hint_host_rdata),
      .host_rsp_resp     (hint_host_resp),
      .scrub_enable      (scrub_enable),
      .scrub_interval    (scrub_interval),
      .inject_arm        (inject_arm[4]),
      .inject_double     (inject_double[4]),
      .store_wait        (store_wait[4]),
      .store_double      (store_double[4]),
      .store_target      (store_target[84:68]),
      .store_taken       (store_taken[4]),
      .ev_valid          (ev_valid[CH_HINT]),
      .ev_ready          (ev_ready[CH_HINT]),
      .ev_record         (ev_record[4*CH_HINT+:4]),
      .ev_sev            (ev_sev[2*CH_HINT+:2]),
      .ev_ierr           (ev_ierr[8*CH_HINT+:8]),
      .ev_addr           (ev_addr[64*CH_HINT+:64]),
      .ev_covered        (ev_covered[CH_HINT]),
      .ev_lost           (hint_ev_lost)
  );

  // Hint admission
  eld_hint_admit #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_hint_admit (
      .clk               (clk),
      .rst               (core_rst),
      .init_done         (init_done),
      .s_axis_hint_tvalid(s_axis_hint_tvalid),
      .s_axis_hint_tready(s_axis_hint_tready),
      .s_axis_hint_tdata (s_axis_hint_tdata),
      .frame_tick        (frame_tick),
      .frame_number      (frame_number),
      .map_lead          (map_lead),
      .tick_advance      (tick_advance),
      .hint_frame        (hint_frame),
      .pass_hint_active  (pass_hint_active),
      .pass_hint_slot    (pass_hint_slot),
      .hint_clear_pending(hint_clear_pending),
      .hint_wr_valid     (hint_wr_valid),
      .hint_wr_ready     (hint_wr_ready),
      .hint_wr_port      (hint_wr_port),
      .hint_wr_index     (hint_wr_index),
      .hint_wr_slot      (hint_wr_slot),
      .hint_wr_data      (hint_wr_data),
      .hint_write_pending(hint_write_pending),
      .count_admitted    (hints_admitted),
      .count_late        (hints_late),
      .count_range       (hints_range)
  );

  // DBA engine and map builder
  wire                      map_frame_valid;
  wire                      map_frame_ready;
  wire [   `ELD_PORT_W-1:0] map_frame_port;
  wire [  `ELD_FRAME_W-1:0] map_frame_number;
  wire [               1:0] map_frame_lead;
  wire [               1:0] map_frame_window_kind;
  wire [    `ELD_ONU_W-1:0] map_frame_window_onu;
  wire [    `ELD_POS_W-1:0] map_frame_window_length;
  wire                      map_frame_window_continued;
  wire                      map_frame_window_rate;
  wire [    `ELD_POS_W-1:0] map_frame_usable_end;
  wire [    `ELD_POS_W-1:0] map_frame_quiet_start;
  wire [    `ELD_POS_W-1:0] map_frame_quiet_length;
  wire [               7:0] map_frame_guard;
  wire                      map_frame_withhold;
  wire                      map_grant_valid;
  wire                      map_grant_ready;
  wire [  `ELD_ALLOC_W-1:0] map_grant_alloc;
  wire [    `ELD_ONU_W-1:0] map_grant_onu;
  wire [   `ELD_RATE_W-1:0] map_grant_len;
  wire [               5:0] map_grant_preamble;
  wire [               1:0] map_grant_delim;
  wire [    `ELD_EQD_W-1:0] map_grant_eqd;
  wire                      map_grant_rate;
  wire                      map_grant_last;
  wire [`ELD_FRAME_W*P-1:0] barrier_frame;
  wire                      dba_grant_valid;
  wire                      dba_grant_ready;
  wire [  `ELD_ALLOC_W-1:0] dba_grant_alloc;
  wire [    `ELD_ONU_W-1:0] dba_grant_onu;
  wire [   `ELD_RATE_W-1:0] dba_grant_len;
  wire [               5:0] dba_grant_preamble;
  wire [               1:0] dba_grant_delim;
  wire [    `ELD_EQD_W-1:0] dba_grant_eqd;
  wire                      dba_grant_rate;
  wire                      dba_grant_last;
  localparam GRANT_W = `ELD_ALLOC_W + `ELD_ONU_W + `ELD_RATE_W + 6 + 2 + 1 + `ELD_EQD_W + 1;

  eld_dba #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dba (
      .clk                       (clk),
      .rst                       (core_rst),
      .frame_tick                (frame_tick),
      .pass_start                (pass_start),
      .frame_number              (frame_number),
      .map_lead                  (map_lead),
      .port_active               (port_active),
      .port_capacity             (port_capacity[P*`ELD_POS_W-1:0]),
      .port_guard                (port_guard[P*8-1:0]),
      .port_min_grant            (port_min_grant[P*`ELD_RATE_W-1:0]),
      .port_age_limit            (port_age_limit[P*`ELD_AGE_W-1:0]),
      .quiet_words               (quiet_words),
      .window_kind               (frame_window_kind[P*2-1:0]),
      .window_onu                (frame_window_onu[P*`ELD_ONU_W-1:0]),
      .window_length             (frame_window_length[P*`ELD_POS_W-1:0]),
      .window_rate               (frame_window_rate[P-1:0]),
      .barrier_frame             (barrier_frame),
      .sla_rd_valid              (sla_rd_valid),
      .sla_rd_ready              (sla_rd_ready),
      .sla_rd_port               (sla_rd_port),
      .sla_rd_index              (sla_rd_index),
      .sla_rsp_valid             (sla_rsp_valid),
      .sla_rsp_data              (sla_rsp_data),
      .sla_rsp_ue                (sla_rsp_ue),
      .rpt_rd_valid              (rpt_rd_valid),
      .rpt_rd_ready              (rpt_rd_ready),
      .rpt_rd_port               (rpt_rd_port),
      .rpt_rd_index              (rpt_rd_index),
      .rpt_rd_slot               (rpt_rd_slot),
      .rpt_rsp_valid             (rpt_rsp_valid),
      .rpt_rsp_data              (rpt_rsp_data),
      .rpt_rsp_ue                (rpt_rsp_ue),
      .state_rd_valid            (state_rd_valid),
      .state_rd_ready            (state_rd_ready),
      .state_rd_port             (state_rd_port),
      .state_rd_index            (state_rd_index),
      .state_rsp_valid           (state_rsp_valid),
      .state_rsp_data            (state_rsp_data),
      .state_rsp_ue              (state_rsp_ue),
      .state_wr_valid            (state_wr_valid),
      .state_wr_ready            (state_wr_ready),
      .state_wr_port             (state_wr_port),
      .state_wr_index            (state_wr_index),
      .state_wr_data             (state_wr_data),
      .onu_rd_valid              (onu_rd_valid),
      .onu_rd_ready              (onu_rd_ready),
      .onu_rd_port               (onu_rd_port),
      .onu_rd_index              (onu_rd_index),
      .onu_rsp_valid             (onu_rsp_valid),
      .onu_rsp_data              (onu_rsp_data),
      .onu_rsp_ue                (onu_rsp_ue),
      .hint_rd_valid             (hint_rd_valid),
      .hint_rd_ready             (hint_rd_ready),
      .hint_rd_port              (hint_rd_port),
      .hint_rd_index             (hint_rd_index),
      .hint_rd_slot              (hint_rd_slot),
      .hint_rsp_valid            (hint_rsp_valid),
      .hint_rsp_data             (hint_rsp_data),
      .hint_rsp_ue               (hint_rsp_ue),
      .hint_write_pending        (hint_write_pending),
      .hint_pass_enable          (tick_advance),
      .pass_hint_slot            (pass_hint_slot),
      .pass_hint_active          (pass_hint_active),
      .map_frame_valid           (map_frame_valid),
      .map_frame_ready           (map_frame_ready),
      .map_frame_port            (map_frame_port),
      .map_frame_number          (map_frame_number),
      .map_frame_lead            (map_frame_lead),
      .map_frame_window_kind     (map_frame_window_kind),
      .map_frame_window_onu      (map_frame_window_onu),
      .map_frame_window_length   (map_frame_window_length),
      .map_frame_window_continued(map_frame_window_continued),
      .map_frame_window_rate     (map_frame_window_rate),
      .map_frame_usable_end      (map_frame_usable_end),
      .map_frame_quiet_start     (map_frame_quiet_start),
      .map_frame_quiet_length    (map_frame_quiet_length),
      .map_frame_guard           (map_frame_guard),
      .map_frame_withhold        (map_frame_withhold),
      .map_grant_valid           (dba_grant_valid),
      .map_grant_ready           (dba_grant_ready),
      .map_grant_alloc           (dba_grant_alloc),
      .map_grant_onu             (dba_grant_onu),
      .map_grant_len             (dba_grant_len),
      .map_grant_preamble        (dba_grant_preamble),
      .map_grant_delim           (dba_grant_delim),
      .map_grant_rate            (dba_grant_rate),
      .map_grant_eqd             (dba_grant_eqd),
      .map_grant_last            (dba_grant_last),
      .pass_running              (pass_running),
      .port_hold                 (port_hold),
      .port_stale                (port_stale),
      .pass_cycles_last          (pass_cycles_last),
      .pass_cycles_max           (pass_cycles_max),
      .pass_count                (dba_passes),
      .overrun_count             (dba_overruns),
      .rotation                  (rotation),
      .hint_used_last            (hint_used_last),
      .hint_used_total           (hint_used_total),
      .hint_ignored              (hint_ignored),
      .ev_valid                  (ev_valid[CH_DBA]),
      .ev_ready                  (ev_ready[CH_DBA]),
      .ev_record                 (ev_record[4*CH_DBA+:4]),
      .ev_sev                    (ev_sev[2*CH_DBA+:2]),
      .ev_ierr                   (ev_ierr[8*CH_DBA+:8]),
      .ev_addr                   (ev_addr[64*CH_DBA+:64]),
      .ev_covered                (ev_covered[CH_DBA])
  );

  // Register the grants, so that the map builder's cost adders start from flops
  eld_reg_slice #(
      .WIDTH(GRANT_W)
  ) u_grant_slice (
      .clk(clk),
      .rst(core_rst),
      .s_valid(dba_grant_valid),
      .s_ready(dba_grant_ready),
      .s_data({
        dba_grant_alloc,
        dba_grant_onu,
        dba_grant_len,
        dba_grant_preamble,
        dba_grant_delim,
        dba_grant_rate,
        dba_grant_eqd,
        dba_grant_last
      }),
      .m_valid(map_grant_valid),
      .m_ready(map_grant_ready),
      .m_data({
        map_grant_alloc,
        map_grant_onu,
        map_grant_len,
        map_grant_preamble,
        map_grant_delim,
        map_grant_rate,
        map_grant_eqd,
        map_grant_last
      })
  );

  wire [P-1:0]    tl_valid;
  wire [P-1:0]    tl_ready;
  wire [`ELD_TL_W*P-1:0] tl_data;
  wire [P-1:0]    tl_skip;

  eld_map #(
      .NUM_PORTS(NUM_PORTS)
  ) u_map (
      .clk                    (clk),
      .rst                    (core_rst),
      .map_frame_valid        (map_frame_valid),
      .map_frame_ready        (map_frame_ready),
      .map_frame_port         (map_frame_port),
      .map_frame_number       (map_frame_number),
      .map_frame_lead         (map_frame_lead),
      .map_frame_win_kind     (map_frame_window_kind),
      .map_frame_win_onu      (map_frame_window_onu),
      .map_frame_win_len      (map_frame_window_length),
      .map_frame_win_continued(map_frame_window_continued),
      .map_frame_win_rate     (map_frame_window_rate),
      .map_frame_usable_end   (map_frame_usable_end),
      .map_frame_quiet_start  (map_frame_quiet_start),
      .map_frame_quiet_len    (map_frame_quiet_length),
      .map_frame_guard        (map_frame_guard),
      .map_frame_withhold     (map_frame_withhold),
      .map_grant_valid        (map_grant_valid),
      .map_grant_ready        (map_grant_ready),
      .map_grant_alloc        (map_grant_alloc),
      .map_grant_onu          (map_grant_onu),
      .map_grant_len          (map_grant_len),
      .map_grant_pre          (map_grant_preamble),
      .map_grant_delim        (map_grant_delim),
      .map_grant_rate         (map_grant_rate),
      .map_grant_eqd          (map_grant_eqd),
      .map_grant_last         (map_grant_last),
      .m_axis_map_tvalid      (m_axis_map_tvalid),
      .m_axis_map_tready      (m_axis_map_tready),
      .m_axis_map_tdata       (m_axis_map_tdata),
      .m_axis_map_tlast       (m_axis_map_tlast),
      .tl_valid               (tl_valid),
      .tl_ready               (tl_ready),
      .tl_data                (tl_data),
      .tl_skip                (tl_skip),
      .maps_sent              (maps_sent),
      .maps_withheld          (maps_withheld),
      .ev_valid               (ev_valid[CH_MAP]),
      .ev_ready               (ev_ready[CH_MAP]),
      .ev_record              (ev_record[4*CH_MAP+:4]),
      .ev_sev                 (ev_sev[2*CH_MAP+:2]),
      .ev_ierr                (ev_ierr[8*CH_MAP+:8]),
      .ev_addr                (ev_addr[64*CH_MAP+:64]),
      .ev_covered             (ev_covered[CH_MAP])
  );

  // Supervisor lanes
  wire [                P-1:0] rpt_valid;
  wire [                P-1:0] rpt_ready;
  wire [             32*P-1:0] rpt_word0;
  wire [             32*P-1:0] rpt_word1;
  wire [   `ELD_FRAME_W*P-1:0] rpt_frame;
  wire [  `ELD_GALLOC_W*P-1:0] rpt_galloc;
  wire [                P-1:0] rpt_missing;
  wire [                P-1:0] rpt_fec;
  wire [                P-1:0] rpt_rate;
  wire [                P-1:0] bnd_valid;
  wire [                P-1:0] bnd_ready;
  wire [   `ELD_FRAME_W*P-1:0] bnd_frame;
  wire [                P-1:0] pl_valid;
  wire [`ELD_PHY_DATA_W*P-1:0] pl_data;
  wire [                P-1:0] pl_rate;
  wire [                P-1:0] pl_poison;
  wire [  `ELD_GALLOC_W*P-1:0] pl_galloc;
  wire [                P-1:0] pl_first;
  wire [                P-1:0] pl_last;
  wire [                P-1:0] pl_close;
  wire [                P-1:0] drift_valid;
  wire [                P-1:0] drift_ready;
  wire [    `ELD_GONU_W*P-1:0] drift_onu;
  wire [              9*P-1:0] drift_offset;
  wire [     `ELD_EQD_W*P-1:0] drift_eqd;

  // Window responses
  wire [                P-1:0] lane_disc_valid;
  wire [             64*P-1:0] lane_disc_sn;
  wire [     `ELD_POS_W*P-1:0] lane_disc_xr;
  wire [   `ELD_FRAME_W*P-1:0] lane_disc_frame;
  wire [                P-1:0] lane_range_valid;
  wire [     `ELD_ONU_W*P-1:0] lane_range_onu;
  wire [     `ELD_POS_W*P-1:0] lane_range_xr;

  eld_sup #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_sup (
      .clk            (clk),
      .rst            (core_rst),
      .line_up        (line_up),
      .sup_tolerance  (sup_tolerance),
      .sup_margin     (sup_margin),
      .sup_release    (sup_release),
      .sup_filter     (sup_filter),
      .sup_rogue_count(sup_rogue_count),
      .port_active    (port_active),
      .line_valid     (line_valid),
      .line_entry     (line_entry),
      .s_tl_valid     (tl_valid),
      .s_tl_ready     (tl_ready),
      .s_tl_data      (tl_data),
      .s_tl_skip      (tl_skip),
      .m_rpt_valid    (rpt_valid),
      .m_rpt_ready    (rpt_ready),
      .m_rpt_word0    (rpt_word0),
      .m_rpt_word1    (rpt_word1),
      .m_rpt_frame    (rpt_frame),
      .m_rpt_galloc   (rpt_galloc),
      .m_rpt_missing  (rpt_missing),
      .m_rpt_fec      (rpt_fec),
      .m_rpt_rate     (rpt_rate),
      .m_bnd_valid    (bnd_valid),
      .m_bnd_ready    (bnd_ready),
      .m_bnd_frame    (bnd_frame),
      .m_pl_valid     (pl_valid),
      .m_pl_data      (pl_data),
      .m_pl_rate      (pl_rate),
      .m_pl_poison    (pl_poison),
      .m_pl_galloc    (pl_galloc),
      .m_pl_first     (pl_first),
      .m_pl_last      (pl_last),
      .m_pl_close     (pl_close),
      .m_drift_valid  (drift_valid),
      .m_drift_ready  (drift_ready),
      .m_drift_onu    (drift_onu),
      .m_drift_offset (drift_offset),
      .m_drift_eqd    (drift_eqd),
      .m_disc_valid   (lane_disc_valid),
      .m_disc_sn      (lane_disc_sn),
      .m_disc_xr      (lane_disc_xr),
      .m_disc_frame   (lane_disc_frame),
      .m_range_valid  (lane_range_valid),
      .m_range_onu    (lane_range_onu),
      .m_range_xr     (lane_range_xr),
      .m_ev_valid     (ev_valid[CH_LANE+:P]),
      .m_ev_ready     (ev_ready[CH_LANE+:P]),
      .m_ev_record    (ev_record[4*CH_LANE+:4*P]),
      .m_ev_sev       (ev_sev[2*CH_LANE+:2*P]),
      .m_ev_ierr      (ev_ierr[8*CH_LANE+:8*P]),
      .m_ev_addr      (ev_addr[64*CH_LANE+:64*P]),
      .m_ev_covered   (ev_covered[CH_LANE+:P]),
      .burst_count    (burst_count),
      .event_dropped  (lane_events_lost),
      .ranged_count   (ranging_ranged),
      .failed_count   (ranging_failed)
  );

  // Report ingest
  eld_ingest #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ingest (
      .clk              (clk),
      .rst              (core_rst),
      .s_rpt_valid      (rpt_valid),
      .s_rpt_ready      (rpt_ready),
      .s_rpt_word0      (rpt_word0),
      .s_rpt_word1      (rpt_word1),
      .s_rpt_frame      (rpt_frame),
      .s_rpt_galloc     (rpt_galloc),
      .s_rpt_missing    (rpt_missing),
      .s_rpt_fec        (rpt_fec),
      .s_rpt_rate       (rpt_rate),
      .s_bnd_valid      (bnd_valid),
      .s_bnd_ready      (bnd_ready),
      .s_bnd_frame      (bnd_frame),
      .occ_max          (port_occ_max[P*`ELD_OCC_W-1:0]),
      .occ_max25        (port_occ_max25[P*`ELD_OCC_W-1:0]),
      .line_up          (line_up),
      .frame_tick       (frame_tick),
      .frame_number     (frame_number),
      .m_wr_valid       (ing_wr_valid),
      .m_wr_ready       (ing_wr_ready),
      .m_wr_port        (ing_wr_port),
      .m_wr_index       (ing_wr_index),
      .m_wr_slot        (ing_wr_slot),
      .m_wr_data        (ing_wr_data),
      .m_ev_valid       (ev_valid[CH_INGEST]),
      .m_ev_ready       (ev_ready[CH_INGEST]),
      .m_ev_record      (ev_record[4*CH_INGEST+:4]),
      .m_ev_sev         (ev_sev[2*CH_INGEST+:2]),
      .m_ev_ierr        (ev_ierr[8*CH_INGEST+:8]),
      .m_ev_addr        (ev_addr[64*CH_INGEST+:64]),
      .m_ev_covered     (ev_covered[CH_INGEST]),
      .reports_written  (reports_written),
      .reports_discarded(reports_discarded),
      .barrier_frame    (barrier_frame)
  );

  // Ranging, discovery and drift tracking
  eld_rng #(
      .NUM_PORTS    (NUM_PORTS),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_rng (
      .clk           (clk),
      .rst           (core_rst),
      .eqd_target    (eqd_target),
      .s_disc_valid  (lane_disc_valid),
      .s_disc_sn     (lane_disc_sn),
      .s_disc_xr     (lane_disc_xr),
      .s_disc_frame  (lane_disc_frame),
      .s_range_valid (lane_range_valid),
      .s_range_onu   (lane_range_onu),
      .s_range_xr    (lane_range_xr),
      .s_drift_valid (drift_valid),
      .s_drift_ready (drift_ready),
      .s_drift_onu   (drift_onu),
      .s_drift_offset(drift_offset),
      .s_drift_eqd   (drift_eqd),
      .m_rmw_valid   (rmw_valid),
      .m_rmw_ready   (rmw_ready),
      .m_rmw_port    (rmw_port),
      .m_rmw_onu     (rmw_onu),
      .m_rmw_eqd     (rmw_eqd),
      .disc_valid    (disc_valid),
      .disc_sn       (disc_sn),
      .disc_port     (disc_port),
      .disc_position (disc_position),
      .disc_frame    (disc_frame),
      .disc_pop      (disc_pop),
      .disc_dropped  (disc_dropped),
      .drift_written (drift_written)
  );

  // Upstream payload
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8*P-1:0] buffer_level;
  /* verilator lint_on UNUSEDSIGNAL */

  eld_up_payload #(
      .NUM_PORTS(NUM_PORTS)
  ) u_payload (
      .clk             (clk),
      .rst             (core_rst),
      .s_pay_valid     (pl_valid),
      .s_pay_word      (pl_data),
      .s_pay_rate      (pl_rate),
      .s_pay_poison    (pl_poison),
      .s_pay_alloc     (pl_galloc),
      .s_pay_first     (pl_first),
      .s_pay_last      (pl_last),
      .s_pay_close     (pl_close),
      .m_axis_up_tvalid(m_axis_up_tvalid),
      .m_axis_up_tready(m_axis_up_tready),
      .m_axis_up_tdata (m_axis_up_tdata),
      .m_axis_up_tkeep (m_axis_up_tkeep),
      .m_axis_up_tlast (m_axis_up_tlast),
      .m_axis_up_tdest (m_axis_up_tdest),
      .m_axis_up_tid   (m_axis_up_tid),
      .m_axis_up_tuser (m_axis_up_tuser),
      .ev_valid        (ev_valid[CH_PAYLOAD+:P]),
      .ev_ready        (ev_ready[CH_PAYLOAD+:P]),
      .ev_record       (ev_record[4*CH_PAYLOAD+:4*P]),
      .ev_sev          (ev_sev[2*CH_PAYLOAD+:2*P]),
      .ev_ierr         (ev_ierr[8*CH_PAYLOAD+:8*P]),
      .ev_addr         (ev_addr[64*CH_PAYLOAD+:64*P]),
      .ev_covered      (ev_covered[CH_PAYLOAD+:P]),
      .packets_sent    (packets_sent),
      .packets_closed  (packets_closed),
      .buffer_level    (buffer_level)
  );

endmodule
