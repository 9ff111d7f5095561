// Burst supervisor lane

`include "eld_defs.vh"

module eld_sup_lane #(
    parameter PORT            = 0,
    parameter ONUS_PER_PORT   = 256,
    parameter ALLOCS_PER_PORT = 1024,
    parameter REPORT_DEPTH    = 4,
    // Shorter frames let a testbench run windows that cross the boundary quickly
    parameter FRAME_LENGTH    = `ELD_FRAME_WORDS
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         port_active,
    input  wire                         line_up,
    input  wire [                  3:0] sup_tolerance,
    input  wire [                  7:0] sup_margin,
    input  wire [                  7:0] sup_release,
    input  wire [                 11:0] sup_filter,
    input  wire [                  1:0] sup_rogue_count,
    input  wire                         line_valid,
    input  wire [`ELD_LINE_ENTRY_W-1:0] line_entry,
    input  wire                         s_tl_valid,
    output wire                         s_tl_ready,
    input  wire [        `ELD_TL_W-1:0] s_tl_data,
    output wire                         s_tl_skip,
    output wire                         m_rpt_valid,
    input  wire                         m_rpt_ready,
    output wire [                 31:0] m_rpt_word0,
    output wire [                 31:0] m_rpt_word1,
    output wire [     `ELD_FRAME_W-1:0] m_rpt_frame,
    output wire [    `ELD_GALLOC_W-1:0] m_rpt_galloc,
    output wire                         m_rpt_missing,
    output wire                         m_rpt_fec,
    output wire                         m_rpt_rate,
    output wire                         m_bnd_valid,
    input  wire                         m_bnd_ready,
    output wire [     `ELD_FRAME_W-1:0] m_bnd_frame,
    output wire                         m_pl_valid,
    output wire [  `ELD_PHY_DATA_W-1:0] m_pl_data,
    output wire                         m_pl_rate,
    output wire                         m_pl_poison,
    output wire [    `ELD_GALLOC_W-1:0] m_pl_galloc,
    output wire                         m_pl_first,
    output wire                         m_pl_last,
    output wire                         m_pl_close,
    output wire                         m_drift_valid,
    input  wire                         m_drift_ready,
    output wire [      `ELD_GONU_W-1:0] m_drift_onu,
    output wire [                  8:0] m_drift_offset,
    output wire [       `ELD_EQD_W-1:0] m_drift_eqd,
    output wire                         m_disc_valid,
    output wire [                 63:0] m_disc_sn,
    output wire [       `ELD_POS_W-1:0] m_disc_xr,
    output wire [     `ELD_FRAME_W-1:0] m_disc_frame,
    output wire                         m_range_valid,
    output wire [       `ELD_ONU_W-1:0] m_range_onu,
    output wire [       `ELD_POS_W-1:0] m_range_xr,
    output wire                         m_ev_valid,
    input  wire                         m_ev_ready,
    output wire [                  3:0] m_ev_record,
    output wire [                  1:0] m_ev_sev,
    output wire [                  7:0] m_ev_ierr,
    output wire [                 63:0] m_ev_addr,
    output wire                         m_ev_covered,
    output wire [                 31:0] burst_count,
    output wire [                 31:0] event_dropped,
    output wire [                 31:0] ranged_count,
    output wire [                 31:0] failed_count
);

  localparam [`ELD_POS_W-1:0] POS_MAX = {`ELD_POS_W{1'b1}};
  localparam [`ELD_FRAME_W-1:0] ONE_FRAME = 1;
  localparam integer ONU_MASK_VALUE = ONUS_PER_PORT - 1;
  localparam [`ELD_ONU_W-1:0] ONU_MASK = ONU_MASK_VALUE[`ELD_ONU_W-1:0];
  localparam [`ELD_PORT_W-1:0] PORT_INDEX = PORT[`ELD_PORT_W-1:0];
  localparam RPT_W = 1 + 32 + 32 + `ELD_FRAME_W + `ELD_GALLOC_W + 3;
  localparam RPT_COUNT_W = $clog2(REPORT_DEPTH + 1);
  localparam integer REPORT_ROOM_VALUE = REPORT_DEPTH - 1;
  localparam [RPT_COUNT_W-1:0] REPORT_ROOM = REPORT_ROOM_VALUE[RPT_COUNT_W-1:0];
  localparam EVENT_SOURCES = 7;
  localparam SOURCE_ROGUE = 0;
  localparam SOURCE_MISSING = 1;
  localparam SOURCE_CLASS = 2;
  localparam SOURCE_DROP = 3;
  localparam SOURCE_FEC = 4;
  localparam SOURCE_RANGING = 5;
  localparam SOURCE_LOST = 6;

  // Entry stage
  reg                          ent_valid_reg;
  // The burst-start and frame-start flags are used at capture only
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`ELD_LINE_ENTRY_W-1:0] ent_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       `ELD_POS_W-1:0] ent_pos_reg;
  reg  [     `ELD_FRAME_W-1:0] frame_count_reg;
  reg  [     `ELD_FRAME_W-1:0] port_frame_reg;
  reg                          begun_reg;
  reg                          line_up_reg;
  wire [     `ELD_FRAME_W-1:0] frame_count_next;
  wire                         in_boundary;
  wire                         in_frame_start;
  wire                         ent_live;
  wire                         ent_boundary;
  wire                         line_fall;

  // Record and allocation queue heads
  wire                         rec_valid;
  wire                         rec_ready;
  wire                         rec_header;
  wire                         rec_window;
  wire                         rec_burst;
  wire                         rec_quiet;
  wire                         rec_end;
  wire [     `ELD_FRAME_W-1:0] rec_frame;
  wire [                  1:0] rec_window_kind;
  wire                         rec_withheld;
  wire                         rec_continued;
  wire [       `ELD_ONU_W-1:0] rec_onu;
  wire [       `ELD_EQD_W-1:0] rec_eqd;
  wire [         `ELD_POS_W:0] rec_start;
  wire [         `ELD_POS_W:0] rec_limit;
  wire [       `ELD_POS_W-1:0] rec_delim;
  wire [         `ELD_POS_W:0] rec_search_low;
  wire [         `ELD_POS_W:0] rec_search_high;
  wire [         `ELD_POS_W:0] rec_free;
  wire [         `ELD_POS_W:0] rec_close;
  wire                         rec_close_valid;
  wire                         rec_rate;
  wire                         alc_valid;
  wire                         alc_ready;
  wire [     `ELD_ALLOC_W-1:0] alc_alloc;
  wire [         `ELD_POS_W:0] alc_span;
  wire                         alc_last;

  // Tracker to parser
  // Only the lane checker reads the parser's idle flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         parse_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         parse_drain_ready;
  wire                         hand_walk;
  wire                         hand_drain;
  wire [                  8:0] hand_offset;
  wire                         hand_overlap;
  wire [       `ELD_POS_W-1:0] hand_delim;
  wire [       `ELD_ONU_W-1:0] hand_onu;
  wire [       `ELD_EQD_W-1:0] hand_eqd;
  wire                         hand_rate;
  wire                         hand_received;
  wire [     `ELD_FRAME_W-1:0] check_frame;
  wire                         missing_valid;
  wire                         monitor_active;
  wire                         monitored;
  wire                         mark_hold;
  wire                         run_start;
  wire [     `ELD_FRAME_W-1:0] run_frame;
  wire                         run_continued;
  wire                         header_take;
  wire [     `ELD_FRAME_W-1:0] header_frame_taken;
  wire                         wrec_valid;
  wire                         wrec_checked;
  wire                         wrec_withheld;
  wire [     `ELD_FRAME_W-1:0] wrec_frame;
  wire [                  1:0] wrec_kind;
  wire [       `ELD_ONU_W-1:0] wrec_onu;
  wire                         wrec_continued;
  wire [         `ELD_POS_W:0] wrec_limit;
  wire                         wrec_rate;
  wire                         outcome_valid;
  wire [                  7:0] outcome_ierr;
  wire [                 63:0] outcome_addr;
  wire                         lost_valid;
  wire [                 63:0] lost_addr;
  wire                         fall_valid;
  wire [     `ELD_FRAME_W-1:0] fall_frame;

  // Entry queue to parser
  wire                         parse_drain_open;
  wire                         entry_hold;
  wire                         entry_empty;
  wire                         entry_overflow;
  wire                         parse_fall;
  wire                         parse_live;
  wire [       `ELD_POS_W-1:0] parse_pos;
  wire [  `ELD_PHY_DATA_W-1:0] parse_data;
  wire                         parse_word_valid;
  wire                         parse_delim;
  wire                         parse_fec_valid;
  wire [  `ELD_FEC_CORR_W-1:0] parse_fec_corrected;
  wire                         parse_fec_uncorrectable;
  wire                         parse_walk;
  wire                         parse_drain;
  wire [                  8:0] parse_offset;
  wire                         parse_overlap;
  wire [       `ELD_POS_W-1:0] parse_hand_delim;
  wire [       `ELD_ONU_W-1:0] parse_onu;
  wire [       `ELD_EQD_W-1:0] parse_eqd;
  wire                         parse_rate;
  wire                         parse_received;
  wire [     `ELD_FRAME_W-1:0] parse_frame;

  // Parser outputs
  wire                         rpt_valid;
  wire                         rpt_ready;
  wire                         rpt_can_wait;
  wire [                 31:0] rpt_word0;
  wire [                 31:0] rpt_word1;
  wire [     `ELD_FRAME_W-1:0] rpt_frame;
  wire [    `ELD_GALLOC_W-1:0] rpt_galloc;
  wire                         rpt_missing;
  wire                         rpt_fec;
  wire                         rpt_rate;
  wire                         rpt_drop;
  wire                         class_valid;
  wire [                  7:0] class_ierr;
  wire [                 63:0] class_addr;
  wire                         fec_event_valid;
  wire [                 63:0] fec_event_addr;
  wire                         drift_valid;
  wire [      `ELD_GONU_W-1:0] drift_onu;
  wire [                  8:0] drift_offset;
  wire [       `ELD_EQD_W-1:0] drift_eqd;
  wire                         on_time;
  wire                         rogue_valid;
  wire [                 63:0] rogue_addr;

  // Report queue
  wire                         boundary_push;
  reg                          cut_decide_reg;
  reg                          cut_pending_reg;
  reg  [     `ELD_FRAME_W-1:0] cut_frame_reg;
  wire                         cut_due;
  wire                         cut_push;
  wire                         report_push;
  wire                         report_drop;
  wire                         queue_s_ready;
  wire [            RPT_W-1:0] queue_s_data;
  wire                         queue_m_valid;
  wire                         queue_m_ready;
  wire [            RPT_W-1:0] queue_m_data;
  wire [      RPT_COUNT_W-1:0] queue_count;
  wire                         queue_is_boundary;
  wire [                 63:0] missing_addr;
  wire [    EVENT_SOURCES-1:0] event_valid;
  wire [  2*EVENT_SOURCES-1:0] event_sev;
  wire [  8*EVENT_SOURCES-1:0] event_ierr;
  wire [ 64*EVENT_SOURCES-1:0] event_addr;

  // Drift holding and counters
  reg                          drift_valid_reg;
  reg  [      `ELD_GONU_W-1:0] drift_onu_reg;
  reg  [                  8:0] drift_offset_reg;
  reg  [       `ELD_EQD_W-1:0] drift_eqd_reg;
  reg  [                 31:0] burst_count_reg;
  reg                          on_time_reg;
  wire                         drift_load;

  // Count frames and positions from the entry flags
  assign in_boundary = line_entry[`ELD_LINE_BOUNDARY];
  assign in_frame_start = line_entry[`ELD_LINE_FRAME_START];
  assign frame_count_next = in_frame_start ? frame_count_reg + ONE_FRAME : frame_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      ent_valid_reg <= 1'b0;
      ent_pos_reg <= POS_MAX;
      frame_count_reg <= {`ELD_FRAME_W{1'b1}};
      port_frame_reg <= {`ELD_FRAME_W{1'b1}};
      begun_reg <= 1'b0;
      line_up_reg <= 1'b0;
    end else begin
      ent_valid_reg <= line_valid;
      line_up_reg   <= line_up;
      if (line_valid) begin
        frame_count_reg <= frame_count_next;
        if (in_boundary) begin
          ent_pos_reg <= {`ELD_POS_W{1'b0}};
          port_frame_reg <= frame_count_next;
          begun_reg <= 1'b1;
        end else if (ent_pos_reg != POS_MAX) begin
          ent_pos_reg <= ent_pos_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (line_valid) begin
      ent_reg <= line_entry;
    end
  end

  assign line_fall = line_up_reg && !line_up;
  assign ent_live = ent_valid_reg && line_up;
  assign ent_boundary = ent_reg[`ELD_LINE_BOUNDARY];

  // Timeline records
  eld_sup_timeline u_timeline (
      .clk              (clk),
      .rst              (rst),
      .sup_margin       (sup_margin),
      .sup_release      (sup_release),
      .s_tl_valid       (s_tl_valid),
      .s_tl_ready       (s_tl_ready),
      .s_tl_data        (s_tl_data),
      .s_tl_skip        (s_tl_skip),
      .line_fall        (line_fall),
      .ent_frame        (frame_count_reg),
      .fall_valid       (fall_valid),
      .fall_frame       (fall_frame),
      .m_rec_valid      (rec_valid),
      .m_rec_ready      (rec_ready),
      .m_rec_header     (rec_header),
      .m_rec_window     (rec_window),
      .m_rec_burst      (rec_burst),
      .m_rec_quiet      (rec_quiet),
      .m_rec_end        (rec_end),
      .m_rec_frame      (rec_frame),
      .m_rec_window_kind(rec_window_kind),
      .m_rec_withheld   (rec_withheld),
      .m_rec_continued  (rec_continued),
      .m_rec_onu        (rec_onu),
      .m_rec_eqd        (rec_eqd),
      .m_rec_start      (rec_start),
      .m_rec_limit      (rec_limit),
      .m_rec_delim      (rec_delim),
      .m_rec_search_low (rec_search_low),
      .m_rec_search_high(rec_search_high),
      .m_rec_free       (rec_free),
      .m_rec_close      (rec_close),
      .m_rec_close_valid(rec_close_valid),
      .m_rec_rate       (rec_rate),
      .m_alc_valid      (alc_valid),
      .m_alc_ready      (alc_ready),
      .m_alc_alloc      (alc_alloc),
      .m_alc_span       (alc_span),
      .m_alc_last       (alc_last)
  );

  // Frame following, search and window responses
  eld_sup_track u_track (
      .clk               (clk),
      .rst               (rst),
      .port_active       (port_active),
      .line_up           (line_up),
      .line_fall         (line_fall),
      .ent_live          (ent_live),
      .ent_boundary      (ent_boundary),
      .ent_pos           (ent_pos_reg),
      .ent_frame         (frame_count_reg),
      .ent_port_frame    (port_frame_reg),
      .ent_begun         (begun_reg),
      .ent_signal        (ent_reg[`ELD_LINE_SIGNAL]),
      .ent_delim         (ent_reg[`ELD_LINE_DELIM]),
      .ent_rate          (ent_reg[`ELD_LINE_RATE]),
      .s_rec_valid       (rec_valid),
      .s_rec_ready       (rec_ready),
      .s_rec_header      (rec_header),
      .s_rec_window      (rec_window),
      .s_rec_burst       (rec_burst),
      .s_rec_quiet       (rec_quiet),
      .s_rec_end         (rec_end),
      .s_rec_frame       (rec_frame),
      .s_rec_window_kind (rec_window_kind),
      .s_rec_withheld    (rec_withheld),
      .s_rec_continued   (rec_continued),
      .s_rec_onu         (rec_onu),
      .s_rec_eqd         (rec_eqd),
      .s_rec_start       (rec_start),
      .s_rec_limit       (rec_limit),
      .s_rec_delim       (rec_delim),
      .s_rec_search_low  (rec_search_low),
      .s_rec_search_high (rec_search_high),
      .s_rec_free        (rec_free),
      .s_rec_close       (rec_close),
      .s_rec_close_valid (rec_close_valid),
      .s_rec_rate        (rec_rate),
      .parse_drain_ready (parse_drain_ready),
      .hand_walk         (hand_walk),
      .hand_drain        (hand_drain),
      .hand_offset       (hand_offset),
      .hand_overlap      (hand_overlap),
      .hand_delim        (hand_delim),
      .hand_onu          (hand_onu),
      .hand_eqd          (hand_eqd),
      .hand_rate         (hand_rate),
      .hand_received     (hand_received),
      .frame             (check_frame),
      .missing_valid     (missing_valid),
      .monitor_active    (monitor_active),
      .monitored         (monitored),
      .mark_hold         (mark_hold),
      .run_start         (run_start),
      .run_frame         (run_frame),
      .run_continued     (run_continued),
      .header_take       (header_take),
      .header_frame_taken(header_frame_taken),
      .wrec_valid        (wrec_valid),
      .wrec_checked      (wrec_checked),
      .wrec_withheld     (wrec_withheld),
      .wrec_kind         (wrec_kind),
      .wrec_onu          (wrec_onu),
      .wrec_continued    (wrec_continued),
      .wrec_limit        (wrec_limit),
      .wrec_rate         (wrec_rate),
      .wrec_frame        (wrec_frame),
      .fall_valid        (fall_valid),
      .fall_frame        (fall_frame)
  );

  // Window responses and ranging outcomes
  eld_sup_window #(
      .PORT         (PORT),
      .ONUS_PER_PORT(ONUS_PER_PORT),
      .FRAME_LENGTH (FRAME_LENGTH)
  ) u_window (
      .clk               (clk),
      .rst               (rst),
      .line_fall         (line_fall),
      .ent_live          (ent_live),
      .ent_boundary      (ent_boundary),
      .ent_pos           (ent_pos_reg),
      .ent_delim         (ent_reg[`ELD_LINE_DELIM]),
      .ent_word_valid    (ent_reg[`ELD_LINE_VALID]),
      .ent_data          (ent_reg[`ELD_LINE_DATA_LSB+:64]),
      .ent_rate          (ent_reg[`ELD_LINE_RATE]),
      .monitor_active    (monitor_active),
      .run_start         (run_start),
      .run_frame         (run_frame),
      .run_continued     (run_continued),
      .header_take       (header_take),
      .header_frame_taken(header_frame_taken),
      .wrec_valid        (wrec_valid),
      .wrec_checked      (wrec_checked),
      .wrec_withheld     (wrec_withheld),
      .wrec_frame        (wrec_frame),
      .wrec_kind         (wrec_kind),
      .wrec_onu          (wrec_onu),
      .wrec_continued    (wrec_continued),
      .wrec_limit        (wrec_limit),
      .wrec_rate         (wrec_rate),
      .m_disc_valid      (m_disc_valid),
      .m_disc_sn         (m_disc_sn),
      .m_disc_xr         (m_disc_xr),
      .m_disc_frame      (m_disc_frame),
      .m_range_valid     (m_range_valid),
      .m_range_onu       (m_range_onu),
      .m_range_xr        (m_range_xr),
      .outcome_valid     (outcome_valid),
      .outcome_ierr      (outcome_ierr),
      .outcome_addr      (outcome_addr),
      .lost_valid        (lost_valid),
      .lost_addr         (lost_addr),
      .ranged_count      (ranged_count),
      .failed_count      (failed_count)
  );

  // Hold the line for a walk that waits behind a drain. A hand in a search
  // comes with an entry and is queued with it, and the tracker hands any other
  // drain only with the queue empty, so the parser takes every hand in line
  // order. An entry that finds no room to wait ends the waiting walk instead.
  eld_sup_entry_queue u_entry_queue (
      .clk                (clk),
      .rst                (rst),
      .hold               (entry_hold),
      .s_fall             (line_fall),
      .s_live             (ent_live),
      .s_pos              (ent_pos_reg),
      .s_data             (ent_reg[`ELD_LINE_DATA_LSB+:`ELD_PHY_DATA_W]),
      .s_word_valid       (ent_reg[`ELD_LINE_VALID]),
      .s_delim            (ent_reg[`ELD_LINE_DELIM]),
      .s_fec_valid        (ent_reg[`ELD_LINE_FEC_VALID]),
      .s_fec_corrected    (ent_reg[`ELD_LINE_FEC_CORR_LSB+:`ELD_FEC_CORR_W]),
      .s_fec_uncorrectable(ent_reg[`ELD_LINE_FEC_UNCORR]),
      .s_walk             (hand_walk),
      .s_drain            (hand_drain),
      .s_offset           (hand_offset),
      .s_overlap          (hand_overlap),
      .s_hand_delim       (hand_delim),
      .s_onu              (hand_onu),
      .s_eqd              (hand_eqd),
      .s_rate             (hand_rate),
      .s_received         (hand_received),
      .s_frame            (check_frame),
      .m_fall             (parse_fall),
      .m_live             (parse_live),
      .m_pos              (parse_pos),
      .m_data             (parse_data),
      .m_word_valid       (parse_word_valid),
      .m_delim            (parse_delim),
      .m_fec_valid        (parse_fec_valid),
      .m_fec_corrected    (parse_fec_corrected),
      .m_fec_uncorrectable(parse_fec_uncorrectable),
      .m_walk             (parse_walk),
      .m_drain            (parse_drain),
      .m_offset           (parse_offset),
      .m_overlap          (parse_overlap),
      .m_hand_delim       (parse_hand_delim),
      .m_onu              (parse_onu),
      .m_eqd              (parse_eqd),
      .m_rate             (parse_rate),
      .m_received         (parse_received),
      .m_frame            (parse_frame),
      .empty              (entry_empty),
      .overflow           (entry_overflow)
  );

  assign parse_drain_ready = parse_drain_open && entry_empty;

  // Burst walk
  eld_sup_parse #(
      .PORT           (PORT),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_parse (
      .clk                  (clk),
      .rst                  (rst),
      .sup_tolerance        (sup_tolerance),
      .line_fall            (parse_fall),
      .ent_live             (parse_live),
      .ent_pos              (parse_pos),
      .ent_data             (parse_data),
      .ent_word_valid       (parse_word_valid),
      .ent_delim            (parse_delim),
      .ent_fec_valid        (parse_fec_valid),
      .ent_fec_corrected    (parse_fec_corrected),
      .ent_fec_uncorrectable(parse_fec_uncorrectable),
      .hand_walk            (parse_walk),
      .hand_drain           (parse_drain),
      .hand_offset          (parse_offset),
      .hand_overlap         (parse_overlap),
      .hand_delim           (parse_hand_delim),
      .hand_onu             (parse_onu),
      .hand_eqd             (parse_eqd),
      .hand_rate            (parse_rate),
      .hand_received        (parse_received),
      .hand_frame           (parse_frame),
      .alc_valid            (alc_valid),
      .alc_ready            (alc_ready),
      .alc_alloc            (alc_alloc),
      .alc_span             (alc_span),
      .alc_last             (alc_last),
      .entry_overflow       (entry_overflow),
      .idle                 (parse_idle),
      .drain_ready          (parse_drain_open),
      .entry_hold           (entry_hold),
      .rpt_valid            (rpt_valid),
      .rpt_ready            (rpt_ready),
      .rpt_can_wait         (rpt_can_wait),
      .rpt_word0            (rpt_word0),
      .rpt_word1            (rpt_word1),
      .rpt_frame            (rpt_frame),
      .rpt_galloc           (rpt_galloc),
      .rpt_missing          (rpt_missing),
      .rpt_fec              (rpt_fec),
      .rpt_rate             (rpt_rate),
      .rpt_drop             (rpt_drop),
      .pl_valid             (m_pl_valid),
      .pl_data              (m_pl_data),
      .pl_rate              (m_pl_rate),
      .pl_poison            (m_pl_poison),
      .pl_galloc            (m_pl_galloc),
      .pl_first             (m_pl_first),
      .pl_last              (m_pl_last),
      .pl_close             (m_pl_close),
      .class_valid          (class_valid),
      .class_ierr           (class_ierr),
      .class_addr           (class_addr),
      .fec_event_valid      (fec_event_valid),
      .fec_event_addr       (fec_event_addr),
      .drift_valid          (drift_valid),
      .drift_onu            (drift_onu),
      .drift_offset         (drift_offset),
      .drift_eqd            (drift_eqd),
      .on_time              (on_time)
  );

  // Rogue energy
  eld_sup_rogue u_rogue (
      .clk            (clk),
      .rst            (rst),
      .sup_filter     (sup_filter),
      .sup_rogue_count(sup_rogue_count),
      .line_fall      (line_fall),
      .ent_live       (ent_live),
      .ent_boundary   (ent_boundary),
      .ent_pos        (ent_pos_reg),
      .ent_signal     (ent_reg[`ELD_LINE_SIGNAL]),
      .monitor_active (monitor_active),
      .monitored      (monitored),
      .mark_hold      (mark_hold),
      .frame          (check_frame[15:0]),
      .rogue_valid    (rogue_valid),
      .rogue_addr     (rogue_addr)
  );

  // Close a frame that a line reset cut before the port's boundary. The DBA
  // waits for that boundary, so a marker for the frame takes its place in the
  // queue. Reports made after the fall are missing and never written. Decide
  // the cut a cycle after the fall, because an entry can still arrive in the
  // fall cycle, and none in the next. The marker then waits for room past the
  // line's return, because a reset of one cycle leaves no cycle with the line
  // down, and for the entry queue to empty, so the cut walk's report goes
  // first. A boundary that comes first is of a later frame and stands for the
  // marker, which is then dropped.
  always @(posedge clk) begin
    if (rst) begin
      cut_decide_reg  <= 1'b0;
      cut_pending_reg <= 1'b0;
    end else begin
      cut_decide_reg <= line_fall;
      if (cut_decide_reg) begin
        cut_pending_reg <= (port_frame_reg != frame_count_reg);
      end else if (cut_push || boundary_push) begin
        cut_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cut_decide_reg) begin
      cut_frame_reg <= frame_count_reg;
    end
  end

  assign cut_due = cut_pending_reg && !cut_decide_reg && entry_empty;
  assign cut_push = cut_due && !boundary_push && queue_s_ready && (queue_count < REPORT_ROOM);

  // Queue reports and boundaries in arrival order, keeping one slot for a boundary
  assign boundary_push = ent_valid_reg && ent_boundary;
  assign rpt_ready = !boundary_push && !cut_push && queue_s_ready && (queue_count < REPORT_ROOM);
  assign report_push = rpt_valid && rpt_ready;

  // Drop a report that cannot wait for room, and each report of a walk that the
  // entry queue's overflow ended, with an error
  assign report_drop = (rpt_valid && !rpt_ready && !rpt_can_wait) || rpt_drop;
  assign queue_s_data = boundary_push
      ? {1'b1, 64'd0, port_frame_reg, {`ELD_GALLOC_W{1'b0}}, 3'b000}
      : cut_push
      ? {1'b1, 64'd0, cut_frame_reg, {`ELD_GALLOC_W{1'b0}}, 3'b000}
      : {1'b0, rpt_word0, rpt_word1, rpt_frame, rpt_galloc, rpt_missing, rpt_fec, rpt_rate};

  eld_fifo #(
      .WIDTH(RPT_W),
      .DEPTH(REPORT_DEPTH)
  ) u_report_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(boundary_push || cut_push || report_push),
      .s_ready(queue_s_ready),
      .s_data (queue_s_data),
      .m_valid(queue_m_valid),
      .m_ready(queue_m_ready),
      .m_data (queue_m_data),
      .count  (queue_count)
  );

  assign queue_is_boundary = queue_m_data[RPT_W-1];
  assign m_rpt_valid = queue_m_valid && !queue_is_boundary;
  assign m_bnd_valid = queue_m_valid && queue_is_boundary;
  assign queue_m_ready = queue_is_boundary ? m_bnd_ready : m_rpt_ready;
  assign {m_rpt_word0, m_rpt_word1, m_rpt_frame, m_rpt_galloc, m_rpt_missing, m_rpt_fec, m_rpt_rate} =
      queue_m_data[RPT_W-2:0];
  assign m_bnd_frame = m_rpt_frame;

  // Hold one drift sample. Drift tracking holds a lane off for at most one cycle and
  // bursts end at least 31 cycles apart, so a sample never finds the last one waiting.
  assign drift_load = !drift_valid_reg || m_drift_ready;

  always @(posedge clk) begin
    if (rst) begin
      drift_valid_reg <= 1'b0;
    end else if (drift_load) begin
      drift_valid_reg <= drift_valid;
    end
  end

  always @(posedge clk) begin
    if (drift_load && drift_valid) begin
      drift_onu_reg <= drift_onu;
      drift_offset_reg <= drift_offset;
      drift_eqd_reg <= drift_eqd;
    end
  end

  assign m_drift_valid = drift_valid_reg;
  assign m_drift_onu = drift_onu_reg;
  assign m_drift_offset = drift_offset_reg;
  assign m_drift_eqd = drift_eqd_reg;

  // Count on-time bursts a cycle late, to keep the class logic out of the counter's carry
  always @(posedge clk) begin
    if (rst) begin
      on_time_reg <= 1'b0;
    end else begin
      on_time_reg <= on_time;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      burst_count_reg <= 32'd0;
    end else if (on_time_reg) begin
      burst_count_reg <= burst_count_reg + 32'd1;
    end
  end

  assign burst_count = burst_count_reg;

  // Error events, rogue first
  assign missing_addr = {check_frame[15:0], hand_delim, 21'd0, PORT_INDEX, hand_onu & ONU_MASK};
  assign event_valid = {
    lost_valid, outcome_valid, fec_event_valid, report_drop, class_valid, missing_valid, rogue_valid
  };
  assign event_sev[SOURCE_ROGUE*2+:2] = `ELD_SEV_CI;
  assign event_sev[SOURCE_MISSING*2+:2] = `ELD_SEV_CE;
  assign event_sev[SOURCE_CLASS*2+:2] = `ELD_SEV_CE;
  assign event_sev[SOURCE_DROP*2+:2] = `ELD_SEV_UE;
  assign event_sev[SOURCE_FEC*2+:2] = `ELD_SEV_CE;
  assign event_sev[SOURCE_RANGING*2+:2] = `ELD_SEV_CE;
  assign event_sev[SOURCE_LOST*2+:2] = `ELD_SEV_CE;
  assign event_ierr[SOURCE_ROGUE*8+:8] = `ELD_IERR_ROGUE;
  assign event_ierr[SOURCE_MISSING*8+:8] = `ELD_IERR_MISSING;
  assign event_ierr[SOURCE_CLASS*8+:8] = class_ierr;
  assign event_ierr[SOURCE_DROP*8+:8] = `ELD_IERR_RPT_DROPPED;
  assign event_ierr[SOURCE_FEC*8+:8] = `ELD_IERR_FEC_CORRECTED;
  assign event_ierr[SOURCE_RANGING*8+:8] = outcome_ierr;
  assign event_ierr[SOURCE_LOST*8+:8] = `ELD_IERR_RNG_LOST;
  assign event_addr = {
    lost_addr,
    outcome_addr,
    fec_event_addr,
    {51'd0, rpt_galloc},
    class_addr,
    missing_addr,
    rogue_addr
  };

  eld_sup_events #(
      .RECORD (PORT),
      .SOURCES(EVENT_SOURCES)
  ) u_events (
      .clk         (clk),
      .rst         (rst),
      .src_valid   (event_valid),
      .src_sev     (event_sev),
      .src_ierr    (event_ierr),
      .src_addr    (event_addr),
      .m_ev_valid  (m_ev_valid),
      .m_ev_ready  (m_ev_ready),
      .m_ev_record (m_ev_record),
      .m_ev_sev    (m_ev_sev),
      .m_ev_ierr   (m_ev_ierr),
      .m_ev_addr   (m_ev_addr),
      .m_ev_covered(m_ev_covered),
      .dropped     (event_dropped)
  );

endmodule
