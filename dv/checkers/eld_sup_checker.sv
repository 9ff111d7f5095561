// Checkers for the burst supervisor

`include "eld_defs.vh"

module eld_sup_lane_checker (
    input logic        clk,
    input logic        rst,
    input logic        m_rpt_valid,
    input logic        m_rpt_ready,
    input logic [31:0] m_rpt_word0,
    input logic [31:0] m_rpt_word1,
    input logic [31:0] m_rpt_frame,
    input logic [12:0] m_rpt_galloc,
    input logic        m_rpt_missing,
    input logic        m_rpt_fec,
    input logic        m_rpt_rate,
    input logic        m_bnd_valid,
    input logic        m_bnd_ready,
    input logic [31:0] m_bnd_frame,
    input logic        m_drift_valid,
    input logic        m_drift_ready,
    input logic [10:0] m_drift_onu,
    input logic [ 8:0] m_drift_offset,
    input logic [17:0] m_drift_eqd,
    input logic        m_ev_valid,
    input logic        m_ev_ready,
    input logic [ 1:0] m_ev_sev,
    input logic [ 7:0] m_ev_ierr,
    input logic [63:0] m_ev_addr,
    input logic        m_pl_valid,
    input logic        m_pl_first,
    input logic        m_pl_last,
    input logic        m_pl_close,
    input logic        m_pl_rate,
    input logic [12:0] m_pl_galloc,
    input logic        boundary_push,
    input logic        queue_s_ready,
    input logic        drift_valid,
    input logic        drift_load,
    input logic        wrec_checked,
    input logic        ent_live,
    input logic        rec_valid,
    input logic        parse_idle,
    input logic        rpt_can_wait,
    input logic        alc_last
);

  logic        packet_open;
  logic [12:0] packet_galloc;
  logic        packet_rate;

  // Channels hold while stalled
  a_rpt_hold :
  assert property (@(posedge clk) disable iff (rst) m_rpt_valid && !m_rpt_ready |=> m_rpt_valid && $stable(
      {m_rpt_word0, m_rpt_word1, m_rpt_frame, m_rpt_galloc, m_rpt_missing, m_rpt_fec, m_rpt_rate}
  ));
  a_bnd_hold :
  assert property (@(posedge clk) disable iff (rst) m_bnd_valid && !m_bnd_ready |=> m_bnd_valid && $stable(
      m_bnd_frame
  ));
  a_drift_hold :
  assert property (@(posedge clk) disable iff (rst) m_drift_valid && !m_drift_ready |=> m_drift_valid && $stable(
      {m_drift_onu, m_drift_offset, m_drift_eqd}
  ));
  a_event_hold :
  assert property (@(posedge clk) disable iff (rst) m_ev_valid && !m_ev_ready |=> m_ev_valid && $stable(
      {m_ev_sev, m_ev_ierr, m_ev_addr}
  ));

  // A drift sample never finds the previous one waiting
  a_drift_taken :
  assert property (@(posedge clk) disable iff (rst) drift_valid |-> drift_load);

  // Reports and boundaries share one queue head
  a_one_head :
  assert property (@(posedge clk) disable iff (rst) !(m_rpt_valid && m_bnd_valid));

  // A boundary always finds room
  a_boundary_room :
  assert property (@(posedge clk) disable iff (rst) boundary_push |-> queue_s_ready);

  // Keep the next record ahead of the line. The timeline stops while the seven places of
  // the allocation path are full, so in a burst of seven or more allocations the next
  // record is built only as the walk frees them, six allocations before the burst ends.
  // The tracker needs it only from the end of the walked burst, so the record may be
  // missing while a burst drains or is walked short of its last allocation.
  a_timeline_ahead :
  assert property (@(posedge clk) disable iff (rst)
      wrec_checked && ent_live && !rec_valid |-> rpt_can_wait || (!parse_idle && !alc_last));

  // Packets open with a first word and end with last or close
  always_ff @(posedge clk) begin
    if (rst) begin
      packet_open <= 1'b0;
    end else if (m_pl_close) begin
      packet_open <= 1'b0;
    end else if (m_pl_valid) begin
      packet_open   <= !m_pl_last;
      packet_galloc <= m_pl_galloc;
      packet_rate   <= m_pl_rate;
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (rst) m_pl_valid |-> (m_pl_first == !packet_open));
  a_same_packet :
  assert property (@(posedge clk) disable iff (rst) m_pl_valid && packet_open |-> m_pl_galloc == packet_galloc);
  // Every word of a packet comes at its burst's received rate
  a_same_rate :
  assert property (@(posedge clk) disable iff (rst) m_pl_valid && packet_open |-> m_pl_rate == packet_rate);
  a_close_open :
  assert property (@(posedge clk) disable iff (rst) m_pl_close |-> packet_open && !m_pl_valid);

endmodule

module eld_sup_parse_checker #(
    parameter int WAIT_W = 9 + 1 + `ELD_POS_W + `ELD_ONU_W + `ELD_EQD_W + 2 + `ELD_FRAME_W
) (
    input logic        clk,
    input logic        rst,
    input logic [ 1:0] state_reg,
    input logic        hand_walk,
    input logic        hand_drain,
    input logic        pend_reg,
    input logic        pend_fall_reg,
    input logic        fall_due_reg,
    input logic        line_fall,
    input logic        start_from_pend,
    input logic        walk_entry,
    input logic        alc_valid,
    input logic        ent_live,
    input logic        start_walk,
    input logic        class_fire,
    input logic        entry_overflow,
    input logic        drop_reg,
    input logic [ 3:0] queued_reg,
    input logic [16:0] word_reg,
    input logic [16:0] word_before_reg,
    input logic [WAIT_W-1:0] hand_fields,
    input logic [WAIT_W-1:0] pend_fields
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_WALK = 2'd1;
  localparam logic [1:0] STATE_DRAIN = 2'd2;

  int open_walks;

  // A drain is handed to an idle parser, or queued behind a drain with no walk
  // waiting, so bursts are drained and walked in their order
  a_drain_idle :
  assert property (@(posedge clk) disable iff (rst)
      hand_drain |-> state_reg == STATE_IDLE || (state_reg == STATE_DRAIN && !pend_reg));

  // A new burst never waits behind a drain while its words arrive. Entries after
  // a line fall belong to a later frame. The entry queue drives the parser's entry
  // flag low under its hold, so this is a structural check of that connection.
  // The order checker on the queue follows the entries themselves.
  a_no_pending_word :
  assert property (@(posedge clk) disable iff (rst) pend_reg && !pend_fall_reg |-> !ent_live);

  // A walk waits only behind a drain, and only one at a time
  a_pend_in_drain :
  assert property (@(posedge clk) disable iff (rst) pend_reg |-> state_reg == STATE_DRAIN);
  a_pend_single :
  assert property (@(posedge clk) disable iff (rst) pend_reg |-> !hand_walk);

  // No waiting walk survives a line fall: it ends with its class in its first
  // cycle and takes no entry
  a_pend_fall_ends :
  assert property (@(posedge clk) disable iff (rst)
      start_walk && start_from_pend && (pend_fall_reg || line_fall) |=> class_fire && !walk_entry);
  a_fall_due_once :
  assert property (@(posedge clk) disable iff (rst) fall_due_reg |=> !fall_due_reg);

  // An overflow of the entry queue comes only while a walk waits with the
  // line held, and ends that wait. Only a drain drops its reports, and the
  // drains behind the current one fit their eight places.
  a_overflow_in_wait :
  assert property (@(posedge clk) disable iff (rst)
      entry_overflow |-> pend_reg && !pend_fall_reg && state_reg == STATE_DRAIN);
  a_overflow_ends_wait :
  assert property (@(posedge clk) disable iff (rst) entry_overflow |=> !pend_reg);
  a_drop_in_drain :
  assert property (@(posedge clk) disable iff (rst) drop_reg |-> state_reg == STATE_DRAIN);
  a_queued_places :
  assert property (@(posedge clk) disable iff (rst) queued_reg <= 4'd8);

  // A walk started from the wait takes the fields handed when it began to wait
  logic [WAIT_W-1:0] waited_fields;

  always_ff @(posedge clk) begin
    if (hand_walk && !start_walk) begin
      waited_fields <= hand_fields;
    end
  end

  a_pend_fields :
  assert property (@(posedge clk) disable iff (rst)
      start_walk && start_from_pend |-> pend_fields == waited_fields);

  // The count less one follows the word count
  a_word_before :
  assert property (@(posedge clk) disable iff (rst) word_before_reg == word_reg - 17'd1);

  // The allocation under walk is present
  a_alloc_present :
  assert property (@(posedge clk) disable iff (rst) state_reg == STATE_WALK |-> alc_valid);

  // Every walk ends with exactly one class
  always_ff @(posedge clk) begin
    if (rst) begin
      open_walks <= 0;
    end else begin
      open_walks <= open_walks + int'(start_walk) - int'(class_fire);
    end
  end

  a_walks_bounded :
  assert property (@(posedge clk) disable iff (rst) open_walks >= 0 && open_walks <= 1);
  a_class_needs_walk :
  assert property (@(posedge clk) disable iff (rst) class_fire |-> open_walks == 1);

endmodule

module eld_sup_entry_checker (
    input logic clk,
    input logic rst,
    input logic hold,
    input logic line_fall,
    input logic ent_live,
    input logic hand_walk,
    input logic hand_drain,
    input logic push,
    input logic room,
    input logic empty,
    input logic boundary_push
);

  // The queue's FIFO never refuses an entry. At most three entries wait under
  // the hold, and the queue drops one that would be the fourth, so the FIFO has
  // room also when the hold ends with three queued.
  a_entry_room :
  assert property (@(posedge clk) disable iff (rst) push |-> room);

  // A hand that must wait in the queue comes with an entry, and a fall with none
  a_hand_with_entry :
  assert property (@(posedge clk) disable iff (rst) (hold || !empty) && (hand_walk || hand_drain) |-> ent_live);
  a_fall_alone :
  assert property (@(posedge clk) disable iff (rst) line_fall |-> !ent_live);

  // The parser has taken every entry of a frame by its boundary, so its reports
  // go ahead of the boundary in the report queue
  a_entry_empty_at_boundary :
  assert property (@(posedge clk) disable iff (rst) boundary_push |-> empty);

endmodule

// Follow the line entries, falls and hands that the lane takes through the entry
// queue. Each item must reach the parser exactly once and in line order, with
// the fields it came with, and at most ENTRY_LIMIT of them may wait.
module eld_sup_entry_order_checker #(
    parameter int ENTRY_LIMIT = 3
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    hold,
    input logic                    s_fall,
    input logic                    s_live,
    input logic [  `ELD_POS_W-1:0] s_pos,
    input logic [`ELD_PHY_DATA_W-1:0] s_data,
    input logic                    s_word_valid,
    input logic                    s_delim,
    input logic                    s_fec_valid,
    input logic [             3:0] s_fec_corrected,
    input logic                    s_fec_uncorrectable,
    input logic                    s_walk,
    input logic                    s_drain,
    input logic [             8:0] s_offset,
    input logic                    s_overlap,
    input logic [  `ELD_POS_W-1:0] s_hand_delim,
    input logic [  `ELD_ONU_W-1:0] s_onu,
    input logic [  `ELD_EQD_W-1:0] s_eqd,
    input logic                    s_rate,
    input logic                    s_received,
    input logic [`ELD_FRAME_W-1:0] s_frame,
    input logic                    m_fall,
    input logic                    m_live,
    input logic [  `ELD_POS_W-1:0] m_pos,
    input logic [`ELD_PHY_DATA_W-1:0] m_data,
    input logic                    m_word_valid,
    input logic                    m_delim,
    input logic                    m_fec_valid,
    input logic [             3:0] m_fec_corrected,
    input logic                    m_fec_uncorrectable,
    input logic                    m_walk,
    input logic                    m_drain,
    input logic [             8:0] m_offset,
    input logic                    m_overlap,
    input logic [  `ELD_POS_W-1:0] m_hand_delim,
    input logic [  `ELD_ONU_W-1:0] m_onu,
    input logic [  `ELD_EQD_W-1:0] m_eqd,
    input logic                    m_rate,
    input logic                    m_received,
    input logic [`ELD_FRAME_W-1:0] m_frame,
    input logic                    empty,
    input logic                    overflow
);

  localparam int FLAGS_W = 4;
  localparam int LINE_W = `ELD_POS_W + `ELD_PHY_DATA_W + 3 + 4 + 1;
  localparam int HAND_W = 9 + 1 + `ELD_POS_W + `ELD_ONU_W + `ELD_EQD_W + 2 + `ELD_FRAME_W;
  localparam int ITEM_W = FLAGS_W + LINE_W + HAND_W;
  localparam int SHADOW_DEPTH = 16;
  localparam int PTR_W = $clog2(SHADOW_DEPTH);
  localparam int COUNT_W = 8;

  logic [ITEM_W-1:0] in_item;
  logic [ITEM_W-1:0] out_item;
  logic [ITEM_W-1:0] expected;
  logic [ITEM_W-1:0] compare_mask;
  logic              in_event;
  logic              out_event;
  logic              held_full;
  logic              dropped;
  logic [COUNT_W-1:0] taken_reg;
  logic [COUNT_W-1:0] given_reg;
  logic [COUNT_W-1:0] waiting;
  logic [COUNT_W-1:0] hands_waiting_reg;
  logic [ITEM_W-1:0] shadow_reg[SHADOW_DEPTH];

  // Pack an item as flags, line fields and hand fields
  assign in_item = {
    s_fall, s_live, s_walk, s_drain,
    s_pos, s_data, s_word_valid, s_delim, s_fec_valid, s_fec_corrected, s_fec_uncorrectable,
    s_offset, s_overlap, s_hand_delim, s_onu, s_eqd, s_rate, s_received, s_frame
  };
  assign out_item = {
    m_fall, m_live, m_walk, m_drain,
    m_pos, m_data, m_word_valid, m_delim, m_fec_valid, m_fec_corrected, m_fec_uncorrectable,
    m_offset, m_overlap, m_hand_delim, m_onu, m_eqd, m_rate, m_received, m_frame
  };
  assign in_event = s_fall || s_live || s_walk || s_drain;
  assign out_event = m_fall || m_live || m_walk || m_drain;

  // The oldest item still owed, or this cycle's own when none waits
  assign waiting = taken_reg - given_reg;

  // An item that would be the fourth to wait under the hold is dropped, and
  // the parser is owed only the others
  assign held_full = hold && (waiting == COUNT_W'(ENTRY_LIMIT));
  assign dropped = held_full && in_event;
  assign expected = (waiting == '0) ? in_item : shadow_reg[given_reg[PTR_W-1:0]];

  // Compare the line fields of an entry and the hand fields of a hand only
  assign compare_mask = {
    {FLAGS_W{1'b1}},
    {LINE_W{expected[ITEM_W-2]}},
    {HAND_W{expected[ITEM_W-3] || expected[ITEM_W-4]}}
  };

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_reg <= '0;
      given_reg <= '0;
    end else begin
      taken_reg <= taken_reg + COUNT_W'(in_event && !dropped);
      given_reg <= given_reg + COUNT_W'(out_event);
    end
  end

  // Count the hands among the waiting items
  always_ff @(posedge clk) begin
    if (rst) begin
      hands_waiting_reg <= '0;
    end else begin
      hands_waiting_reg <= hands_waiting_reg + COUNT_W'(in_event && !dropped && (s_walk || s_drain))
          - COUNT_W'(out_event && (m_walk || m_drain));
    end
  end

  always_ff @(posedge clk) begin
    if (in_event && !dropped) begin
      shadow_reg[taken_reg[PTR_W-1:0]] <= in_item;
    end
  end

  // Every item leaves in line order with its own fields, and none leaves twice
  a_entry_order :
  assert property (@(posedge clk) disable iff (rst)
      out_event |-> (waiting != '0 || in_event) && ((out_item ^ expected) & compare_mask) == '0);

  // The parser takes the oldest item in every cycle without the hold, and a fall
  // that finds nothing waiting goes straight on, so no item is lost
  a_entry_moves :
  assert property (@(posedge clk) disable iff (rst)
      (waiting != '0 || in_event) && (!hold || (waiting == '0 && s_fall)) |-> out_event);

  // At most three items wait, and in operation no fourth arrives under the
  // hold, so the queue never overflows. A testbench that drives an overflow on
  // purpose clears depth_check for that time. The queue is empty exactly when
  // none waits.
  bit depth_check = 1'b1;

  a_entry_depth :
  assert property (@(posedge clk) disable iff (rst || !depth_check)
      waiting <= COUNT_W'(ENTRY_LIMIT) && !dropped);
  a_entry_empty :
  assert property (@(posedge clk) disable iff (rst) empty == (waiting == '0));

  // The queue flags exactly the item that it drops. Neither that item nor any
  // that waits carries a hand, so the parser, which then drains, reads none of
  // them and a later walk sees every word and fall of its own.
  a_entry_overflow :
  assert property (@(posedge clk) disable iff (rst) overflow == dropped);
  a_overflow_no_hand :
  assert property (@(posedge clk) disable iff (rst) dropped |-> !s_walk && !s_drain && hands_waiting_reg == '0);

  c_entry_full :
  cover property (@(posedge clk) disable iff (rst) waiting == COUNT_W'(ENTRY_LIMIT));

endmodule

module eld_sup_track_checker (
    input logic        clk,
    input logic        rst,
    input logic [ 2:0] state_reg,
    input logic [31:0] frame_reg,
    input logic [31:0] held_frame_reg,
    input logic        ent_live,
    input logic        hand_walk,
    input logic        hand_drain,
    input logic        missing_valid,
    input logic        held_cut
);

  localparam logic [2:0] STATE_HOLD = 3'd1;
  localparam logic [2:0] STATE_RUN = 3'd2;
  localparam logic [2:0] STATE_DISCARD = 3'd3;

  // A burst is handed once, either walked or drained
  a_one_hand :
  assert property (@(posedge clk) disable iff (rst) !(hand_walk && hand_drain));
  a_missing_drains :
  assert property (@(posedge clk) disable iff (rst) missing_valid |-> hand_drain);

  // A run keeps the header it started from, which the window records take as their frame
  a_run_frame_held :
  assert property (@(posedge clk) disable iff (rst) state_reg == STATE_RUN |-> frame_reg == held_frame_reg);

  // A header of a frame cut by a line reset is dropped without a boundary
  c_cut_dropped :
  cover property (@(posedge clk) disable iff (rst)
      state_reg == STATE_HOLD && held_cut && !ent_live ##1 state_reg == STATE_DISCARD);

endmodule

module eld_sup_timeline_checker #(
    parameter int SKIP_WAIT_LIMIT = 8
) (
    input logic clk,
    input logic rst,
    input logic s_tl_valid,
    input logic skip_frame_reg,
    input logic skipping_reg
);

  int skip_wait;

  // Count the cycles that a due skip waits while the FIFO offers a descriptor
  always_ff @(posedge clk) begin
    if (rst || !skip_frame_reg || skipping_reg) begin
      skip_wait <= 0;
    end else if (s_tl_valid) begin
      skip_wait <= skip_wait + 1;
    end
  end

  // A due skip waits only for the window after a header or for the first allocation
  // of a burst that is already a record, never for the rest of a burst whose walk the
  // line reset cut, which the parser drains without reports
  a_skip_prompt :
  assert property (@(posedge clk) disable iff (rst) skip_wait <= SKIP_WAIT_LIMIT);

  c_skip_waits :
  cover property (@(posedge clk) disable iff (rst) skip_wait > 1);

endmodule

module eld_sup_window_checker (
    input logic       clk,
    input logic       rst,
    input logic       ctx_valid_reg,
    input logic       ctx_continued_reg,
    input logic       ctx_long_reg,
    input logic [1:0] ctx_kind_reg,
    input logic       resp_active_reg,
    input logic [1:0] resp_count_reg,
    input logic       range_valid_reg,
    input logic       outcome_valid_reg,
    input logic [7:0] outcome_ierr_reg,
    input logic       disc_valid_reg
);

  // Only a window longer than the frame has a continued part
  a_continued_long :
  assert property (@(posedge clk) disable iff (rst) ctx_valid_reg && ctx_continued_reg |-> ctx_long_reg);
  a_context_kind :
  assert property (@(posedge clk) disable iff (rst)
      ctx_valid_reg |-> (ctx_kind_reg == `ELD_WIN_DISCOVERY) || (ctx_kind_reg == `ELD_WIN_RANGING));

  // A response under assembly holds fewer words than it needs
  a_response_words :
  assert property (@(posedge clk) disable iff (rst)
      resp_active_reg |-> resp_count_reg < ((ctx_kind_reg == `ELD_WIN_DISCOVERY) ? 2'd3 : 2'd2));

  // One result a cycle, and failed outcomes carry a ranging code
  a_one_result :
  assert property (@(posedge clk) disable iff (rst) !(range_valid_reg && outcome_valid_reg));
  a_outcome_code :
  assert property (@(posedge clk) disable iff (rst)
      outcome_valid_reg |-> (outcome_ierr_reg >= `ELD_IERR_RNG_NONE) && (outcome_ierr_reg <= `ELD_IERR_RNG_LOST));
  a_discovery_not_ranging :
  assert property (@(posedge clk) disable iff (rst) !(disc_valid_reg && range_valid_reg));

  c_continued :
  cover property (@(posedge clk) disable iff (rst) ctx_valid_reg && ctx_continued_reg);

endmodule
