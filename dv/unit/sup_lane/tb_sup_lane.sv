// Supervisor lane testbench

`include "eld_defs.vh"

module tb_sup_lane #(
    // Run only the cut walks of long bursts
    parameter bit CUT_BURST   = 1'b0,
    // Run only the walks that wait behind a drain with no pause in the line
    parameter bit PEND_PROBE  = 1'b0,
    // A frame of 12,000 words holds a burst of 500 allocations
    parameter int FRAME_WORDS = 3000
);

  localparam int PORT = 3;
  localparam int OFFSET = 5;

  // The shortest line reset of the specification, 16 line cycles, lasts 24.7 core
  // cycles (16 x 480 / 311.04). Resets of 24 or more core cycles must leave the next
  // frame's header and first record at the tracker before its boundary.
  localparam int MIN_RESET_CYCLES = 24;

  // Payload channel item kinds
  localparam int PL_WORD = 0;
  localparam int PL_CLOSE = 1;

  // Burst and frame plans
  class burst_t;
    int onu;
    int pre;
    int m;
    int dcode;
    int eqd;
    int s;
    int x;
    int e;
    int alloc_id[$];
    int alloc_start[$];
    int alloc_len[$];
    int offset;
    bit absent;
    int trunc_at;
    int delim2_at;
    int signal_to;
    int release_words;
    int uncorr_at;
    int codeword;
    int intent;
    bit rate;
    bit rx_rate;
    bit overflow;
  endclass

  class response_t;
    int delim;
    bit rate;
    bit wrong_rate;
    int words [$];
  endclass

  class frame_t;
    int number;
    bit stale;
    bit never;
    int cut;
    int down;
    int settle;
    int window_kind;
    int window_onu;
    int window_len;
    bit window_rate;
    bit window_cont;
    bit withheld;
    int quiet_start;
    int quiet_len;
    burst_t bursts[$];
    response_t responses[$];
    int energy_from[$];
    int energy_to[$];
    bit checked;
    bit marked;
    int declared_at;
    int dense_from;
    int dense_to;
    int pause_at;
    int pause_cycles;
    bit hold_reports;
    int release_at;
    logic [`ELD_LINE_ENTRY_W-1:0] entries[];
  endclass

  typedef struct {
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] frame;
    logic [12:0] galloc;
    bit          missing;
    bit          fec;
    bit          rate;
    bit          boundary;
  } report_item_t;

  typedef struct {
    int          kind;
    logic [79:0] data;
    bit          rate;
    bit          poison;
    logic [12:0] galloc;
    bit          first;
    bit          last;
  } payload_item_t;

  typedef struct {
    logic [10:0] onu;
    logic [8:0]  offset;
    logic [17:0] eqd;
  } drift_item_t;

  typedef struct {
    logic [63:0] sn;
    logic [15:0] xr;
    logic [31:0] frame;
  } disc_item_t;

  typedef struct {
    logic [7:0]  onu;
    logic [15:0] xr;
  } range_item_t;

  logic                         clk;
  logic                         rst;
  logic                         port_active;
  logic                         line_up;
  logic [                  3:0] sup_tolerance;
  logic [                  7:0] sup_margin;
  logic [                  7:0] sup_release;
  logic [                 11:0] sup_filter;
  logic [                  1:0] sup_rogue_count;
  logic                         line_valid;
  logic [`ELD_LINE_ENTRY_W-1:0] line_entry;
  logic                         tl_in_valid;
  logic                         tl_in_ready;
  logic [        `ELD_TL_W-1:0] tl_in_data;
  logic                         tl_in_header;
  logic                         s_tl_valid;
  logic                         s_tl_ready;
  logic [        `ELD_TL_W-1:0] s_tl_data;
  logic                         s_tl_skip;
  logic [                 12:0] tl_count;
  logic                         m_rpt_valid;
  logic                         m_rpt_ready;
  logic [                 31:0] m_rpt_word0;
  logic [                 31:0] m_rpt_word1;
  logic [                 31:0] m_rpt_frame;
  logic [                 12:0] m_rpt_galloc;
  logic                         m_rpt_missing;
  logic                         m_rpt_fec;
  logic                         m_rpt_rate;
  logic                         m_bnd_valid;
  logic                         m_bnd_ready;
  logic [                 31:0] m_bnd_frame;
  logic                         m_pl_valid;
  logic [                 79:0] m_pl_data;
  logic                         m_pl_rate;
  logic                         m_pl_poison;
  logic [                 12:0] m_pl_galloc;
  logic                         m_pl_first;
  logic                         m_pl_last;
  logic                         m_pl_close;
  logic                         m_drift_valid;
  logic                         m_drift_ready;
  logic [                 10:0] m_drift_onu;
  logic [                  8:0] m_drift_offset;
  logic [                 17:0] m_drift_eqd;
  logic                         m_disc_valid;
  logic [                 63:0] m_disc_sn;
  logic [                 15:0] m_disc_xr;
  logic [                 31:0] m_disc_frame;
  logic                         m_range_valid;
  logic [                  7:0] m_range_onu;
  logic [                 15:0] m_range_xr;
  logic [                 31:0] ranged_count;
  logic [                 31:0] failed_count;
  logic                         m_ev_valid;
  logic                         m_ev_ready;
  logic [                  3:0] m_ev_record;
  logic [                  1:0] m_ev_sev;
  logic [                  7:0] m_ev_ierr;
  logic [                 63:0] m_ev_addr;
  logic                         m_ev_covered;
  logic [                 31:0] burst_count;
  logic [                 31:0] event_dropped;

  // The timeline FIFO as the map unit builds it, with its frame headers marked
  assign tl_in_header = !tl_in_data[`ELD_TL_BURST]
      && (tl_in_data[`ELD_TL_KIND_MSB:`ELD_TL_KIND_LSB] == `ELD_TL_HEADER);

  eld_fifo_skip #(
      .WIDTH     (`ELD_TL_W),
      .DEPTH     (`ELD_TIMELINE_DEPTH),
      .MARK_DEPTH(`ELD_TIMELINE_FRAMES),
      .COUNT_W   (13)
  ) u_tl_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(tl_in_valid),
      .s_ready(tl_in_ready),
      .s_data (tl_in_data),
      .s_mark (tl_in_header),
      .m_valid(s_tl_valid),
      .m_ready(s_tl_ready),
      .m_data (s_tl_data),
      .m_mark (),
      .skip   (s_tl_skip),
      .count  (tl_count)
  );

  bind eld_fifo_skip eld_fifo_skip_checker #(
      .WIDTH         (WIDTH),
      .DEPTH         (DEPTH),
      .MARK_DEPTH    (MARK_DEPTH),
      .COUNT_W       (COUNT_W),
      .OUTPUT_COUNT_W(OUTPUT_COUNT_W),
      .MARK_COUNT_W  (MARK_COUNT_W)
  ) u_checker (.*);

  eld_sup_lane #(
      .PORT        (PORT),
      .FRAME_LENGTH(FRAME_WORDS)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .port_active    (port_active),
      .line_up        (line_up),
      .sup_tolerance  (sup_tolerance),
      .sup_margin     (sup_margin),
      .sup_release    (sup_release),
      .sup_filter     (sup_filter),
      .sup_rogue_count(sup_rogue_count),
      .line_valid     (line_valid),
      .line_entry     (line_entry),
      .s_tl_valid     (s_tl_valid),
      .s_tl_ready     (s_tl_ready),
      .s_tl_data      (s_tl_data),
      .s_tl_skip      (s_tl_skip),
      .m_rpt_valid    (m_rpt_valid),
      .m_rpt_ready    (m_rpt_ready),
      .m_rpt_word0    (m_rpt_word0),
      .m_rpt_word1    (m_rpt_word1),
      .m_rpt_frame    (m_rpt_frame),
      .m_rpt_galloc   (m_rpt_galloc),
      .m_rpt_missing  (m_rpt_missing),
      .m_rpt_fec      (m_rpt_fec),
      .m_rpt_rate     (m_rpt_rate),
      .m_bnd_valid    (m_bnd_valid),
      .m_bnd_ready    (m_bnd_ready),
      .m_bnd_frame    (m_bnd_frame),
      .m_pl_valid     (m_pl_valid),
      .m_pl_data      (m_pl_data),
      .m_pl_rate      (m_pl_rate),
      .m_pl_poison    (m_pl_poison),
      .m_pl_galloc    (m_pl_galloc),
      .m_pl_first     (m_pl_first),
      .m_pl_last      (m_pl_last),
      .m_pl_close     (m_pl_close),
      .m_drift_valid  (m_drift_valid),
      .m_drift_ready  (m_drift_ready),
      .m_drift_onu    (m_drift_onu),
      .m_drift_offset (m_drift_offset),
      .m_drift_eqd    (m_drift_eqd),
      .m_disc_valid   (m_disc_valid),
      .m_disc_sn      (m_disc_sn),
      .m_disc_xr      (m_disc_xr),
      .m_disc_frame   (m_disc_frame),
      .m_range_valid  (m_range_valid),
      .m_range_onu    (m_range_onu),
      .m_range_xr     (m_range_xr),
      .m_ev_valid     (m_ev_valid),
      .m_ev_ready     (m_ev_ready),
      .m_ev_record    (m_ev_record),
      .m_ev_sev       (m_ev_sev),
      .m_ev_ierr      (m_ev_ierr),
      .m_ev_addr      (m_ev_addr),
      .m_ev_covered   (m_ev_covered),
      .burst_count    (burst_count),
      .event_dropped  (event_dropped),
      .ranged_count   (ranged_count),
      .failed_count   (failed_count)
  );

  bind eld_sup_lane eld_sup_lane_checker u_lane_checker (
      .clk           (clk),
      .rst           (rst),
      .m_rpt_valid   (m_rpt_valid),
      .m_rpt_ready   (m_rpt_ready),
      .m_rpt_word0   (m_rpt_word0),
      .m_rpt_word1   (m_rpt_word1),
      .m_rpt_frame   (m_rpt_frame),
      .m_rpt_galloc  (m_rpt_galloc),
      .m_rpt_missing (m_rpt_missing),
      .m_rpt_fec     (m_rpt_fec),
      .m_rpt_rate    (m_rpt_rate),
      .m_bnd_valid   (m_bnd_valid),
      .m_bnd_ready   (m_bnd_ready),
      .m_bnd_frame   (m_bnd_frame),
      .m_drift_valid (m_drift_valid),
      .m_drift_ready (m_drift_ready),
      .m_drift_onu   (m_drift_onu),
      .m_drift_offset(m_drift_offset),
      .m_drift_eqd   (m_drift_eqd),
      .m_ev_valid    (m_ev_valid),
      .m_ev_ready    (m_ev_ready),
      .m_ev_sev      (m_ev_sev),
      .m_ev_ierr     (m_ev_ierr),
      .m_ev_addr     (m_ev_addr),
      .m_pl_valid    (m_pl_valid),
      .m_pl_first    (m_pl_first),
      .m_pl_last     (m_pl_last),
      .m_pl_close    (m_pl_close),
      .m_pl_rate     (m_pl_rate),
      .m_pl_galloc   (m_pl_galloc),
      .boundary_push (boundary_push),
      .queue_s_ready (queue_s_ready),
      .drift_valid   (drift_valid),
      .drift_load    (drift_load),
      .wrec_checked  (wrec_checked),
      .ent_live      (ent_live),
      .rec_valid     (u_track.rec_valid),
      .parse_idle    (parse_idle),
      .rpt_can_wait  (rpt_can_wait),
      .alc_last      (alc_last)
  );

  bind eld_sup_lane eld_sup_entry_checker u_entry_checker (
      .clk          (clk),
      .rst          (rst),
      .hold         (entry_hold),
      .line_fall    (line_fall),
      .ent_live     (ent_live),
      .hand_walk    (hand_walk),
      .hand_drain   (hand_drain),
      .push         (u_entry_queue.push),
      .room         (u_entry_queue.room),
      .empty        (entry_empty),
      .boundary_push(boundary_push)
  );

  bind eld_sup_entry_queue eld_sup_entry_order_checker u_order_checker (.*);

  bind eld_sup_parse eld_sup_parse_checker u_parse_checker (
      .clk            (clk),
      .rst            (rst),
      .state_reg      (state_reg),
      .hand_walk      (hand_walk),
      .hand_drain     (hand_drain),
      .pend_reg       (pend_reg),
      .pend_fall_reg  (pend_fall_reg),
      .fall_due_reg   (fall_due_reg),
      .line_fall      (line_fall),
      .start_from_pend(start_from_pend),
      .walk_entry     (walk_entry),
      .alc_valid      (alc_valid),
      .ent_live       (ent_live),
      .start_walk     (start_walk),
      .class_fire     (class_fire),
      .entry_overflow (entry_overflow),
      .drop_reg       (drop_reg),
      .queued_reg     (queued_reg),
      .word_reg       (word_reg),
      .word_before_reg(word_before_reg),
      .hand_fields    ({hand_offset, hand_overlap, hand_delim, hand_onu, hand_eqd, hand_rate, hand_received, hand_frame}),
      .pend_fields    ({pend_offset, pend_overlap, pend_delim, pend_onu, pend_eqd, pend_rate, pend_received, pend_frame})
  );

  bind eld_sup_window eld_sup_window_checker u_window_checker (
      .clk              (clk),
      .rst              (rst),
      .ctx_valid_reg    (ctx_valid_reg),
      .ctx_continued_reg(ctx_continued_reg),
      .ctx_long_reg     (ctx_long_reg),
      .ctx_kind_reg     (ctx_kind_reg),
      .resp_active_reg  (resp_active_reg),
      .resp_count_reg   (resp_count_reg),
      .range_valid_reg  (range_valid_reg),
      .outcome_valid_reg(outcome_valid_reg),
      .outcome_ierr_reg (outcome_ierr_reg),
      .disc_valid_reg   (disc_valid_reg)
  );

  bind eld_sup_timeline eld_sup_timeline_checker u_timeline_checker (
      .clk           (clk),
      .rst           (rst),
      .s_tl_valid    (s_tl_valid),
      .skip_frame_reg(skip_frame_reg),
      .skipping_reg  (skipping_reg)
  );
  
  bind eld_sup_track eld_sup_track_checker u_track_checker (
      .clk           (clk),
      .rst           (rst),
      .state_reg     (state_reg),
      .frame_reg     (frame_reg),
      .held_frame_reg(held_frame_reg),
      .ent_live      (ent_live),
      .hand_walk     (hand_walk),
      .hand_drain    (hand_drain),
      .missing_valid (missing_valid),
      .held_cut      (held_cut)
  );

  bind eld_reg_slice eld_reg_slice_checker #(.WIDTH(WIDTH)) u_slice_checker (.*);

  `include "eld_tl_entry.svh"

  // Settings of the running phase
  int guard;
  int margin;
  int release_words;
  int tolerance;
  int filter;
  int rogue_count;
  int quiet;

  frame_t frames[$];
  logic [63:0] timeline[$];
  report_item_t expected_reports[$];
  payload_item_t expected_payload[$];
  drift_item_t expected_drift[$];
  disc_item_t expected_disc[$];
  range_item_t expected_range[$];
  int expected_ranged;
  int expected_failed;
  int seen_outcomes[int];
  int expected_events[logic [71:0]];
  int expected_on_time;
  int errors;
  int seen_reports;
  int seen_missing;
  int cut_reports;
  int cut_discards;
  int boundary_offset;
  int alloc_len_max;
  int seen_payload;
  int seen_events;
  int seen_window;

  // Window context of the reference, carried from frame to frame
  bit w_valid;
  bit w_cont;
  int w_kind;
  int w_onu;
  int w_frame;
  int w_len;
  bit w_rate;
  bit w_mismatch;
  bit w_seen;
  bit w_active;
  bit w_first;
  int w_xr;
  logic [31:0] w_words[$];

  // Response words that run past a frame's end, for the next frame
  int spill_pos[$];
  logic [79:0] spill_word[$];
  int seen_drift;
  bit report_hold;
  int next_onu;
  int next_alloc;
  int class_seen[int];

  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  // Independent CRC-16/CCITT over 48 bits
  function automatic logic [15:0] crc16(input logic [47:0] bits);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int k = 47; k >= 0; k--) begin
      logic feedback;
      feedback = value[15] ^ bits[k];
      value = {value[14:0], 1'b0};
      if (feedback) value = value ^ 16'h1021;
    end
    return value;
  endfunction

  function automatic logic [12:0] galloc_of(int alloc);
    return 13'(PORT * 1024 + alloc);
  endfunction

  function automatic logic [10:0] gonu_of(int onu);
    return 11'(PORT * 256 + onu);
  endfunction

  // Build a frame's bursts from the cursor rule
  function automatic frame_t new_frame(int window_len, int window_kind);
    frame_t fr;
    fr = new();
    fr.number = frames.size();
    fr.cut = FRAME_WORDS;
    fr.down = 30;
    fr.settle = 10;
    fr.window_kind = window_kind;
    fr.window_onu = 7;
    fr.window_len = window_len;
    fr.window_cont = 1'b0;
    fr.withheld = 1'b0;
    fr.quiet_len = quiet;
    fr.quiet_start = FRAME_WORDS - quiet;
    fr.checked = 1'b1;
    fr.declared_at = -1;
    fr.dense_from = -1;
    fr.dense_to = -1;
    fr.pause_at = -1;
    fr.pause_cycles = 0;
    fr.hold_reports = 1'b0;
    fr.release_at = -1;
    return fr;
  endfunction

  function automatic int frame_cursor(frame_t fr);
    if (fr.bursts.size() == 0) return (fr.window_len > FRAME_WORDS) ? FRAME_WORDS : fr.window_len;
    return fr.bursts[fr.bursts.size()-1].e;
  endfunction

  function automatic burst_t add_burst(frame_t fr, int pre, int dcode, int allocs, int offset);
    return add_burst_rate(fr, pre, dcode, allocs, offset, 1'b0, 1'b0);
  endfunction

  // Report words of an allocation by rate
  function automatic int report_words(bit rate);
    return rate ? 1 : 2;
  endfunction

  // A burst whose map carries rate and whose ONU really sends at rx_rate
  function automatic burst_t add_burst_rate(frame_t fr, int pre, int dcode, int allocs, int offset, bit rate,
                                            bit rx_rate);
    burst_t b;
    int cursor;
    b = new();
    b.rate = rate;
    b.rx_rate = rx_rate;
    b.onu = next_onu;
    next_onu = (next_onu + 1) % 256;
    b.pre = pre;
    b.dcode = dcode;
    b.eqd = $urandom_range(0, 200000);
    cursor = frame_cursor(fr) + guard;
    b.s = cursor;
    // Margin of this burst, clamped to its guard and preamble
    b.m = margin;
    if (b.m > guard - release_words - 1) b.m = guard - release_words - 1;
    if (b.m < 0) b.m = 0;
    if (b.m > pre + release_words + 18) b.m = pre + release_words + 18;
    cursor += pre + dcode + 1;
    b.x = b.s + pre + dcode;
    for (int j = 0; j < allocs; j++) begin
      int len;
      len = $urandom_range(16, alloc_len_max);
      b.alloc_id.push_back(next_alloc);
      next_alloc = (next_alloc + 1) % 1024;
      b.alloc_start.push_back(cursor);
      b.alloc_len.push_back(len);
      cursor += report_words(rate) + len;
    end
    b.e = cursor;
    b.offset = offset;
    b.trunc_at = -1;
    b.delim2_at = -1;
    b.signal_to = -1;
    b.release_words = $urandom_range(0, release_words);
    b.uncorr_at = -1;
    b.codeword = $urandom_range(6, 20);
    b.intent = -1;
    b.overflow = 1'b0;
    fr.bursts.push_back(b);
    return b;
  endfunction

  function automatic bit fits(frame_t fr, int allocs);
    return frame_cursor(fr) + guard + 20 + allocs * 42 + margin + release_words < fr.quiet_start;
  endfunction

  // Lay the PHY samples down as the receiver would show them
  function automatic void render(frame_t fr);
    bit signal[];
    bit valid[];
    bit delim[];
    bit start[];
    bit fec_valid[];
    bit uncorr[];
    int corrected[];
    bit rate[];
    logic [79:0] data[];
    signal = new[FRAME_WORDS];
    rate = new[FRAME_WORDS];
    valid = new[FRAME_WORDS];
    delim = new[FRAME_WORDS];
    start = new[FRAME_WORDS];
    fec_valid = new[FRAME_WORDS];
    uncorr = new[FRAME_WORDS];
    corrected = new[FRAME_WORDS];
    data = new[FRAME_WORDS];
    // The receiver's rate is random away from the delimiters, where the lane must not look
    foreach (data[t]) begin
      data[t] = {16'($urandom()), 32'($urandom()), 32'($urandom())};
      rate[t] = 1'($urandom());
    end

    foreach (fr.bursts[k]) begin
      burst_t b;
      int last_t;
      int next_fec;
      b = fr.bursts[k];
      // A burst past the frame's end lies after a line drop and is never sent
      if (b.absent || b.e + b.offset >= FRAME_WORDS) continue;
      start[b.s+b.offset] = 1'b1;
      delim[b.x+b.offset] = 1'b1;
      for (int t = b.s + b.offset; t <= b.e + b.offset && t < FRAME_WORDS; t++) rate[t] = b.rx_rate;
      last_t = b.x + b.offset;
      next_fec = b.x + 1;
      // Each allocation's report in the ONU's own format
      for (int a = 0; a < b.alloc_id.size(); a++) begin
        logic [23:0] occupancy;
        logic [31:0] word0;
        logic [31:0] word1;
        occupancy = 24'($urandom());
        word0 = {3'b000, galloc_of(b.alloc_id[a]), occupancy[23:8]};
        word1 = {occupancy[7:0], 8'h00, 16'h0000};
        word1[15:0] = crc16({word0, word1[31:16]});
        if (b.rx_rate) begin
          data[b.alloc_start[a]+b.offset] = {16'h0000, word0, word1};
        end else begin
          data[b.alloc_start[a]+b.offset][31:0] = word0;
          data[b.alloc_start[a]+1+b.offset][31:0] = word1;
        end
      end
      for (int p = b.x + 1; p < b.e; p++) begin
        int t;
        t = p + b.offset;
        if (b.trunc_at >= 0 && p >= b.trunc_at) break;
        valid[t] = 1'b1;
        last_t   = t;
        if (p == next_fec) begin
          fec_valid[t] = 1'b1;
          corrected[t] = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 15) : 0;
          uncorr[t] = (b.uncorr_at >= 0 && p <= b.uncorr_at && b.uncorr_at < p + b.codeword);
          next_fec = p + b.codeword;
        end
      end
      for (int t = b.s + b.offset; t <= last_t + b.release_words && t < FRAME_WORDS; t++)
      signal[t] = 1'b1;
      for (int t = b.s + b.offset; t <= b.signal_to && t < FRAME_WORDS; t++) signal[t] = 1'b1;
      if (b.delim2_at >= 0) begin
        delim[b.delim2_at+b.offset] = 1'b1;
        valid[b.delim2_at+b.offset] = 1'b0;
      end
    end

    // Place the words that the previous frame's responses carried over
    foreach (spill_pos[i]) begin
      valid[spill_pos[i]] = 1'b1;
      data[spill_pos[i]] = spill_word[i];
      signal[spill_pos[i]] = 1'b1;
    end
    spill_pos.delete();
    spill_word.delete();

    foreach (fr.responses[r]) begin
      response_t resp;
      logic [79:0] line_words[$];
      resp = fr.responses[r];
      // A 25G response packs its 32-bit data words two to a line word
      line_words.delete();
      if (resp.rate) begin
        for (int i = 0; i < resp.words.size(); i += 2) begin
          line_words.push_back({16'h0000, 32'(resp.words[i]),
                                (i + 1 < resp.words.size()) ? 32'(resp.words[i+1]) : 32'd0});
        end
      end else begin
        foreach (resp.words[i]) line_words.push_back({48'($urandom()), 32'(resp.words[i])});
      end
      if (resp.delim >= 17) start[resp.delim-17] = 1'b1;
      delim[resp.delim] = 1'b1;
      rate[resp.delim] = resp.wrong_rate ? !resp.rate : resp.rate;
      for (int t = resp.delim - 17; t <= resp.delim + line_words.size() && t < FRAME_WORDS; t++) begin
        if (t >= 0) signal[t] = 1'b1;
      end
      foreach (line_words[i]) begin
        if (resp.delim + 1 + i < FRAME_WORDS) begin
          valid[resp.delim+1+i] = 1'b1;
          data[resp.delim+1+i]  = line_words[i];
        end else begin
          spill_pos.push_back(resp.delim + 1 + i - FRAME_WORDS);
          spill_word.push_back(line_words[i]);
        end
      end
    end

    foreach (fr.energy_from[i]) begin
      for (int t = fr.energy_from[i]; t <= fr.energy_to[i] && t < FRAME_WORDS; t++) begin
        if (t >= 0) signal[t] = 1'b1;
      end
    end

    fr.entries = new[FRAME_WORDS];
    foreach (fr.entries[t]) begin
      logic [`ELD_LINE_ENTRY_W-1:0] entry;
      entry = '0;
      entry[`ELD_LINE_DATA_LSB+:80] = data[t];
      entry[`ELD_LINE_RATE] = rate[t];
      entry[`ELD_LINE_VALID] = valid[t];
      entry[`ELD_LINE_BURST_START] = start[t];
      entry[`ELD_LINE_DELIM] = delim[t];
      entry[`ELD_LINE_SIGNAL] = signal[t];
      entry[`ELD_LINE_FEC_VALID] = fec_valid[t];
      entry[`ELD_LINE_FEC_CORR_LSB+:4] = 4'(corrected[t]);
      entry[`ELD_LINE_FEC_UNCORR] = uncorr[t];
      entry[`ELD_LINE_BOUNDARY] = (t == 0);
      entry[`ELD_LINE_FRAME_START] = (t == (FRAME_WORDS - boundary_offset) % FRAME_WORDS);
      fr.entries[t] = entry;
    end
  endfunction

  // Timeline descriptors for a frame, as the map builder writes them
  function automatic void push_timeline(frame_t fr);
    int allocs;
    allocs = 0;
    timeline.push_back({4'h1, 3'(PORT), fr.withheld, 2'd0, 22'd0, 32'(fr.number)});
    if (fr.window_len > 0) begin
      timeline.push_back({4'h2, 2'(fr.window_kind), 8'(fr.window_onu), fr.window_cont, fr.window_rate, 16'd0,
                          16'd0, 16'(fr.window_len)});
    end
    foreach (fr.bursts[k]) begin
      burst_t b;
      b = fr.bursts[k];
      timeline.push_back({4'h3, 8'(b.onu), 16'(b.s), 6'(b.pre), 2'(b.dcode), b.rate, 9'd0, 18'(b.eqd)});
      foreach (b.alloc_id[a]) begin
        timeline.push_back(
            {4'h4, 2'd0, 10'(b.alloc_id[a]), 16'(b.alloc_start[a]), 16'd0, 16'(b.alloc_len[a])});
        allocs++;
      end
    end
    timeline.push_back({4'h2, 2'd0, 8'd0, 2'd0, 16'(fr.quiet_start), 16'd0, 16'(fr.quiet_len)});
    timeline.push_back(
        {4'hF, 2'd0, 10'(allocs), 7'd0, 9'(fr.bursts.size()), 16'd0, 16'(frame_cursor(fr))});
  endfunction

  function automatic logic [71:0] event_key(logic [7:0] ierr, logic [63:0] addr);
    return {ierr, addr};
  endfunction

  function automatic void expect_event(logic [7:0] ierr, logic [63:0] addr);
    logic [71:0] key;
    key = event_key(ierr, addr);
    if (expected_events.exists(key)) expected_events[key]++;
    else expected_events[key] = 1;
  endfunction

  // Directed bursts must land in the class they were built for
  function automatic void check_intent(burst_t b, int code);
    if (class_seen.exists(code)) class_seen[code]++;
    else class_seen[code] = 1;
    if (b.intent >= 0 && b.intent != code) begin
      $error("directed burst onu %0d offset %0d was built for class %h but the rules give %h",
             b.onu, b.offset, b.intent, code);
      errors++;
    end
  endfunction

  function automatic int intent_of_offset(int d, int m);
    if (d < -m || d > m) return `ELD_IERR_MISSING;
    if (d < -tolerance) return `ELD_IERR_EARLY;
    if (d > tolerance) return `ELD_IERR_LATE;
    return 0;
  endfunction

  // Window responses and ranging outcomes by the specification's rules
  function automatic logic [63:0] ranging_addr(int frame, int xr, int onu);
    return {16'(frame), 16'(xr), 21'd0, 3'(PORT), 8'(onu)};
  endfunction

  function automatic logic [15:0] crc16_words(logic [79:0] bits, int n);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = n - 1; i >= 0; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ bits[i]) ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  function automatic void outcome(int code, int xr);
    expect_event(8'(code), ranging_addr(w_frame, xr, w_onu));
    expected_failed++;
    if (seen_outcomes.exists(code)) seen_outcomes[code]++;
    else seen_outcomes[code] = 1;
  endfunction

  function automatic void response_end(bit complete);
    bit good;
    w_active = 1'b0;
    // A response at the other rate than the window's takes a bad CRC
    if (w_kind == `ELD_WIN_DISCOVERY) begin
      good = complete && !w_mismatch && (crc16_words({w_words[0], w_words[1], w_words[2][31:16]}, 80) == w_words[2][15:0]);
      if (good) expected_disc.push_back('{sn: {w_words[0], w_words[1]}, xr: 16'(w_xr), frame: w_frame});
    end else if (w_first) begin
      good = complete && !w_mismatch && (crc16_words({32'd0, w_words[0], w_words[1][31:16]}, 48) == w_words[1][15:0]);
      if (good && w_words[0][7:0] == 8'(w_onu)) begin
        expected_range.push_back('{onu: 8'(w_onu), xr: 16'(w_xr)});
        expected_ranged++;
        if (seen_outcomes.exists(0)) seen_outcomes[0]++;
        else seen_outcomes[0] = 1;
      end else begin
        outcome(good ? `ELD_IERR_RNG_ONU : `ELD_IERR_RNG_CRC, w_xr);
      end
    end
  endfunction

  function automatic void window_close(int code);
    if (w_active) response_end(1'b0);
    if (w_kind == `ELD_WIN_RANGING && !w_seen) outcome(code, 0);
    w_valid = 1'b0;
  endfunction

  function automatic void window_frame(frame_t fr);
    int need;
    // The own part ended at the boundary: go on into a checked continued part, or close
    if (w_valid && !w_cont) begin
      if (w_len > FRAME_WORDS && fr.checked && fr.number == w_frame + 1 && fr.window_cont && fr.window_len > 0)
        w_cont = 1'b1;
      else window_close((w_len > FRAME_WORDS) ? `ELD_IERR_RNG_LOST : `ELD_IERR_RNG_NONE);
    end
    if (fr.window_len > 0 && !fr.window_cont
        && (fr.window_kind == `ELD_WIN_DISCOVERY || fr.window_kind == `ELD_WIN_RANGING)) begin
      if (fr.checked && !fr.withheld) begin
        w_valid = 1'b1;
        w_cont = 1'b0;
        w_kind = fr.window_kind;
        w_onu = fr.window_onu;
        w_frame = fr.number;
        w_len = fr.window_len;
        w_rate = fr.window_rate;
        w_seen = 1'b0;
        w_active = 1'b0;
      end else if (fr.window_kind == `ELD_WIN_RANGING) begin
        expect_event(`ELD_IERR_RNG_LOST, ranging_addr(fr.number, 0, fr.window_onu));
        expected_failed++;
        if (seen_outcomes.exists(`ELD_IERR_RNG_LOST)) seen_outcomes[`ELD_IERR_RNG_LOST]++;
        else seen_outcomes[`ELD_IERR_RNG_LOST] = 1;
      end
    end
    if (!w_valid || !fr.checked) return;
    // Line words of a response: 3 or 2 at 10G, 2 or 1 at 25G, each 25G word holding two data words
    need = (w_kind == `ELD_WIN_DISCOVERY) ? (w_rate ? 4 : 3) : 2;
    for (int t = 0; t < fr.cut && w_valid; t++) begin
      logic [`ELD_LINE_ENTRY_W-1:0] e;
      if (t >= (w_cont ? w_len - FRAME_WORDS : w_len)) begin
        window_close(`ELD_IERR_RNG_NONE);
        break;
      end
      e = fr.entries[t];
      if (w_active && !e[`ELD_LINE_DELIM]) begin
        if (e[`ELD_LINE_VALID]) begin
          if (w_rate) w_words.push_back(e[63:32]);
          w_words.push_back(e[31:0]);
          if (w_words.size() == need) response_end(1'b1);
        end else begin
          response_end(1'b0);
        end
      end else if (e[`ELD_LINE_DELIM]) begin
        if (w_active) response_end(1'b0);
        w_active = 1'b1;
        w_first = !w_seen;
        w_seen = 1'b1;
        w_xr = w_cont ? t + FRAME_WORDS : t;
        w_mismatch = (e[`ELD_LINE_RATE] != w_rate);
        w_words.delete();
      end
    end
    // A line drop discards the frame, and a window not yet decided is lost
    if (w_valid && fr.cut < FRAME_WORDS) begin
      if (w_kind == `ELD_WIN_RANGING && !(w_seen && !(w_active && w_first))) outcome(`ELD_IERR_RNG_LOST, 0);
      w_valid = 1'b0;
    end
  endfunction

  // First delimiter in a burst's search window
  function automatic int find_delim(frame_t fr, burst_t b);
    int low;
    low = (b.x > b.m) ? b.x - b.m : 0;
    for (int t = low; t <= b.x + b.m && t < fr.cut; t++) begin
      if (fr.entries[t][`ELD_LINE_DELIM]) return t;
    end
    return -1;
  endfunction

  // Evaluate a frame by the specification's rules, straight from its samples
  function automatic void evaluate(frame_t fr, bit previous_marked);
    int prev_end;
    bit first;
    bit stop;
    int count;
    bit shared;
    fr.marked = 1'b0;
    if (!fr.checked) return;
    prev_end = fr.window_len;
    first = 1'b1;
    stop = 1'b0;

    foreach (fr.bursts[k]) begin
      burst_t b;
      int low;
      int high;
      int found;
      int d;
      int prev_free;
      bit overlap;
      bit second;
      bit truncated;
      bit line_end;
      int parse_end;
      int end_line;
      int walk_end;
      int next_found;
      int close_at;
      int cls;
      bit rx;
      bit mismatch;
      logic [63:0] class_addr;
      b = fr.bursts[k];
      if (stop) break;
      low   = (b.x > b.m) ? b.x - b.m : 0;
      high  = b.x + b.m;
      found = -1;
      for (int t = low; t <= high; t++) begin
        if (t >= fr.cut) break;
        if (fr.entries[t][`ELD_LINE_DELIM]) begin
          found = t;
          break;
        end
      end
      class_addr = {16'(fr.number), 16'(b.x), 21'd0, gonu_of(b.onu)};
      prev_free = first ? fr.window_len : prev_end + release_words;
      prev_end = b.e;
      first = 1'b0;
      if (found < 0) begin
        if (high >= fr.cut) begin
          stop = 1'b1;
          break;
        end
        expect_event(`ELD_IERR_MISSING, class_addr);
        check_intent(b, `ELD_IERR_MISSING);
        continue;
      end
      d = found - b.x;
      // The rate at the delimiter is the burst's received rate
      rx = fr.entries[found][`ELD_LINE_RATE];
      mismatch = (rx != b.rate);
      overlap = 1'b1;
      for (int t = prev_free; t <= found; t++) begin
        if (!fr.entries[t][`ELD_LINE_SIGNAL]) overlap = 1'b0;
      end
      // A walk that the lane could not hold the line for reads no word. Its class
      // is that of a walk cut before its first word, it sends no drift sample,
      // and each of its allocations drops its report with a UE.
      if (b.overflow) begin
        cls = overlap ? `ELD_IERR_OVERLAP : mismatch ? `ELD_IERR_RATE_MISMATCH : `ELD_IERR_TRUNCATED;
        expect_event(8'(cls), class_addr);
        check_intent(b, cls);
        foreach (b.alloc_id[a]) expect_event(`ELD_IERR_RPT_DROPPED, 64'(galloc_of(b.alloc_id[a])));
        continue;
      end
      end_line = b.e + d;
      second = 1'b0;
      truncated = 1'b0;
      parse_end = end_line;
      // The next burst's delimiter closes the burst, and the walk reads no word after it
      next_found = (k + 1 < fr.bursts.size()) ? find_delim(fr, fr.bursts[k+1]) : -1;
      close_at = (next_found > found && next_found < end_line) ? next_found + 1 : end_line;
      line_end = (close_at > fr.cut);
      for (int t = found + 1; t < end_line && t < fr.cut; t++) begin
        if (fr.entries[t][`ELD_LINE_DELIM]) begin
          second = 1'b1;
          if (t < parse_end) parse_end = t;
        end
        if (!fr.entries[t][`ELD_LINE_VALID]) begin
          truncated = 1'b1;
          if (t < parse_end) parse_end = t;
        end
      end
      if (line_end && fr.cut < parse_end) parse_end = fr.cut;
      walk_end = line_end ? fr.cut : close_at;
      cls = (overlap || second) ?
      `ELD_CLASS_OVERLAP
      : mismatch ?
      `ELD_CLASS_RATE_MISMATCH
      : (truncated || line_end) ?
      `ELD_CLASS_TRUNCATED
      : (d < -tolerance) ?
      `ELD_CLASS_EARLY
      : (d > tolerance) ?
      `ELD_CLASS_LATE
      : `ELD_CLASS_ON_TIME;
      case (cls)
        `ELD_CLASS_OVERLAP: expect_event(`ELD_IERR_OVERLAP, class_addr);
        `ELD_CLASS_RATE_MISMATCH: expect_event(`ELD_IERR_RATE_MISMATCH, class_addr);
        `ELD_CLASS_TRUNCATED: expect_event(`ELD_IERR_TRUNCATED, class_addr);
        `ELD_CLASS_EARLY: expect_event(`ELD_IERR_EARLY, class_addr);
        `ELD_CLASS_LATE: expect_event(`ELD_IERR_LATE, class_addr);
        default: expected_on_time++;
      endcase
      case (cls)
        `ELD_CLASS_OVERLAP: check_intent(b, `ELD_IERR_OVERLAP);
        `ELD_CLASS_RATE_MISMATCH: check_intent(b, `ELD_IERR_RATE_MISMATCH);
        `ELD_CLASS_TRUNCATED: check_intent(b, `ELD_IERR_TRUNCATED);
        `ELD_CLASS_EARLY: check_intent(b, `ELD_IERR_EARLY);
        `ELD_CLASS_LATE: check_intent(b, `ELD_IERR_LATE);
        default: check_intent(b, 0);
      endcase
      if (cls == `ELD_CLASS_ON_TIME || cls == `ELD_CLASS_EARLY || cls == `ELD_CLASS_LATE
          || cls == `ELD_CLASS_RATE_MISMATCH) begin
        expected_drift.push_back('{onu: gonu_of(b.onu), offset: 9'(d), eqd: 18'(b.eqd)});
      end

      // Codeword status and FEC corrections over the parsed words
      begin
        bit poison [int];
        bit status;
        status = 1'b0;
        for (int t = found + 1; t < parse_end; t++) begin
          if (fr.entries[t][`ELD_LINE_FEC_VALID]) begin
            status = fr.entries[t][`ELD_LINE_FEC_UNCORR];
            if (fr.entries[t][`ELD_LINE_FEC_CORR_LSB+:4] != 0) begin
              expect_event(`ELD_IERR_FEC_CORRECTED, {
                           16'(fr.number), 16'(t - d), 21'd0, gonu_of(b.onu)});
            end
          end
          poison[t] = status;
        end

        // Reports and payload, realigned by the offset and split at the received rate
        foreach (b.alloc_id[a]) begin
          int w0;
          int w1;
          int air_end;
          bit got0;
          bit got1;
          bit opened;
          report_item_t r;
          w0 = b.alloc_start[a] + d;
          w1 = w0 + report_words(rx) - 1;
          air_end = b.alloc_start[a] + report_words(b.rate) + b.alloc_len[a];
          // An allocation whose first report word comes after the line went down is
          // discarded without a report
          if (line_end && w0 >= walk_end) begin
            cut_discards++;
            continue;
          end
          got0 = (w0 < parse_end);
          got1 = (w1 < parse_end);
          // Take each word from the line, received or not, and zero from where the line went down
          // A 25G report word carries 10G word 0 in bits 63:32 and word 1 in bits 31:0
          if (rx) begin
            r.word0 = (w0 < walk_end) ? fr.entries[w0][63:32] : 32'd0;
            r.word1 = (w0 < walk_end) ? fr.entries[w0][31:0] : 32'd0;
          end else begin
            r.word0 = (w0 < walk_end) ? fr.entries[w0][31:0] : 32'd0;
            r.word1 = (w1 < walk_end) ? fr.entries[w1][31:0] : 32'd0;
          end
          if (w1 >= walk_end) cut_reports++;
          r.frame = fr.number;
          r.galloc = galloc_of(b.alloc_id[a]);
          r.missing = !(got0 && got1);
          r.fec = (got0 && poison[w0]) || (got1 && poison[w1]);
          r.rate = rx;
          r.boundary = 1'b0;
          expected_reports.push_back(r);
          opened = 1'b0;
          for (int p = b.alloc_start[a] + report_words(rx); p < air_end; p++) begin
            int t;
            t = p + d;
            if (t < parse_end) begin
              expected_payload.push_back('{kind: PL_WORD, data: fr.entries[t][79:0], rate: rx,
                                         poison: poison[t], galloc: galloc_of(b.alloc_id[a]),
                                         first: (p == b.alloc_start[a] + report_words(rx)),
                                         last: (p == air_end - 1)});
              opened = 1'b1;
            end else begin
              if (opened) begin
                expected_payload.push_back('{kind: PL_CLOSE, data: 'x, rate: rx, poison: 1'b0,
                                           galloc: galloc_of(b.alloc_id[a]), first: 1'b0,
                                           last: 1'b0});
              end
              break;
            end
          end
        end
      end
      if (line_end) stop = 1'b1;
    end

    // Monitored positions and the energy counter
    count = 0;
    shared = (fr.window_len > 0) && (fr.window_len > fr.quiet_start);
    for (int t = 0; t < fr.cut; t++) begin
      bit in_window;
      bit in_span;
      bit in_quiet;
      in_window = (t < fr.window_len);
      in_quiet  = (t >= fr.quiet_start) && (t < fr.quiet_start + fr.quiet_len);
      in_span   = 1'b0;
      foreach (fr.bursts[k]) begin
        int open_at;
        open_at = (fr.bursts[k].s > fr.bursts[k].m) ? fr.bursts[k].s - fr.bursts[k].m : 0;
        if (t >= open_at && t <= fr.bursts[k].e + fr.bursts[k].m + release_words - 1) in_span = 1'b1;
      end
      if ((in_quiet || !(in_window || in_span)) && fr.entries[t][`ELD_LINE_SIGNAL]) count++;
      else count = 0;
      // A quiet window that the window runs into marks only at its last position
      if (!fr.marked && count > filter && (!in_quiet || !shared || t == fr.quiet_start + fr.quiet_len - 1)) begin
        fr.marked = 1'b1;
        if (rogue_count == 1 || previous_marked) begin
          expect_event(`ELD_IERR_ROGUE, {16'(fr.number), 16'(t), 32'd0});
          fr.declared_at = t;
        end
      end
    end
  endfunction

  // Feed the line with random gaps, driving on the falling edge
  task automatic send_entry(logic [`ELD_LINE_ENTRY_W-1:0] entry, bit dense = 1'b0);
    while (!dense && $urandom_range(0, 99) >= 65) @(negedge clk);
    line_valid = 1'b1;
    line_entry = entry;
    @(negedge clk);
    line_valid = 1'b0;
  endtask

  // Timeline source with its own gaps
  initial begin
    tl_in_valid = 1'b0;
    tl_in_data = '0;
    m_rpt_ready = 1'b0;
    m_bnd_ready = 1'b0;
    m_drift_ready = 1'b0;
    m_ev_ready = 1'b0;
  end

  always @(posedge clk) begin
    if (rst) begin
      tl_in_valid <= 1'b0;
    end else begin
      if (tl_in_valid && tl_in_ready) void'(timeline.pop_front());
      if (!tl_in_valid || tl_in_ready) begin
        if (timeline.size() > 0 && $urandom_range(0, 3) != 0) begin
          tl_in_valid <= 1'b1;
          tl_in_data  <= tl_entry(timeline[0]);
        end else begin
          tl_in_valid <= 1'b0;
        end
      end
    end
  end

  // Score the outputs as they appear
  always @(posedge clk) begin
    if (!rst) begin
      if (m_rpt_valid && m_rpt_ready) begin
        report_item_t r;
        seen_reports++;
        if (m_rpt_missing) seen_missing++;
        if (expected_reports.size() == 0) begin
          $error("unexpected report galloc %0d frame %0d", m_rpt_galloc, m_rpt_frame);
          errors++;
        end else begin
          r = expected_reports.pop_front();
          if (r.boundary || r.galloc !== m_rpt_galloc || r.frame !== m_rpt_frame || r.missing !== m_rpt_missing
              || r.word0 !== m_rpt_word0 || r.word1 !== m_rpt_word1 || (!r.missing && r.fec !== m_rpt_fec)
              || r.rate !== m_rpt_rate) begin
            $error(
                "report mismatch: got galloc %0d frame %0d missing %0d fec %0d rate %0d words %h %h, expected %s galloc %0d frame %0d missing %0d fec %0d rate %0d words %h %h",
                m_rpt_galloc, m_rpt_frame, m_rpt_missing, m_rpt_fec, m_rpt_rate, m_rpt_word0, m_rpt_word1,
                r.boundary ? "boundary" : "report", r.galloc, r.frame, r.missing, r.fec, r.rate, r.word0,
                r.word1);
            errors++;
          end
        end
      end
      if (m_bnd_valid && m_bnd_ready) begin
        report_item_t r;
        if (expected_reports.size() == 0 || !expected_reports[0].boundary) begin
          $error("unexpected boundary %0d, next expected report galloc %0d frame %0d", m_bnd_frame,
                 expected_reports.size() ? expected_reports[0].galloc : 0,
                 expected_reports.size() ? expected_reports[0].frame : 0);
          errors++;
        end else begin
          r = expected_reports.pop_front();
          if (r.frame !== m_bnd_frame) begin
            $error("boundary frame %0d, expected %0d", m_bnd_frame, r.frame);
            errors++;
          end
        end
      end
      if (m_pl_valid || m_pl_close) begin
        payload_item_t p;
        seen_payload++;
        if (expected_payload.size() == 0) begin
          $error("unexpected payload item galloc %0d", m_pl_galloc);
          errors++;
        end else begin
          p = expected_payload.pop_front();
          if (m_pl_close) begin
            if (p.kind != PL_CLOSE || p.galloc !== m_pl_galloc) begin
              $error("payload close for %0d, expected kind %0d galloc %0d", m_pl_galloc, p.kind,
                     p.galloc);
              errors++;
            end
          end else if (p.kind != PL_WORD || p.rate !== m_pl_rate
                       || (p.rate ? p.data !== m_pl_data : p.data[31:0] !== m_pl_data[31:0])
                       || p.poison !== m_pl_poison || p.galloc !== m_pl_galloc || p.first !== m_pl_first
                       || p.last !== m_pl_last) begin
            // A 10G word is bits 31:0, and the payload path ignores the rest
            $error(
                "payload word %h rate %0d poison %0d galloc %0d first %0d last %0d, expected kind %0d %h %0d %0d %0d %0d %0d",
                m_pl_data, m_pl_rate, m_pl_poison, m_pl_galloc, m_pl_first, m_pl_last, p.kind, p.data,
                p.rate, p.poison, p.galloc, p.first, p.last);
            errors++;
          end
        end
      end
      if (m_drift_valid && m_drift_ready) begin
        drift_item_t dr;
        seen_drift++;
        if (expected_drift.size() == 0) begin
          $error("unexpected drift sample onu %0d", m_drift_onu);
          errors++;
        end else begin
          dr = expected_drift.pop_front();
          if (dr.onu !== m_drift_onu || dr.offset !== m_drift_offset || dr.eqd !== m_drift_eqd) begin
            $error("drift onu %0d offset %0d eqd %0d, expected %0d %0d %0d", m_drift_onu,
                   $signed(m_drift_offset), m_drift_eqd, dr.onu, $signed(dr.offset), dr.eqd);
            errors++;
          end
        end
      end
      if (m_disc_valid) begin
        disc_item_t w;
        seen_window++;
        if (expected_disc.size() == 0) begin
          $error("unexpected discovery response at %0d", m_disc_xr);
          errors++;
        end else begin
          w = expected_disc.pop_front();
          if (w.sn !== m_disc_sn || w.xr !== m_disc_xr || w.frame !== m_disc_frame) begin
            $error("discovery response %h at %0d frame %0d, expected %h %0d %0d", m_disc_sn, m_disc_xr,
                   m_disc_frame, w.sn, w.xr, w.frame);
            errors++;
          end
        end
      end
      if (m_range_valid) begin
        range_item_t w;
        seen_window++;
        if (expected_range.size() == 0) begin
          $error("unexpected ranged ONU %0d at %0d", m_range_onu, m_range_xr);
          errors++;
        end else begin
          w = expected_range.pop_front();
          if (w.onu !== m_range_onu || w.xr !== m_range_xr) begin
            $error("ranged ONU %0d at %0d, expected %0d at %0d", m_range_onu, m_range_xr, w.onu, w.xr);
            errors++;
          end
        end
      end
      if (m_ev_valid && m_ev_ready) begin
        logic [71:0] key;
        seen_events++;
        key = event_key(m_ev_ierr, m_ev_addr);
        if (m_ev_record !== 4'(PORT)) begin
          $error("event record %0d", m_ev_record);
          errors++;
        end
        if (!expected_events.exists(key)) begin
          $error("unexpected event code %h addr %h", m_ev_ierr, m_ev_addr);
          errors++;
        end else begin
          expected_events[key]--;
          if (expected_events[key] == 0) expected_events.delete(key);
        end
      end
    end
  end

  // Time the next header, its first record and the boundary from each line fall the
  // lane sees. The header is the last one the tracker takes before the boundary, or
  // holds at the fall, and the first record the next one it holds behind that header.
  int cycle_count;
  int fall_cycle;
  int header_cycle;
  int record_cycle;
  int line_down_cycles;
  int fall_down;
  int worst_header;
  int worst_record;
  int least_boundary;
  bit fall_open;
  bit record_due;
  bit line_up_seen;

  function automatic void note_fall_result(int boundary_cycle);
    int header_after;
    int record_after;
    int boundary_after;
    header_after = (header_cycle < 0) ? -1 : header_cycle - fall_cycle;
    record_after = (record_cycle < 0) ? -1 : record_cycle - fall_cycle;
    boundary_after = boundary_cycle - fall_cycle;
    $display("  line down %0d cycles: header after %0d, first record after %0d, boundary after %0d cycles",
             fall_down, header_after, record_after, boundary_after);
    if (fall_down < MIN_RESET_CYCLES) return;
    if (header_cycle < 0 || record_cycle < 0 || header_after >= boundary_after || record_after >= boundary_after) begin
      $error("after a line reset of %0d cycles the header (%0d) or first record (%0d) is not ahead of the boundary (%0d)",
             fall_down, header_after, record_after, boundary_after);
      errors++;
    end
    if (header_after > worst_header) worst_header = header_after;
    if (record_after > worst_record) worst_record = record_after;
    if (least_boundary < 0 || boundary_after < least_boundary) least_boundary = boundary_after;
  endfunction

  always @(posedge clk) begin
    cycle_count++;
    line_up_seen <= line_up;
    if (rst) begin
      fall_open  <= 1'b0;
      record_due <= 1'b0;
    end else begin
      // A header that the tracker already holds counts from the fall
      if (line_up_seen && !line_up) begin
        fall_cycle = cycle_count;
        fall_down = line_down_cycles;
        header_cycle = (u_dut.u_track.state_reg == 3'd1) ? cycle_count : -1;
        record_cycle = (header_cycle >= 0 && u_dut.u_track.rec_valid) ? cycle_count : -1;
        fall_open <= 1'b1;
        record_due <= (header_cycle >= 0 && record_cycle < 0);
      end else begin
        if (fall_open && u_dut.u_track.take_header) begin
          header_cycle = cycle_count;
          record_cycle = -1;
          record_due <= 1'b1;
        end
        if (record_due && !u_dut.u_track.take_header && u_dut.u_track.rec_valid
            && (u_dut.u_track.state_reg == 3'd1 || u_dut.u_track.state_reg == 3'd2)) begin
          record_cycle = cycle_count;
          record_due <= 1'b0;
        end
        if (fall_open && u_dut.u_track.boundary) begin
          note_fall_result(cycle_count);
          fall_open <= 1'b0;
          record_due <= 1'b0;
        end
      end
    end
  end

  // Handshake pressure on the stallable outputs
  always @(posedge clk) begin
    m_rpt_ready <= !report_hold && ($urandom_range(0, 9) != 0);
    m_bnd_ready <= !report_hold && ($urandom_range(0, 9) != 0);
    m_drift_ready <= 1'b1;
    m_ev_ready <= ($urandom_range(0, 4) != 0);
  end

  // Run a list of frames through the lane
  task automatic run_frames(int first_frame);
    int next_push;
    next_push = first_frame;
    if (!frames[first_frame].stale) begin
      push_timeline(frames[first_frame]);
      next_push++;
    end
    repeat (50) @(negedge clk);
    for (int i = 0; i < boundary_offset; i++) begin
      logic [`ELD_LINE_ENTRY_W-1:0] entry;
      entry = '0;
      entry[`ELD_LINE_FRAME_START] = (i == 0);
      send_entry(entry);
    end
    for (int f = first_frame; f < frames.size(); f++) begin
      frame_t fr;
      fr = frames[f];
      if (next_push == f && !fr.stale) begin
        push_timeline(fr);
        next_push++;
      end
      if (next_push == f + 1 && f + 1 < frames.size() && !frames[f+1].stale) begin
        push_timeline(frames[f+1]);
        next_push++;
      end
      // A frame that never begins is followed by one whose map was built with it
      if (next_push == f + 2 && f + 2 < frames.size() && frames[f+1].never && !frames[f+2].stale) begin
        push_timeline(frames[f+2]);
        next_push++;
      end
      $display("[%0t] frame %0d%s%s%s%s", $time, fr.number,
               fr.never ? " (cut before its boundary)" : fr.checked ? "" : " (stale)",
               fr.cut < FRAME_WORDS ? $sformatf(" (line down at %0d for %0d cycles, boundary offset %0d)", fr.cut,
                                                fr.down, boundary_offset) : "",
               fr.window_len > 0 ? $sformatf(" (window %0d)", fr.window_len) : "",
               fr.bursts.size() > 0 ? $sformatf(" (%0d bursts)", fr.bursts.size()) : "");
      if (fr.never) continue;
      report_hold = fr.hold_reports;
      for (int t = 0; t < fr.cut; t++) begin
        send_entry(fr.entries[t], t >= fr.dense_from && t <= fr.dense_to);
        if (t == fr.pause_at) repeat (fr.pause_cycles) @(negedge clk);
        if (t == fr.release_at) report_hold = 1'b0;
        if (t == 50 && next_push == f) begin
          push_timeline(fr);
          next_push++;
          if (f + 1 < frames.size() && !frames[f+1].stale) begin
            push_timeline(frames[f+1]);
            next_push++;
          end
        end
      end
      if (fr.cut < FRAME_WORDS) begin
        repeat (fr.settle) @(negedge clk);
        line_down_cycles = fr.down;
        line_up = 1'b0;
        // Let the held reports go while the line is down
        repeat (fr.down / 2) @(negedge clk);
        report_hold = 1'b0;
        repeat (fr.down - fr.down / 2) @(negedge clk);
        line_up = 1'b1;
        repeat (fr.settle / 2) @(negedge clk);
        for (int i = 0; i < boundary_offset; i++) begin
          logic [`ELD_LINE_ENTRY_W-1:0] entry;
          entry = '0;
          entry[`ELD_LINE_FRAME_START] = (i == 0);
          send_entry(entry);
        end
      end
    end
  endtask

  task automatic reset_lane();
    @(negedge clk);
    rst = 1'b1;
    line_valid = 1'b0;
    line_entry = '0;
    line_up = 1'b1;
    port_active = 1'b1;
    sup_tolerance = 4'(tolerance);
    sup_margin = 8'(margin);
    sup_release = 8'(release_words);
    sup_filter = 12'(filter);
    sup_rogue_count = 2'(rogue_count);
    timeline.delete();
    frames.delete();
    w_valid = 1'b0;
    spill_pos.delete();
    spill_word.delete();
    expected_ranged = 0;
    expected_failed = 0;
    boundary_offset = OFFSET;
    alloc_len_max = 40;
    worst_header = 0;
    worst_record = 0;
    least_boundary = -1;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (5) @(negedge clk);
  endtask

  task automatic finish_phase(string name, int on_time_before);
    repeat (400) @(negedge clk);
    if (expected_reports.size() != 0) begin
      $error("%s: %0d reports not seen, next galloc %0d frame %0d boundary %0d", name,
             expected_reports.size(), expected_reports[0].galloc, expected_reports[0].frame,
             expected_reports[0].boundary);
      errors++;
    end
    if (expected_payload.size() != 0) begin
      $error("%s: %0d payload items not seen, next galloc %0d", name, expected_payload.size(),
             expected_payload[0].galloc);
      errors++;
    end
    if (expected_drift.size() != 0) begin
      $error("%s: %0d drift samples not seen", name, expected_drift.size());
      errors++;
    end
    if (expected_disc.size() != 0 || expected_range.size() != 0) begin
      $error("%s: %0d discovery responses and %0d ranged ONUs not seen", name, expected_disc.size(),
             expected_range.size());
      errors++;
    end
    if (int'(ranged_count) != expected_ranged || int'(failed_count) != expected_failed) begin
      $error("%s: RANGING %0d ranged %0d failed, expected %0d %0d", name, ranged_count, failed_count,
             expected_ranged, expected_failed);
      errors++;
    end
    foreach (seen_outcomes[code]) $display("  ranging outcome %h: %0d windows", code, seen_outcomes[code]);
    foreach (expected_events[key]) begin
      $error("%s: event code %h addr %h not seen", name, key[71:64], key[63:0]);
      errors++;
    end
    expected_events.delete();
    if (int'(burst_count) != expected_on_time) begin
      $error("%s: on-time count %0d, expected %0d", name, burst_count, expected_on_time);
      errors++;
    end
    if (event_dropped != 0) begin
      $error("%s: %0d events dropped", name, event_dropped);
      errors++;
    end
    $display(
        "[%0t] %s done: %0d reports (%0d missing), %0d payload items, %0d events, %0d window results, %0d on time, errors %0d",
        $time, name, seen_reports, seen_missing, seen_payload, seen_events, seen_window, burst_count,
        errors);
    foreach (class_seen[code]) $display("  class %h: %0d bursts", code, class_seen[code]);
    class_seen.delete();
    if (least_boundary >= 0) begin
      $display("  after line resets of %0d cycles or more: header after at most %0d, first record after at most %0d, boundary after at least %0d cycles",
               MIN_RESET_CYCLES, worst_header, worst_record, least_boundary);
    end
    if (on_time_before < 0) expected_on_time = 0;
  endtask

  // Evaluate every planned frame in order
  task automatic evaluate_all();
    bit previous;
    previous = 1'b0;
    foreach (frames[f]) begin
      if (!frames[f].never) render(frames[f]);
      expected_reports.push_back('{word0: 'x, word1: 'x, frame: frames[f].number, galloc: 'x,
                                 missing: 0, fec: 0, rate: 0, boundary: 1'b1});
      evaluate(frames[f], previous);
      window_frame(frames[f]);
      previous = frames[f].checked && frames[f].marked;
    end
  endtask

  // Fill a frame with bursts of the given offsets
  task automatic fill_offsets(frame_t fr, int offsets[$], int pre);
    foreach (offsets[i]) begin
      burst_t b;
      if (!fits(fr, 2)) break;
      b = add_burst(fr, pre, $urandom_range(0, 3), $urandom_range(1, 2), offsets[i]);
      b.intent = intent_of_offset(offsets[i], b.m);
    end
  endtask

  // End the last burst exactly at the quiet window, so its span reaches into it
  task automatic fill_to_quiet(frame_t fr);
    burst_t b;
    int length;
    b = add_burst(fr, 6, 1, 1, 0);
    length = fr.quiet_start - b.alloc_start[0] - 2;
    b.alloc_len[0] = length;
    b.e = fr.quiet_start;
    b.intent = 0;
  endtask

  task automatic fill_random(frame_t fr);
    while (fits(
        fr, 3
    )) begin
      burst_t b;
      b = add_burst(
          fr,
          $urandom_range(
              4, 16
          ),
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              1, 3
          ),
          $urandom_range(
              0, 2
          ) == 0 ? $urandom_range(
              0, 2 * margin + 4
          ) - margin - 2 : $urandom_range(
              0, 2 * tolerance) - tolerance
      );
      case ($urandom_range(
          0, 9
      ))
        0: b.trunc_at = $urandom_range(b.x + 1, b.e - 1);
        1: b.delim2_at = $urandom_range(b.x + 2, b.e - 1);
        2: b.uncorr_at = $urandom_range(b.x + 1, b.e - 1);
        3: b.absent = 1'b1;
        default: ;
      endcase
    end
  endtask

  // Random traffic of both rates, one burst in six at the other rate than its map
  task automatic fill_random_rates(frame_t fr);
    while (fits(fr, 3)) begin
      burst_t b;
      bit rate;
      bit rx_rate;
      int offset;
      rate = 1'($urandom());
      rx_rate = ($urandom_range(0, 5) == 0) ? !rate : rate;
      offset = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 2 * margin + 4) - margin - 2
          : $urandom_range(0, 2 * tolerance) - tolerance;
      b = add_burst_rate(fr, $urandom_range(4, 16), $urandom_range(0, 3), $urandom_range(1, 3), offset, rate,
                         rx_rate);
      case ($urandom_range(0, 9))
        0: b.trunc_at = $urandom_range(b.x + 1, b.e - 1);
        1: b.delim2_at = $urandom_range(b.x + 2, b.e - 1);
        2: b.uncorr_at = $urandom_range(b.x + 1, b.e - 1);
        3: b.absent = 1'b1;
        default: ;
      endcase
    end
  endtask

  function automatic response_t at_rate(response_t resp, bit rate);
    resp.rate = rate;
    return resp;
  endfunction

  // The receiver shows the other rate at the response's delimiter
  function automatic response_t wrong_rate(response_t resp);
    resp.wrong_rate = 1'b1;
    return resp;
  endfunction

  // Phase G: 25G bursts, reports and payload, bursts at the other rate than their map
  // both ways, and windows of both rates with responses at either rate
  task automatic phase_rates();
    frame_t fr;
    burst_t b;
    burst_t prev;
    guard = 8;
    release_words = 1;
    margin = 6;
    tolerance = 2;
    filter = 16;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    expected_on_time = 0;
    $display("[%0t] phase G: dual-rate bursts and windows", $time);

    // 25G bursts with offsets swept across and beyond the window
    for (int round = 0; round < 2; round++) begin
      fr = new_frame(0, 0);
      for (int d = -margin - 2; d <= margin + 2 && fits(fr, 2); d++) begin
        b = add_burst_rate(fr, 4 + 8 * round, $urandom_range(0, 3), $urandom_range(1, 2), d, 1'b1, 1'b1);
        b.intent = intent_of_offset(d, b.m);
      end
      frames.push_back(fr);
    end

    // Rate mismatch both ways, on time, early, late and cut short
    fr = new_frame(0, 0);
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b0, 1'b1);
    b.intent = `ELD_IERR_RATE_MISMATCH;
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b1, 1'b0);
    b.intent = `ELD_IERR_RATE_MISMATCH;
    b = add_burst_rate(fr, 8, 1, 2, -4, 1'b1, 1'b0);
    b.intent = `ELD_IERR_RATE_MISMATCH;
    b = add_burst_rate(fr, 8, 1, 2, 4, 1'b0, 1'b1);
    b.intent = `ELD_IERR_RATE_MISMATCH;
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b1, 1'b0);
    b.trunc_at = b.alloc_start[0] + 5;
    b.intent = `ELD_IERR_RATE_MISMATCH;
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b0, 1'b1);
    b.trunc_at = b.alloc_start[1] + 1;
    b.intent = `ELD_IERR_RATE_MISMATCH;
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b0, 1'b1);
    b.trunc_at = b.alloc_start[1];
    b.intent = `ELD_IERR_RATE_MISMATCH;
    b = add_burst_rate(fr, 8, 1, 2, 2, 1'b1, 1'b1);
    b.intent = 0;
    frames.push_back(fr);

    // Overlapping wins over rate mismatch, and 25G bursts cut short in and after their report
    fr = new_frame(0, 0);
    prev = add_burst_rate(fr, 8, 1, 1, 0, 1'b1, 1'b1);
    b = add_burst_rate(fr, 8, 1, 2, -3, 1'b0, 1'b1);
    prev.signal_to = b.s + b.offset + 1;
    b.intent = `ELD_IERR_OVERLAP;
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b1, 1'b0);
    b.delim2_at = b.alloc_start[1] + 3;
    b.intent = `ELD_IERR_OVERLAP;
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b1, 1'b1);
    b.trunc_at = b.alloc_start[1];
    b.intent = `ELD_IERR_TRUNCATED;
    b = add_burst_rate(fr, 8, 1, 2, 3, 1'b1, 1'b1);
    b.trunc_at = b.alloc_start[0] + 1;
    b.intent = `ELD_IERR_TRUNCATED;
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b1, 1'b1);
    b.delim2_at = b.alloc_start[1];
    b.intent = `ELD_IERR_OVERLAP;
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b1, 1'b1);
    b.uncorr_at = b.alloc_start[0];
    b.intent = 0;
    b = add_burst_rate(fr, 8, 1, 2, 3, 1'b1, 1'b1);
    b.uncorr_at = b.alloc_start[1] + 4;
    b.intent = `ELD_IERR_LATE;
    b = add_burst_rate(fr, 8, 1, 1, 0, 1'b0, 1'b0);
    b.intent = 0;
    b = add_burst_rate(fr, 8, 1, 1, 0, 1'b1, 1'b1);
    b.intent = 0;
    frames.push_back(fr);

    // 25G windows: a good ranging response, responses at the other rate, and discovery
    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_rate = 1'b1;
    fr.window_onu = 21;
    fr.responses.push_back(at_rate(ranging_response(25, 21, 1'b1, 2), 1'b1));
    fill_random_rates(fr);
    frames.push_back(fr);
    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_rate = 1'b1;
    fr.window_onu = 22;
    fr.responses.push_back(at_rate(ranging_response(25, 22, 1'b1, 2), 1'b0));
    frames.push_back(fr);
    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_onu = 23;
    fr.responses.push_back(at_rate(ranging_response(25, 23, 1'b1, 2), 1'b1));
    frames.push_back(fr);
    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_rate = 1'b1;
    fr.window_onu = 24;
    fr.responses.push_back(at_rate(ranging_response(25, 24, 1'b0, 2), 1'b1));
    frames.push_back(fr);
    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_rate = 1'b1;
    fr.window_onu = 25;
    fr.responses.push_back(at_rate(ranging_response(25, 99, 1'b1, 2), 1'b1));
    frames.push_back(fr);
    fr = new_frame(200, `ELD_WIN_DISCOVERY);
    fr.window_rate = 1'b1;
    fr.responses.push_back(at_rate(discovery_response(20, 1'b1, 3), 1'b1));
    fr.responses.push_back(at_rate(discovery_response(50, 1'b0, 3), 1'b1));
    fr.responses.push_back(at_rate(discovery_response(80, 1'b1, 3), 1'b0));
    fr.responses.push_back(at_rate(discovery_response(110, 1'b1, 3), 1'b1));
    fr.responses.push_back(at_rate(discovery_response(140, 1'b1, 1), 1'b1));
    fr.responses.push_back(at_rate(discovery_response(142, 1'b1, 3), 1'b1));
    fr.responses.push_back(wrong_rate(at_rate(discovery_response(170, 1'b1, 3), 1'b1)));
    frames.push_back(fr);

    // Good responses in the window's own format whose delimiter shows the other rate
    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_rate = 1'b1;
    fr.window_onu = 26;
    fr.responses.push_back(wrong_rate(at_rate(ranging_response(25, 26, 1'b1, 2), 1'b1)));
    frames.push_back(fr);
    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_onu = 27;
    fr.responses.push_back(wrong_rate(at_rate(ranging_response(25, 27, 1'b1, 2), 1'b0)));
    frames.push_back(fr);
    fr = new_frame(100, `ELD_WIN_DISCOVERY);
    fr.responses.push_back(wrong_rate(at_rate(discovery_response(30, 1'b1, 3), 1'b0)));
    fr.responses.push_back(at_rate(discovery_response(60, 1'b1, 3), 1'b0));
    frames.push_back(fr);

    // A 25G ranging response across the boundary into the window's remainder
    fr = new_frame(FRAME_WORDS + 500, `ELD_WIN_RANGING);
    fr.window_rate = 1'b1;
    fr.window_onu = 31;
    fr.responses.push_back(at_rate(ranging_response(FRAME_WORDS - 1, 31, 1'b1, 2), 1'b1));
    frames.push_back(fr);
    fr = new_frame(500, `ELD_WIN_RANGING);
    fr.window_cont = 1'b1;
    fr.window_rate = 1'b1;
    fr.window_onu = 31;
    fill_random_rates(fr);
    frames.push_back(fr);

    // A line reset cuts a rate-mismatched burst, which stays rate mismatch
    fr = new_frame(0, 0);
    b = add_burst_rate(fr, 8, 1, 2, 0, 1'b1, 1'b1);
    b.intent = 0;
    b = add_burst_rate(fr, 8, 1, 3, 0, 1'b0, 1'b1);
    b.intent = `ELD_IERR_RATE_MISMATCH;
    fr.cut = b.alloc_start[1] + 6;
    fr.down = 30;
    frames.push_back(fr);

    // Random traffic of both rates
    for (int r = 0; r < 6; r++) begin
      fr = new_frame(0, 0);
      fill_random_rates(fr);
      frames.push_back(fr);
    end

    evaluate_all();
    run_frames(0);
    if (!class_seen.exists(`ELD_IERR_RATE_MISMATCH)) begin
      $error("phase G: no burst reached rate mismatch");
      errors++;
    end
    finish_phase("phase G", 0);
  endtask

  // Phase A: guard 8, release 1, margin 6 and a count of 1
  task automatic phase_a();
    frame_t fr;
    burst_t b;
    burst_t prev;
    int offsets[$];
    guard = 8;
    release_words = 1;
    margin = 6;
    tolerance = 2;
    filter = 16;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    expected_on_time = 0;

    // Offsets swept across and beyond the window
    for (int round = 0; round < 2; round++) begin
      fr = new_frame(0, 0);
      offsets.delete();
      for (int d = -margin - 2; d <= margin + 2; d++) offsets.push_back(d);
      fill_offsets(fr, offsets, 4 + 8 * round);
      frames.push_back(fr);
    end

    // The early burst whose own preamble fills its window start
    fr = new_frame(0, 0);
    for (int i = 0; i < 6; i++) begin
      b = add_burst(fr, 12, 1, 1, (i % 2 == 0) ? -6 : 0);
      b.release_words = release_words;
      b.intent = (i % 2 == 0) ? `ELD_IERR_EARLY : 0;
    end
    frames.push_back(fr);

    // Precedence pairs
    fr = new_frame(0, 0);
    prev = add_burst(fr, 8, 1, 1, 0);
    b = add_burst(fr, 8, 1, 1, 0);
    b.absent = 1'b1;
    b.intent = `ELD_IERR_MISSING;
    prev.signal_to = b.e + 4;
    prev = add_burst(fr, 8, 1, 2, 0);
    b = add_burst(fr, 8, 1, 2, -3);
    prev.signal_to = b.s + b.offset + 1;
    b.trunc_at = b.alloc_start[0] + 10;
    b.intent = `ELD_IERR_OVERLAP;
    b = add_burst(fr, 8, 1, 2, -4);
    b.trunc_at = b.alloc_start[1] + 5;
    b.intent = `ELD_IERR_TRUNCATED;
    b = add_burst(fr, 8, 1, 2, 4);
    b.trunc_at = b.alloc_start[0] + 1;
    b.intent = `ELD_IERR_TRUNCATED;
    b = add_burst(fr, 8, 1, 2, 0);
    b.delim2_at = b.alloc_start[1] + 7;
    b.intent = `ELD_IERR_OVERLAP;
    b = add_burst(fr, 8, 1, 2, 5);
    b.delim2_at = b.alloc_start[0] + 1;
    b.trunc_at = b.alloc_start[0] + 12;
    b.intent = `ELD_IERR_OVERLAP;
    b = add_burst(fr, 8, 1, 2, 0);
    b.uncorr_at = b.alloc_start[0] + 1;
    b.intent = 0;
    b = add_burst(fr, 8, 1, 2, 3);
    b.uncorr_at = b.alloc_start[1] + 6;
    b.intent = `ELD_IERR_LATE;
    frames.push_back(fr);

    // Discovery and ranging windows
    fr = new_frame(60, `ELD_WIN_DISCOVERY);
    for (int r = 0; r < 2; r++) begin
      response_t resp;
      resp = new();
      resp.delim = 20 + 28 * r;
      resp.words.push_back($urandom());
      resp.words.push_back($urandom());
      resp.words.push_back({16'h0000, 16'($urandom())});
      fr.responses.push_back(resp);
    end
    offsets = '{0, 1, -1, 0};
    fill_offsets(fr, offsets, 8);
    frames.push_back(fr);
    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_onu = 42;
    begin
      response_t resp;
      resp = new();
      resp.delim = 25;
      resp.words.push_back(32'd42);
      resp.words.push_back({16'h0000, crc16({32'd42, 16'h0000})});
      fr.responses.push_back(resp);
    end
    offsets = '{0, 2};
    fill_offsets(fr, offsets, 8);
    frames.push_back(fr);

    add_window_frames();

    // Energy at the quiet window edges
    for (int c = 0; c < 8; c++) begin
      fr = new_frame(0, 0);
      offsets = '{0, 0, 0};
      fill_offsets(fr, offsets, 6);
      if (c == 7) fill_to_quiet(fr);
      case (c)
        0: begin
          fr.energy_from.push_back(fr.quiet_start);
          fr.energy_to.push_back(fr.quiet_start + filter);
        end
        1: begin
          fr.energy_from.push_back(fr.quiet_start);
          fr.energy_to.push_back(fr.quiet_start + filter - 1);
        end
        2: begin
          fr.energy_from.push_back(FRAME_WORDS - filter - 1);
          fr.energy_to.push_back(FRAME_WORDS - 1);
        end
        3: begin
          fr.energy_from.push_back(FRAME_WORDS - filter);
          fr.energy_to.push_back(FRAME_WORDS - 1);
        end
        4: begin
          fr.energy_from.push_back(fr.quiet_start - 5);
          fr.energy_to.push_back(fr.quiet_start - 5 + filter);
        end
        7: begin
          fr.energy_from.push_back(fr.quiet_start);
          fr.energy_to.push_back(fr.quiet_start + filter);
        end
        5: begin
          fr.energy_from.push_back(frame_cursor(fr) + margin + release_words + 2);
          fr.energy_to.push_back(frame_cursor(fr) + margin + release_words + 2 + filter);
        end
        default: begin
          fr.energy_from.push_back(frame_cursor(fr) + margin + release_words - 1);
          fr.energy_to.push_back(frame_cursor(fr) + margin + release_words - 1 + filter);
        end
      endcase
      frames.push_back(fr);
    end

    // Random traffic
    for (int r = 0; r < 4; r++) begin
      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    evaluate_all();
    run_frames(0);
    finish_phase("phase A", 0);
  endtask

  // Responses to windows: good or with one bit flipped, with a number of words
  function automatic response_t ranging_response(int delim, int onu, bit good, int words);
    response_t resp;
    logic [31:0] word0;
    logic [31:0] word1;
    resp = new();
    resp.delim = delim;
    word0 = {24'h000000, 8'(onu)};
    word1 = {16'h0000, crc16({word0, 16'h0000})};
    if (!good) word1[$urandom_range(0, 15)] ^= 1'b1;
    if (words > 0) resp.words.push_back(word0);
    if (words > 1) resp.words.push_back(word1);
    return resp;
  endfunction

  function automatic response_t discovery_response(int delim, bit good, int words);
    response_t resp;
    logic [31:0] sn_high;
    logic [31:0] sn_low;
    logic [31:0] last;
    resp = new();
    resp.delim = delim;
    sn_high = $urandom();
    sn_low = $urandom();
    last = {16'h0000, crc16_words({sn_high, sn_low, 16'h0000}, 80)};
    if (!good) last[$urandom_range(0, 15)] ^= 1'b1;
    if (words > 0) resp.words.push_back(sn_high);
    if (words > 1) resp.words.push_back(sn_low);
    if (words > 2) resp.words.push_back(last);
    return resp;
  endfunction

  // Windows that run into the next frame, every ranging outcome and quiet-window marking
  task automatic add_window_frames();
    frame_t fr;
    int offsets[$];

    // A ranging response straddles the boundary; the second response is ignored
    fr = new_frame(FRAME_WORDS + 2000, `ELD_WIN_RANGING);
    fr.window_onu = 77;
    fr.responses.push_back(ranging_response(FRAME_WORDS - 2, 77, 1'b1, 2));
    frames.push_back(fr);
    fr = new_frame(2000, `ELD_WIN_RANGING);
    fr.window_cont = 1'b1;
    fr.window_onu = 77;
    fr.responses.push_back(ranging_response(300, 77, 1'b1, 2));
    offsets = '{0, 1};
    fill_offsets(fr, offsets, 8);
    frames.push_back(fr);

    // Discovery in both parts, a second delimiter cutting a response, and a withheld next map
    fr = new_frame(FRAME_WORDS + 1500, `ELD_WIN_DISCOVERY);
    fr.responses.push_back(discovery_response(1000, 1'b1, 3));
    fr.responses.push_back(discovery_response(1100, 1'b0, 3));
    fr.responses.push_back(discovery_response(2000, 1'b1, 1));
    fr.responses.push_back(discovery_response(2002, 1'b1, 3));
    frames.push_back(fr);
    fr = new_frame(1500, `ELD_WIN_DISCOVERY);
    fr.window_cont = 1'b1;
    fr.withheld = 1'b1;
    fr.responses.push_back(discovery_response(500, 1'b1, 3));
    fr.responses.push_back(discovery_response(1500 - 2, 1'b1, 3));
    frames.push_back(fr);

    // Each outcome of a ranging window that ends in its own frame
    for (int c = 0; c < 5; c++) begin
      fr = new_frame(400, `ELD_WIN_RANGING);
      fr.window_onu = 5 + c;
      case (c)
        0: ;
        1: fr.responses.push_back(ranging_response(60, 99, 1'b1, 2));
        2: fr.responses.push_back(ranging_response(60, 6, 1'b0, 2));
        3: fr.responses.push_back(ranging_response(60, 8, 1'b1, 1));
        default: fr.responses.push_back(ranging_response(397, 9, 1'b1, 2));
      endcase
      offsets = '{0, 0};
      fill_offsets(fr, offsets, 8);
      frames.push_back(fr);
    end

    // A withheld own map loses its ranging window and takes no response
    fr = new_frame(400, `ELD_WIN_RANGING);
    fr.withheld = 1'b1;
    fr.window_onu = 12;
    fr.responses.push_back(ranging_response(60, 12, 1'b1, 2));
    frames.push_back(fr);

    // Energy in a quiet window that a window runs through: at its last position, before it,
    // and a response meeting energy at the frame's end
    for (int c = 0; c < 3; c++) begin
      fr = new_frame(FRAME_WORDS, `ELD_WIN_DISCOVERY);
      case (c)
        0: begin
          fr.energy_from.push_back(FRAME_WORDS - filter - 1);
          fr.energy_to.push_back(FRAME_WORDS - 1);
        end
        1: begin
          fr.energy_from.push_back(fr.quiet_start);
          fr.energy_to.push_back(fr.quiet_start + filter + 5);
        end
        default: begin
          fr.responses.push_back(discovery_response(FRAME_WORDS - 4, 1'b1, 3));
          fr.energy_from.push_back(FRAME_WORDS - 4 - 17 - filter);
          fr.energy_to.push_back(FRAME_WORDS - 4 - 17);
        end
      endcase
      frames.push_back(fr);
    end
    fr = new_frame(0, 0);
    offsets = '{0, 0};
    fill_offsets(fr, offsets, 8);
    frames.push_back(fr);
  endtask

  // Phase B: guard 16, release 4, margin 8, count 2, stale frames, stuck lasers and a line drop
  task automatic phase_b();
    frame_t fr;
    burst_t b;
    int stuck_points[$];
    int offsets[$];
    guard = 16;
    release_words = 4;
    margin = 8;
    tolerance = 2;
    filter = 32;
    rogue_count = 2;
    quiet = 2 * filter + 2 * margin + 16;
    reset_lane();
    expected_on_time = 0;

    for (int r = 0; r < 2; r++) begin
      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    // A long ranging window whose next frame is never mapped loses its remainder
    fr = new_frame(FRAME_WORDS + 2500, `ELD_WIN_RANGING);
    fr.window_onu = 21;
    frames.push_back(fr);

    // A frame whose timeline arrives after its boundary
    fr = new_frame(0, 0);
    fill_random(fr);
    fr.stale   = 1'b1;
    fr.checked = 1'b0;
    frames.push_back(fr);
    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    // Stuck lasers from swept points, held for three frames
    stuck_points = '{10, 1500, FRAME_WORDS - quiet - 5, FRAME_WORDS - 30};
    foreach (stuck_points[i]) begin
      int from;
      from = frames.size();
      for (int k = 0; k < 3; k++) begin
        fr = new_frame(0, 0);
        offsets = '{0, 0, 0, 0};
        fill_offsets(fr, offsets, 8);
        foreach (fr.bursts[j]) fr.bursts[j].intent = -1;
        fr.energy_from.push_back(k == 0 ? stuck_points[i] : 0);
        fr.energy_to.push_back(FRAME_WORDS - 1);
        frames.push_back(fr);
      end
      fr = new_frame(0, 0);
      offsets = '{0, 0};
      fill_offsets(fr, offsets, 8);
      frames.push_back(fr);
    end

    // The line drops in the middle of a burst
    fr = new_frame(0, 0);
    offsets = '{0, 3, -3, 0, 0};
    fill_offsets(fr, offsets, 8);
    b = fr.bursts[2];
    fr.cut = b.alloc_start[0] + b.offset + 9;
    b.intent = `ELD_IERR_TRUNCATED;
    frames.push_back(fr);

    // Drop the line in a payload, between report words and at a report's first word
    for (int c = 0; c < 3; c++) begin
      fr = new_frame(0, 0);
      offsets = '{0, 0};
      fill_offsets(fr, offsets, 8);
      b = add_burst(fr, 8, 1, 3, (c == 0) ? 2 : -2);
      fr.cut = (c == 0) ? b.alloc_start[0] + b.offset + 9
             : (c == 1) ? b.alloc_start[1] + b.offset + 1 : b.alloc_start[1] + b.offset;
      b.intent = `ELD_IERR_TRUNCATED;
      frames.push_back(fr);
    end
    for (int r = 0; r < 2; r++) begin
      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    // The line drops during a ranging window
    fr = new_frame(2500, `ELD_WIN_RANGING);
    fr.window_onu = 33;
    fr.cut = 1500;
    frames.push_back(fr);
    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    cut_reports = 0;
    cut_discards = 0;
    evaluate_all();

    // The line drops must leave a report with its second word never reached, and
    // allocations after the drop that take no report
    $display("phase B: %0d reports lie across a line drop and %0d allocations after one", cut_reports,
             cut_discards);
    if (cut_reports < 1 || cut_discards < 4) begin
      $error("phase B: only %0d reports across a line drop and %0d allocations after one", cut_reports,
             cut_discards);
      errors++;
    end

    // Every stuck laser must be declared within two frames of its start
    for (int f = 0; f + 2 < frames.size(); f++) begin
      if (frames[f].energy_from.size() > 0 && frames[f].energy_to[0] == FRAME_WORDS - 1
          && frames[f].energy_from[0] != 0) begin
        int delay;
        delay = -1;
        for (int g = f + 2; g >= f; g--) begin
          if (frames[g].declared_at >= 0)
            delay = (g - f) * FRAME_WORDS + frames[g].declared_at - frames[f].energy_from[0];
        end
        if (delay < 0 || delay > 2 * FRAME_WORDS) begin
          $error("stuck laser from frame %0d position %0d is declared after %0d words", f,
                 frames[f].energy_from[0], delay);
          errors++;
        end else begin
          $display("stuck laser from frame %0d position %0d declared after %0d words", f,
                   frames[f].energy_from[0], delay);
        end
      end
    end

    run_frames(0);
    finish_phase("phase B", 0);
  endtask

  // Phase C: the widest window the margin rule allows, guard 13, release 0, margin 12.
  // A late burst is followed by an early one whose delimiter falls in the late burst's
  // last allocation or on its last word, so the next walk starts as the late one ends.
  task automatic phase_c();
    frame_t fr;
    burst_t late;
    burst_t early;
    burst_t b;
    guard = 13;
    release_words = 0;
    margin = 12;
    tolerance = 2;
    filter = 16;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    expected_on_time = 0;

    // Sweep the early burst's delimiter over the late burst's last allocation
    for (int round = 0; round < 2; round++) begin
      fr = new_frame(0, 0);
      for (int d = -margin; d <= -6; d++) begin
        b = add_burst(fr, 4, 0, 1, 0);
        b.intent = 0;
        late = add_burst(fr, 4, 0, 2 + round, margin);
        late.release_words = 0;
        late.intent = `ELD_IERR_OVERLAP;
        early = add_burst(fr, 4, 0, 1 + round, d);
        early.intent = `ELD_IERR_OVERLAP;
        // The early delimiter lands on the late burst's last word when d is -6
        if (early.x + early.offset >= late.e + late.offset ||
            early.x + early.offset < late.alloc_start[late.alloc_id.size()-1] + late.offset) begin
          $error("phase C: delimiter at %0d is outside the last allocation %0d to %0d",
                 early.x + early.offset, late.alloc_start[late.alloc_id.size()-1] + late.offset,
                 late.e + late.offset - 1);
          errors++;
        end
      end
      b = add_burst(fr, 4, 0, 1, 0);
      b.intent = 0;
      frames.push_back(fr);
    end

    // The line drops in the last allocation of a burst
    fr = new_frame(0, 0);
    b = add_burst(fr, 4, 0, 1, 0);
    b = add_burst(fr, 4, 0, 2, 1);
    fr.cut = b.alloc_start[1] + b.offset + 9;
    b.intent = `ELD_IERR_TRUNCATED;
    frames.push_back(fr);
    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    evaluate_all();
    run_frames(0);
    finish_phase("phase C", 0);
  endtask

  // Phase D: margins above both limits, clamped per burst to guard 10, release 2 and each
  // burst's preamble. The search window is then the clamped one.
  task automatic phase_d();
    frame_t fr;
    int offsets[$];
    guard = 10;
    release_words = 2;
    margin = 200;
    tolerance = 2;
    filter = 24;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    expected_on_time = 0;

    for (int round = 0; round < 2; round++) begin
      fr = new_frame(0, 0);
      offsets.delete();
      for (int d = -10; d <= 10; d++) offsets.push_back(d);
      fill_offsets(fr, offsets, round == 0 ? 0 : 12);
      frames.push_back(fr);
    end

    // A guard below the release leaves a margin of 0
    guard = 2;
    fr = new_frame(0, 0);
    offsets.delete();
    for (int d = -2; d <= 2; d++) offsets.push_back(d);
    fill_offsets(fr, offsets, 4);
    // The release reaches the next preamble, so the classes come from the rules alone
    foreach (fr.bursts[k]) fr.bursts[k].intent = -1;
    frames.push_back(fr);

    evaluate_all();
    run_frames(0);
    finish_phase("phase D", 0);
  endtask

  // Phase E: a line reset after the global frame start and before the port's boundary
  // cuts a frame that carries the largest timeline, and the next frame must still be checked
  task automatic phase_e();
    frame_t fr;
    burst_t b;
    int downs[$];
    guard = 16;
    release_words = 4;
    margin = 8;
    tolerance = 2;
    filter = 32;
    rogue_count = 2;
    quiet = 2 * filter + 2 * margin + 16;
    reset_lane();
    expected_on_time = 0;

    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    // Sweep the cut over the words between the frame start and the boundary, and the reset
    // from the shortest that leaves the lane 12 cycles to the next boundary to a long one
    downs = '{6, 8, 16, 30};
    foreach (downs[i]) begin
      for (int k = 1; k < boundary_offset; k += (i == downs.size() - 1) ? 1 : 2) begin
        fr = new_frame(0, 0);
        fill_random(fr);
        fr.cut = FRAME_WORDS - boundary_offset + k;
        fr.down = downs[i];
        fr.settle = 2;
        frames.push_back(fr);

        // Header, ranging window, 256 bursts of two allocations, quiet window and trailer
        fr = new_frame(40, `ELD_WIN_RANGING);
        fr.window_onu = 40 + i;
        while (fr.bursts.size() < 256) b = add_burst(fr, 4, 0, 2, 0);
        fr.never = 1'b1;
        fr.checked = 1'b0;
        frames.push_back(fr);

        fr = new_frame(0, 0);
        fill_random(fr);
        frames.push_back(fr);
      end
    end

    // A reset just after the boundary ends a frame that has begun, with its whole
    // timeline still to come
    foreach (downs[i]) begin
      fr = new_frame(0, 0);
      while (fr.bursts.size() < 256) b = add_burst(fr, 4, 0, 2, 0);
      fr.cut = 1 + 4 * i;
      fr.down = downs[i];
      fr.settle = 2;
      frames.push_back(fr);

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    // A reset of one cycle still closes the cut frame with its boundary marker
    fr = new_frame(0, 0);
    fill_random(fr);
    fr.cut = FRAME_WORDS - boundary_offset + 2;
    fr.down = 1;
    fr.settle = 20;
    frames.push_back(fr);

    fr = new_frame(40, `ELD_WIN_RANGING);
    fr.window_onu = 40 + downs.size();
    while (fr.bursts.size() < 256) b = add_burst(fr, 4, 0, 2, 0);
    fr.never = 1'b1;
    fr.checked = 1'b0;
    frames.push_back(fr);

    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    // The last frame ends with no later header in the FIFO to skip to
    fr = new_frame(0, 0);
    while (fr.bursts.size() < 256) b = add_burst(fr, 4, 0, 2, 0);
    fr.cut = 3;
    fr.down = 6;
    fr.settle = 2;
    frames.push_back(fr);

    evaluate_all();
    run_frames(0);
    finish_phase("phase E", 0);

    // Cut the walk of a burst of 20 allocations at its third, with no later header
    // in the FIFO, and expect every allocation's missing report
    reset_lane();
    expected_on_time = 0;
    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    fr = new_frame(0, 0);
    b = add_burst(fr, 4, 0, 20, 0);
    fr.cut = b.alloc_start[2] + b.offset + 9;
    fr.down = 6;
    fr.settle = 2;
    frames.push_back(fr);

    evaluate_all();
    run_frames(0);
    finish_phase("phase E, cut walk with no later header", 0);
  endtask

  // Phase F: line resets of the specification's minimum at boundary offsets of 0 to 4
  // words. The lane sees 16 line cycles as 24 or 25 core cycles, and the boundary
  // entries follow the line's return at once. The ended frames carry a full timeline,
  // a walk cut in a burst of two or of 60 allocations, or a frame cut before the
  // boundary, and the next frame must be checked.
  task automatic phase_f();
    frame_t fr;
    burst_t b;
    int offsets[$];
    offsets = '{0, 2, 4};
    foreach (offsets[o]) begin
      guard = 16;
      release_words = 4;
      margin = 8;
      tolerance = 2;
      filter = 32;
      rogue_count = 2;
      quiet = 2 * filter + 2 * margin + 16;
      reset_lane();
      boundary_offset = offsets[o];
      expected_on_time = 0;

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);

      for (int down = MIN_RESET_CYCLES; down <= MIN_RESET_CYCLES + 1; down++) begin
        // Full timeline with the walk of a burst cut in its payload or between its report words
        fr = new_frame(40, `ELD_WIN_RANGING);
        fr.window_onu = 50 + down;
        while (fr.bursts.size() < 256) b = add_burst(fr, 4, 0, 2, 0);
        b = fr.bursts[3+4*o+2*(down-MIN_RESET_CYCLES)];
        fr.cut = (down == MIN_RESET_CYCLES) ? b.alloc_start[0] + b.offset + 9 : b.alloc_start[1] + b.offset + 1;
        fr.down = down;
        fr.settle = 1;
        frames.push_back(fr);

        fr = new_frame(0, 0);
        fill_random(fr);
        frames.push_back(fr);

        // Walk of a burst of 60 allocations cut at its 21st
        fr = new_frame(0, 0);
        b = add_burst(fr, 4, 0, 60, 0);
        fr.cut = b.alloc_start[20] + b.offset + 9;
        fr.down = down;
        fr.settle = 1;
        frames.push_back(fr);

        fr = new_frame(0, 0);
        fill_random(fr);
        frames.push_back(fr);

        // A frame cut before the boundary, whose next frame carries a full timeline
        if (boundary_offset >= 2) begin
          fr = new_frame(0, 0);
          fill_random(fr);
          fr.cut = FRAME_WORDS - boundary_offset + 1 + (down - MIN_RESET_CYCLES) * (boundary_offset - 2);
          fr.down = down;
          fr.settle = 1;
          frames.push_back(fr);

          fr = new_frame(40, `ELD_WIN_RANGING);
          fr.window_onu = 60 + down;
          while (fr.bursts.size() < 256) b = add_burst(fr, 4, 0, 2, 0);
          fr.never = 1'b1;
          fr.checked = 1'b0;
          frames.push_back(fr);

          fr = new_frame(0, 0);
          fill_random(fr);
          frames.push_back(fr);
        end
      end

      evaluate_all();
      run_frames(0);
      finish_phase($sformatf("phase F, boundary offset %0d", boundary_offset), 0);
    end
  endtask

  // Count the walks that wait behind a drain, by what the parser was doing when
  // the walk was handed, and those that a line fall ends while they wait
  int pend_from_walk;
  int pend_from_drain;
  int pend_fell;

  always @(posedge clk) begin
    if (!rst) begin
      if (u_dut.u_parse.pend_next && !u_dut.u_parse.pend_reg) begin
        if (u_dut.u_parse.state_reg == 2'd1) pend_from_walk++;
        else pend_from_drain++;
      end
      if (u_dut.u_parse.pend_fall_next && !u_dut.u_parse.pend_fall_reg) pend_fell++;
    end
  end

  // A burst's delimiter falls inside the walk of the burst before it, whose
  // wider gap gives it the larger margin, or just after the search window of a
  // missing burst with a long preamble. Either way the parser still owes the
  // earlier burst's allocations, and the new walk waits behind their drain. The
  // line pauses after the delimiter so the drain ends before the next word, or
  // falls while the walk waits, with the reports held back so the drain cannot
  // end first. The frame after each fall must be checked.
  task automatic phase_pend();
    frame_t fr;
    burst_t walked;
    burst_t next;
    burst_t b;
    int walks_before;
    guard = 16;
    release_words = 0;
    margin = 200;
    tolerance = 2;
    filter = 24;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    expected_on_time = 0;
    pend_from_walk = 0;
    pend_from_drain = 0;
    pend_fell = 0;

    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    for (int fall = 0; fall < 2; fall++) begin
      // From a walk: a late burst with a gap of 60 and a preamble of 40 takes a margin
      // of 58, and the next burst's delimiter lands in its second allocation of three
      alloc_len_max = 16;
      fr = new_frame(0, 0);
      if (!fall) begin
        guard = 16;
        b = add_burst(fr, 4, 0, 1, 0);
        b.intent = 0;
      end
      guard = 60;
      walked = add_burst(fr, 40, 0, 3, 30);
      walked.intent = `ELD_IERR_OVERLAP;
      guard = 10;
      next = add_burst(fr, 4, 0, 2, -9);
      next.intent = `ELD_IERR_OVERLAP;
      if (next.x + next.offset <= walked.alloc_start[1] + walked.offset ||
          next.x + next.offset >= walked.alloc_start[2] + walked.offset) begin
        $error("pending walk: delimiter at %0d is outside the second allocation %0d to %0d",
               next.x + next.offset, walked.alloc_start[1] + walked.offset,
               walked.alloc_start[2] + walked.offset - 1);
        errors++;
      end
      if (fall) begin
        fr.cut = next.x + next.offset + 1;
        fr.down = 30;
        fr.settle = 1;
        fr.hold_reports = 1'b1;
      end else begin
        fr.pause_at = next.x + next.offset;
        fr.pause_cycles = 12;
        guard = 16;
        b = add_burst(fr, 4, 0, 1, 0);
        b.intent = 0;
      end
      frames.push_back(fr);
      alloc_len_max = 40;

      guard = 16;
      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);

      // From a drain: a missing burst with a gap of 90 and a preamble of 63 takes a
      // margin of 81, which ends its window 10 words before the next burst's window ends
      alloc_len_max = 16;
      fr = new_frame(0, 0);
      guard = 90;
      walked = add_burst(fr, 63, 0, 4, 0);
      walked.absent = 1'b1;
      walked.intent = `ELD_IERR_MISSING;
      guard = 19;
      next = add_burst(fr, 2, 0, 2, 0);
      next.offset = walked.x + walked.m + 2 - next.x;
      next.intent = fall ? `ELD_IERR_TRUNCATED : `ELD_IERR_EARLY;
      fr.dense_from = walked.x + walked.m - 3;
      fr.dense_to = next.x + next.offset;
      if (fall) begin
        fr.cut = next.x + next.offset + 1;
        fr.down = 30;
        fr.settle = 1;
      end else begin
        fr.pause_at = next.x + next.offset;
        fr.pause_cycles = 12;
        guard = 16;
        b = add_burst(fr, 4, 0, 1, 0);
        b.intent = 0;
      end
      frames.push_back(fr);
      alloc_len_max = 40;

      guard = 16;
      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    evaluate_all();
    run_frames(0);
    finish_phase("pending walks", 0);
    $display("  walks waiting behind a drain: %0d from a walk, %0d from a drain, %0d ended by a line fall",
             pend_from_walk, pend_from_drain, pend_fell);
    if (pend_from_walk < 2 || pend_from_drain < 1 || pend_fell < 1) begin
      $error("pending walks: reached %0d from a walk, %0d from a drain and %0d at a line fall",
             pend_from_walk, pend_from_drain, pend_fell);
      errors++;
    end
  endtask

  // Count the entries that arrive while a walk waits with the line up
  int pend_words;

  always @(posedge clk) begin
    if (!rst && u_dut.u_parse.pend_reg && !u_dut.u_parse.pend_fall_reg && u_dut.ent_live) pend_words++;
  end

  // The next burst's delimiter comes 1 to 3 words after the search window of a
  // missing burst with a long preamble, and the line goes straight on after it.
  // The first case sends the words up to that delimiter back to back, the others
  // at the usual line rate. The new walk waits behind the missing burst's drain
  // while its first words arrive.
  task automatic phase_pend_probe();
    frame_t fr;
    burst_t missing;
    burst_t next;
    burst_t last;
    guard = 16;
    release_words = 0;
    margin = 200;
    tolerance = 2;
    filter = 24;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    expected_on_time = 0;
    pend_from_walk = 0;
    pend_from_drain = 0;
    pend_fell = 0;
    pend_words = 0;

    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    for (int c = 0; c < 4; c++) begin
      // Place a missing burst with a gap of 90 and a preamble of 63, which takes a
      // margin of 81, and the next burst found early just after its window
      alloc_len_max = 16;
      fr = new_frame(0, 0);
      guard = 90;
      missing = add_burst(fr, 63, 0, (c == 3) ? 3 : 4, 0);
      missing.absent = 1'b1;
      missing.intent = `ELD_IERR_MISSING;
      guard = 19;
      next = add_burst(fr, 2, 0, 2, 0);
      next.offset = missing.x + missing.m + ((c == 0) ? 2 : c) - next.x;
      next.intent = (next.offset < -tolerance) ? `ELD_IERR_EARLY : (next.offset > tolerance) ? `ELD_IERR_LATE : 0;
      if (c == 0) begin
        fr.dense_from = missing.x + missing.m - 3;
        fr.dense_to = next.x + next.offset;
      end
      guard = 16;
      last = add_burst(fr, 4, 0, 1, 0);
      last.intent = 0;
      frames.push_back(fr);
      alloc_len_max = 40;

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    evaluate_all();
    run_frames(0);
    finish_phase("walks waiting with no pause", 0);
    $display("  walks waiting behind a drain: %0d from a drain, %0d entries arrived while one waited",
             pend_from_drain, pend_words);
    if (pend_from_drain < 1) begin
      $error("walks waiting with no pause: no walk waited behind a drain");
      errors++;
    end
  endtask

  // Count the falls and walks that the entry queue holds behind earlier entries
  int queued_falls;
  int queued_walks;

  always @(posedge clk) begin
    if (!rst && u_dut.u_entry_queue.push) begin
      if (u_dut.line_fall) queued_falls++;
      if (u_dut.hand_walk) queued_walks++;
    end
  end

  // Words of a walk that waited behind a missing burst's drain are still in the
  // entry queue when the line falls, or when the next burst's delimiter ends
  // that walk in its only allocation. The cut walk must hand the report of the
  // words that came before the fall, and the ended walk must end at its own
  // word. The line runs back to back from the missing burst's window end.
  task automatic phase_entry_queue();
    frame_t fr;
    burst_t missing;
    burst_t next;
    burst_t third;
    burst_t last;
    guard = 16;
    release_words = 0;
    margin = 200;
    tolerance = 2;
    filter = 24;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    expected_on_time = 0;
    queued_falls = 0;
    queued_walks = 0;

    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    // Cut the line 2 to 6 words after the delimiter of the walk that waits
    for (int k = 0; k < 5; k++) begin
      alloc_len_max = 16;
      fr = new_frame(0, 0);
      guard = 90;
      missing = add_burst(fr, 63, 0, 4, 0);
      missing.absent = 1'b1;
      missing.intent = `ELD_IERR_MISSING;
      guard = 19;
      next = add_burst(fr, 2, 0, 2, 0);
      next.offset = missing.x + missing.m + 1 - next.x;
      fr.dense_from = missing.x + missing.m - 3;
      fr.dense_to = next.x + next.offset + 6;
      guard = 16;
      last = add_burst(fr, 4, 0, 1, 0);
      fr.cut = next.x + next.offset + 2 + k;
      fr.down = 30;
      fr.settle = 1;
      frames.push_back(fr);
      alloc_len_max = 40;

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    // With guards of 5, a late burst of one allocation waits behind the drain
    // and the early burst after it comes 16 or 17 words after its delimiter
    for (int k = 0; k < 2; k++) begin
      alloc_len_max = 16;
      fr = new_frame(0, 0);
      guard = 90;
      missing = add_burst(fr, 63, 0, 4, 0);
      missing.absent = 1'b1;
      missing.intent = `ELD_IERR_MISSING;
      guard = 5;
      next = add_burst(fr, 0, 0, 1, 0);
      next.offset = missing.x + missing.m + 1 - next.x;
      next.intent = `ELD_IERR_OVERLAP;
      third = add_burst(fr, 0, 0, 1, k - 4);
      fr.dense_from = missing.x + missing.m - 3;
      fr.dense_to = third.x + third.offset + 4;
      guard = 16;
      last = add_burst(fr, 4, 0, 1, 0);
      last.intent = 0;
      frames.push_back(fr);
      alloc_len_max = 40;

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    evaluate_all();
    run_frames(0);
    finish_phase("walks with queued words", 0);
    $display("  entry queue: %0d falls and %0d walks held behind earlier entries", queued_falls, queued_walks);
    if (queued_falls < 1 || queued_walks < 1) begin
      $error("walks with queued words: %0d falls and %0d walks held behind earlier entries", queued_falls,
             queued_walks);
      errors++;
    end
  endtask

  // Count what the entry queue holds back once a walk has ended: a missing
  // burst's drain handed into the queue, a tracker drain held back from the
  // parser by queued entries, and a line-reset marker waiting for them. A drain
  // counts as held back when it is handed without an entry within two cycles of
  // the queue emptying while the parser took drains.
  int queued_drains;
  int held_drains;
  int held_markers;
  int queue_most;
  int drain_blocked_age;

  always @(posedge clk) begin
    if (rst) begin
      drain_blocked_age <= 100;
    end else begin
      if (u_dut.u_entry_queue.push && u_dut.hand_drain) queued_drains++;
      if (u_dut.hand_drain && !u_dut.ent_live && drain_blocked_age <= 2) held_drains++;
      if (u_dut.cut_pending_reg && !u_dut.cut_decide_reg && !u_dut.entry_empty) held_markers++;
      if (int'(u_dut.u_entry_queue.count) > queue_most) queue_most = int'(u_dut.u_entry_queue.count);
      if (u_dut.parse_drain_open && !u_dut.entry_empty) drain_blocked_age <= 0;
      else if (drain_blocked_age < 100) drain_blocked_age <= drain_blocked_age + 1;
    end
  end

  // Keep words in the entry queue after a walk ends. A walk of one allocation
  // waits behind a missing burst's drain while the line runs back to back, so
  // the queue keeps the entries of that wait until the line slows. A second
  // missing burst ends its window right after that walk, so its drain is handed
  // into the queue. In the frames with a line fall, the line falls a few words
  // after that window, behind the queued words, with the records of the next
  // bursts still at the tracker. The port's boundary comes 2,400 words after the
  // line's frame start, so the fall also cuts the next frame and its marker
  // waits for the queue.
  task automatic phase_queue_after_walk();
    frame_t fr;
    burst_t b;
    burst_t missing;
    burst_t walked;
    burst_t after;
    guard = 16;
    release_words = 0;
    margin = 200;
    tolerance = 2;
    filter = 24;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    boundary_offset = FRAME_WORDS - 600;
    expected_on_time = 0;
    queued_drains = 0;
    held_drains = 0;
    held_markers = 0;
    queue_most = 0;

    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    for (int k = 0; k < 4; k++) begin
      alloc_len_max = 16;
      fr = new_frame(0, 0);

      // Place on-time bursts up to the line's frame start
      guard = 16;
      while (frame_cursor(fr) < 640) begin
        b = add_burst(fr, 4, 0, 4, 0);
        b.intent = 0;
      end

      // A missing burst whose margin of 81 ends its window just after the next
      // burst's delimiter, then the walked burst of one allocation
      guard = 90;
      missing = add_burst(fr, 63, 0, 4, 0);
      missing.absent = 1'b1;
      missing.intent = `ELD_IERR_MISSING;
      guard = 5;
      walked = add_burst(fr, 0, 0, 1, 0);
      walked.offset = missing.x + missing.m + 1 - walked.x;

      // A missing burst with a margin of 4 right after the walk
      after = add_burst(fr, 0, 0, 2, 0);
      after.absent = 1'b1;
      after.intent = `ELD_IERR_MISSING;
      guard = 16;
      b = add_burst(fr, 4, 0, 2, 0);
      b.intent = (k == 0) ? 0 : -1;
      b = add_burst(fr, 4, 0, 2, 0);
      b.intent = (k == 0) ? 0 : -1;
      fr.dense_from = missing.x + missing.m - 3;
      fr.dense_to = after.x + after.m + 12;
      if (k != 0) begin
        fr.cut = after.x + after.m + k;
        fr.down = 30;
        fr.settle = 1;
      end
      frames.push_back(fr);
      alloc_len_max = 40;

      // The fall cuts the next frame before its boundary
      if (k != 0) begin
        fr = new_frame(0, 0);
        fill_random(fr);
        fr.never = 1'b1;
        fr.checked = 1'b0;
        frames.push_back(fr);
      end

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    // A walk that waits behind a missing burst's drain is cut by a fall 2 to 4
    // words after its delimiter, after the line's frame start. The fall is
    // queued behind the walk's words, and the cut walk's report must go ahead
    // of the next frame's marker.
    for (int k = 0; k < 3; k++) begin
      alloc_len_max = 16;
      fr = new_frame(0, 0);
      guard = 16;
      while (frame_cursor(fr) < 640) begin
        b = add_burst(fr, 4, 0, 4, 0);
        b.intent = 0;
      end
      guard = 90;
      missing = add_burst(fr, 63, 0, 4, 0);
      missing.absent = 1'b1;
      missing.intent = `ELD_IERR_MISSING;
      guard = 19;
      walked = add_burst(fr, 2, 0, 2, 0);
      walked.offset = missing.x + missing.m + 1 - walked.x;
      guard = 16;
      b = add_burst(fr, 4, 0, 1, 0);
      fr.dense_from = missing.x + missing.m - 3;
      fr.dense_to = walked.x + walked.offset + 6;
      fr.cut = walked.x + walked.offset + 2 + k;
      fr.down = 30;
      fr.settle = 1;
      frames.push_back(fr);
      alloc_len_max = 40;

      fr = new_frame(0, 0);
      fill_random(fr);
      fr.never = 1'b1;
      fr.checked = 1'b0;
      frames.push_back(fr);

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    evaluate_all();
    run_frames(0);
    finish_phase("queued words after a walk", 0);
    $display("  entry queue: %0d drains handed into it, %0d drains and %0d marker cycles held back by it, at most %0d entries",
             queued_drains, held_drains, held_markers, queue_most);
    if (queued_drains < 1 || held_drains < 1 || held_markers < 1 || queue_most < 3) begin
      $error("queued words after a walk: %0d drains handed into the queue, %0d drains and %0d marker cycles held back, at most %0d entries",
             queued_drains, held_drains, held_markers, queue_most);
      errors++;
    end
  endtask

  // Count the entries that find no room to wait, and the reports dropped for them
  int overflows;
  int overflow_drops;

  always @(posedge clk) begin
    if (!rst) begin
      if (u_dut.u_entry_queue.overflow) overflows++;
      if (u_dut.rpt_drop) overflow_drops++;
    end
  end

  // Drive the entry queue past its room, which operation never does. A walk
  // waits behind the drain of the walk before it, which ends short of its last
  // allocation at the next delimiter and cannot hand that allocation's report
  // while the reports are held back. The line runs on, so the fourth entry of
  // the wait finds the queue full. The walk must end with its class, truncated,
  // rate mismatch or overlapping, drop the reports of both its allocations with
  // RPT_DROPPED and send nothing else, and the burst after it and the next
  // frame must be checked as usual. In the first two cases the walked burst
  // stops 5 words before the next delimiter, so that burst does not overlap.
  task automatic phase_overflow();
    frame_t fr;
    burst_t walked;
    burst_t next;
    burst_t b;
    int codes[3];
    guard = 16;
    release_words = 0;
    margin = 200;
    tolerance = 2;
    filter = 24;
    rogue_count = 1;
    quiet = 2 * filter + 2 * margin + 8;
    reset_lane();
    expected_on_time = 0;
    overflows = 0;
    overflow_drops = 0;
    codes = '{`ELD_IERR_TRUNCATED, `ELD_IERR_RATE_MISMATCH, `ELD_IERR_OVERLAP};

    // Switch a_entry_depth off for this phase only. It states that operation
    // never lets a fourth entry wait, which this phase breaks on purpose.
    // $assertoff would do, but Verilator applies it to every assertion.
    u_dut.u_entry_queue.u_order_checker.depth_check = 1'b0;

    fr = new_frame(0, 0);
    fill_random(fr);
    frames.push_back(fr);

    for (int k = 0; k < 3; k++) begin
      alloc_len_max = 16;
      fr = new_frame(0, 0);
      guard = 60;
      walked = add_burst(fr, 40, 0, 3, 30);
      walked.intent = `ELD_IERR_OVERLAP;
      if (k < 2) walked.trunc_at = walked.alloc_start[1] + 6;
      guard = 10;
      next = add_burst_rate(fr, 4, 0, 2, -9, 1'b0, k == 1);
      next.overflow = 1'b1;
      next.intent = codes[k];
      guard = 16;
      b = add_burst(fr, 4, 0, 2, 0);
      b.intent = 0;
      fr.hold_reports = 1'b1;
      fr.release_at = next.x + next.offset + 12;
      frames.push_back(fr);
      alloc_len_max = 40;

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);
    end

    evaluate_all();
    run_frames(0);
    finish_phase("entry queue overflow", 0);
    u_dut.u_entry_queue.u_order_checker.depth_check = 1'b1;
    $display("  entry queue: %0d entries found no room, %0d reports dropped", overflows, overflow_drops);
    if (overflows != 3 || overflow_drops != 6) begin
      $error("entry queue overflow: %0d entries found no room and %0d reports were dropped, expected 3 and 6",
             overflows, overflow_drops);
      errors++;
    end
  endtask

  // Line resets cut the walks of bursts of 60 and of 500 allocations at different
  // allocations: in a payload, between the report words and at the first report word,
  // and after a truncation or a second delimiter. The rest of each burst takes no
  // report, and the next frame must be checked.
  task automatic phase_cut_burst();
    frame_t fr;
    burst_t b;
    int offsets[$];
    int cut_allocs[$];
    int long_cut_allocs[$];
    offsets = '{OFFSET, 0};
    cut_allocs = '{0, 2, 31, 59};
    long_cut_allocs = '{2, 250, 498};
    foreach (offsets[o]) begin
      int downs[$];
      int count;
      guard = 16;
      release_words = 4;
      margin = 8;
      tolerance = 2;
      filter = 32;
      rogue_count = 2;
      quiet = 2 * filter + 2 * margin + 16;
      reset_lane();
      boundary_offset = offsets[o];
      expected_on_time = 0;
      cut_discards = 0;
      downs = '{30, MIN_RESET_CYCLES, MIN_RESET_CYCLES + 1};
      count = 0;

      fr = new_frame(0, 0);
      fill_random(fr);
      frames.push_back(fr);

      foreach (cut_allocs[i]) begin
        for (int w = 0; w < 3; w++) begin
          fr = new_frame(0, 0);
          b = add_burst(fr, 4, 0, 60, 0);
          fr.cut = b.alloc_start[cut_allocs[i]] + b.offset + ((w == 0) ? 9 : (w == 1) ? 1 : 0);
          fr.down = downs[count%3];
          fr.settle = (fr.down < 30) ? 1 : 2;
          count++;
          frames.push_back(fr);

          fr = new_frame(0, 0);
          fill_random(fr);
          frames.push_back(fr);
        end
      end

      // Bursts of 60 allocations whose parsing ends with the line up, by phy_valid low or
      // by a second delimiter in their third allocation, cut by the line 20 words later
      for (int w = 0; w < 2; w++) begin
        fr = new_frame(0, 0);
        b = add_burst(fr, 4, 0, 60, 0);
        if (w == 0) b.trunc_at = b.alloc_start[2] + 5;
        else b.delim2_at = b.alloc_start[2] + 5;
        fr.cut = b.alloc_start[2] + b.offset + 25;
        fr.down = downs[count%3];
        fr.settle = (fr.down < 30) ? 1 : 2;
        count++;
        frames.push_back(fr);

        fr = new_frame(0, 0);
        fill_random(fr);
        frames.push_back(fr);
      end

      foreach (long_cut_allocs[i]) begin
        alloc_len_max = 18;
        fr = new_frame(0, 0);
        b = add_burst(fr, 4, 0, 500, 0);
        fr.cut = b.alloc_start[long_cut_allocs[i]] + b.offset + ((i == 1) ? 1 : 9);
        fr.down = downs[count%3];
        fr.settle = (fr.down < 30) ? 1 : 2;
        count++;
        frames.push_back(fr);
        alloc_len_max = 40;

        fr = new_frame(0, 0);
        fill_random(fr);
        frames.push_back(fr);
      end

      evaluate_all();
      $display("cut walks, boundary offset %0d: %0d allocations after a line drop take no report",
               boundary_offset, cut_discards);
      run_frames(0);
      finish_phase($sformatf("cut walks, boundary offset %0d", boundary_offset), 0);
    end
  endtask

  initial begin
    errors = 0;
    header_cycle = -1;
    record_cycle = -1;
    line_down_cycles = 0;
    fall_down = 0;
    next_onu = 1;
    next_alloc = 0;
    rst = 1'b1;
    if (CUT_BURST) begin
      phase_cut_burst();
    end else if (PEND_PROBE) begin
      phase_pend_probe();
    end else begin
      phase_a();
      phase_b();
      phase_c();
      phase_d();
      phase_e();
      phase_f();
      phase_pend();
      phase_entry_queue();
      phase_queue_after_walk();
      phase_overflow();
      phase_rates();
      if (!seen_outcomes.exists(0) || !seen_outcomes.exists(`ELD_IERR_RNG_NONE)
          || !seen_outcomes.exists(`ELD_IERR_RNG_ONU) || !seen_outcomes.exists(`ELD_IERR_RNG_CRC)
          || !seen_outcomes.exists(`ELD_IERR_RNG_LOST)) begin
        $error("not every ranging outcome was reached");
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule
