// Supervisor burst parser

`include "eld_defs.vh"

module eld_sup_parse #(
    parameter PORT            = 0,
    parameter ONUS_PER_PORT   = 256,
    parameter ALLOCS_PER_PORT = 1024
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [                3:0] sup_tolerance,
    input  wire                       line_fall,
    input  wire                       ent_live,
    input  wire [     `ELD_POS_W-1:0] ent_pos,
    input  wire [`ELD_PHY_DATA_W-1:0] ent_data,
    input  wire                       ent_word_valid,
    input  wire                       ent_delim,
    input  wire                       ent_fec_valid,
    input  wire [                3:0] ent_fec_corrected,
    input  wire                       ent_fec_uncorrectable,
    input  wire                       hand_walk,
    input  wire                       hand_drain,
    input  wire [                8:0] hand_offset,
    input  wire                       hand_overlap,
    input  wire [     `ELD_POS_W-1:0] hand_delim,
    input  wire [     `ELD_ONU_W-1:0] hand_onu,
    input  wire [     `ELD_EQD_W-1:0] hand_eqd,
    input  wire                       hand_rate,
    input  wire                       hand_received,
    input  wire [   `ELD_FRAME_W-1:0] hand_frame,
    input  wire                       alc_valid,
    output reg                        alc_ready,
    input  wire [   `ELD_ALLOC_W-1:0] alc_alloc,
    input  wire [       `ELD_POS_W:0] alc_span,
    input  wire                       alc_last,
    input  wire                       entry_overflow,
    output wire                       idle,
    output wire                       drain_ready,
    output wire                       entry_hold,
    output reg                        rpt_valid,
    input  wire                       rpt_ready,
    output wire                       rpt_can_wait,
    output wire [               31:0] rpt_word0,
    output wire [               31:0] rpt_word1,
    output wire [   `ELD_FRAME_W-1:0] rpt_frame,
    output wire [  `ELD_GALLOC_W-1:0] rpt_galloc,
    output wire                       rpt_missing,
    output wire                       rpt_fec,
    output wire                       rpt_rate,
    output wire                       rpt_drop,
    output wire                       pl_valid,
    output wire [`ELD_PHY_DATA_W-1:0] pl_data,
    output wire                       pl_rate,
    output wire                       pl_poison,
    output wire [  `ELD_GALLOC_W-1:0] pl_galloc,
    output wire                       pl_first,
    output wire                       pl_last,
    output wire                       pl_close,
    output wire                       class_valid,
    output wire [                7:0] class_ierr,
    output wire [               63:0] class_addr,
    output wire                       fec_event_valid,
    output wire [               63:0] fec_event_addr,
    output wire                       drift_valid,
    output wire [    `ELD_GONU_W-1:0] drift_onu,
    output wire [                8:0] drift_offset,
    output wire [     `ELD_EQD_W-1:0] drift_eqd,
    output wire                       on_time
);

  // Registered outputs
  reg                       pl_valid_reg;
  reg [`ELD_PHY_DATA_W-1:0] pl_data_reg;
  reg                       pl_rate_reg;
  reg                       pl_poison_reg;
  reg [  `ELD_GALLOC_W-1:0] pl_galloc_reg;
  reg                       pl_first_reg;
  reg                       pl_last_reg;
  reg                       pl_close_reg;

  localparam POS_X_W = `ELD_POS_W + 1;

  // Parser states
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_WALK = 2'd1;
  localparam [1:0] STATE_DRAIN = 2'd2;

  localparam QUEUED_W = 4;
  localparam DRAIN_PLACES = 8;
  localparam [QUEUED_W-1:0] ZERO_QUEUED = 0;
  localparam [QUEUED_W-1:0] ONE_QUEUED = 1;
  localparam [QUEUED_W-1:0] QUEUED_FULL = 7;
  localparam [DRAIN_PLACES-1:0] FIRST_PLACE = 1;

  localparam [POS_X_W-1:0] ZERO_WORDS = 0;
  localparam [POS_X_W-1:0] ONE_WORD = 1;
  localparam [POS_X_W-1:0] TWO_WORDS = 2;
  localparam integer ALLOC_MASK_VALUE = ALLOCS_PER_PORT - 1;
  localparam integer ONU_MASK_VALUE = ONUS_PER_PORT - 1;
  localparam [`ELD_ALLOC_W-1:0] ALLOC_MASK = ALLOC_MASK_VALUE[`ELD_ALLOC_W-1:0];
  localparam [`ELD_ONU_W-1:0] ONU_MASK = ONU_MASK_VALUE[`ELD_ONU_W-1:0];
  localparam [`ELD_PORT_W-1:0] PORT_INDEX = PORT[`ELD_PORT_W-1:0];

  reg  [             1:0] state_reg;
  reg  [             1:0] state_next;
  reg                     flush_reg;
  reg                     flush_next;

  // Drains handed behind the current one, and those of them that drop their reports
  reg  [    QUEUED_W-1:0] queued_reg;
  reg  [    QUEUED_W-1:0] queued_next;
  reg  [DRAIN_PLACES-1:0] queued_drop_reg;
  reg  [DRAIN_PLACES-1:0] queued_drop_next;
  reg                     drop_reg;
  reg                     drop_next;

  // Burst under walk
  reg  [             8:0] offset_reg;
  reg  [  `ELD_POS_W-1:0] delim_reg;
  reg  [  `ELD_ONU_W-1:0] onu_reg;
  reg  [  `ELD_EQD_W-1:0] eqd_reg;
  reg  [`ELD_FRAME_W-1:0] frame_reg;
  reg                     overlap_reg;
  reg                     overlap_next;
  reg                     received_reg;
  reg                     mismatch_reg;
  reg                     truncated_reg;
  reg                     truncated_next;
  reg                     cut_reg;
  reg                     cut_next;
  reg                     codeword_bad_reg;
  reg                     codeword_bad_next;
  reg  [     POS_X_W-1:0] word_reg;
  reg  [     POS_X_W-1:0] word_next;
  reg  [     POS_X_W-1:0] word_before_reg;
  reg  [     POS_X_W-1:0] word_before_next;
  reg                     started_reg;
  reg                     started_next;
  reg  [            31:0] word0_reg;
  reg                     word0_ok_reg;
  reg                     word0_poison_reg;

  // Walk waiting behind a drain
  reg                     pend_reg;
  reg                     pend_next;
  reg  [             8:0] pend_offset_reg;
  reg                     pend_overlap_reg;
  reg  [  `ELD_POS_W-1:0] pend_delim_reg;
  reg  [  `ELD_ONU_W-1:0] pend_onu_reg;
  reg  [  `ELD_EQD_W-1:0] pend_eqd_reg;
  reg  [`ELD_FRAME_W-1:0] pend_frame_reg;
  reg                     pend_rate_reg;
  reg                     pend_received_reg;
  reg                     pend_fall_reg;

  // Hand of the previous cycle and the wait as it stands
  reg                     pend_load_reg;
  reg  [             8:0] handed_offset_reg;
  reg                     handed_overlap_reg;
  reg  [  `ELD_POS_W-1:0] handed_delim_reg;
  reg  [  `ELD_ONU_W-1:0] handed_onu_reg;
  reg  [  `ELD_EQD_W-1:0] handed_eqd_reg;
  reg  [`ELD_FRAME_W-1:0] handed_frame_reg;
  reg                     handed_rate_reg;
  reg                     handed_received_reg;
  wire [             8:0] pend_offset;
  wire                    pend_overlap;
  wire [  `ELD_POS_W-1:0] pend_delim;
  wire [  `ELD_ONU_W-1:0] pend_onu;
  wire [  `ELD_EQD_W-1:0] pend_eqd;
  wire [`ELD_FRAME_W-1:0] pend_frame;
  wire                    pend_rate;
  wire                    pend_received;
  reg                     pend_fall_next;
  reg                     fall_due_reg;
  wire                    fall_now;

  reg                     start_walk;
  reg                     start_from_pend;
  reg                     class_fire;
  reg                     report_missing_now;
  reg                     close_now;

  wire                    walking;
  wire                    walk_entry;
  wire                    alloc_end;
  wire                    data_ok;
  wire                    cut_now;
  wire                    poison;
  wire                    walk_done;
  wire                    advance;
  wire                    terminate;
  wire                    overlap_now;
  wire                    truncated_now;
  wire                    report_word;
  wire [     POS_X_W-1:0] report_last;
  wire [     POS_X_W-1:0] payload_first;
  wire                    in_payload;
  wire                    early;
  wire                    late;
  wire [             2:0] burst_class;
  wire [  `ELD_POS_W-1:0] timeline_pos;
  wire [ `ELD_GONU_W-1:0] onu_global;
  wire [             7:0] walk_class_ierr;
  wire [             7:0] pend_class_ierr;
  wire [ `ELD_GONU_W-1:0] pend_onu_global;
  wire                    drain_step;

  assign walking = (state_reg == STATE_WALK);
  assign walk_entry = walking && ent_live && !fall_due_reg;
  // Keep the word count less one beside it, so the allocation's end is an equality
  // with its length and no adder lies ahead of the walk's load enables
  assign alloc_end = (word_before_reg == alc_span);
  assign data_ok = !cut_reg && ent_word_valid && !ent_delim;
  assign cut_now = walk_entry && !cut_reg && !data_ok;
  assign poison = ent_fec_valid ? ent_fec_uncorrectable : codeword_bad_reg;
  assign walk_done = walk_entry && alloc_end && alc_last;
  assign advance = walk_entry && alloc_end && !alc_last;
  // End a walk that waited behind a drain across a line fall in its first cycle, as
  // the fall would have ended it, before it takes an entry of a later frame
  assign fall_now = line_fall || fall_due_reg;
  assign terminate = walking && !walk_done && (hand_walk || fall_now);
  assign overlap_now = overlap_reg || (walk_entry && ent_delim);
  assign truncated_now = truncated_reg || (walk_entry && !ent_word_valid) || (terminate && fall_now);
  // Split the air time at the received rate: k' report words, then payload
  assign report_last = received_reg ? ZERO_WORDS : ONE_WORD;
  assign payload_first = received_reg ? ONE_WORD : TWO_WORDS;
  assign in_payload = (word_reg >= payload_first);
  assign report_word = walk_entry && (word_reg == report_last);
  assign drain_step = (state_reg == STATE_DRAIN) && alc_valid && (!flush_reg || rpt_ready);

  // Class by precedence
  assign early = $signed(offset_reg) < -$signed({5'b0, sup_tolerance});
  assign late = $signed(offset_reg) > $signed({5'b0, sup_tolerance});
  assign burst_class = overlap_now ?
      `ELD_CLASS_OVERLAP
      : mismatch_reg ?
      `ELD_CLASS_RATE_MISMATCH
      : truncated_now ?
      `ELD_CLASS_TRUNCATED
      : early ?
      `ELD_CLASS_EARLY
      : late ?
      `ELD_CLASS_LATE
      : `ELD_CLASS_ON_TIME;

  assign onu_global = {PORT_INDEX, onu_reg & ONU_MASK};
  assign timeline_pos = ent_pos - {{(`ELD_POS_W - 9) {offset_reg[8]}}, offset_reg};

  // Step the walk
  always @(*) begin
    state_next = state_reg;
    flush_next = flush_reg;
    queued_next = queued_reg;
    queued_drop_next = queued_drop_reg;
    drop_next = drop_reg;
    pend_next = pend_reg;
    pend_fall_next = pend_fall_reg || (pend_reg && line_fall);
    alc_ready = 1'b0;
    start_walk = 1'b0;
    start_from_pend = 1'b0;
    class_fire = 1'b0;
    report_missing_now = 1'b0;
    close_now = cut_now && started_reg;
    overlap_next = overlap_now;
    truncated_next = truncated_now;
    cut_next = cut_reg || cut_now;
    codeword_bad_next = (walk_entry && data_ok) ? poison : codeword_bad_reg;
    word_next = walk_entry ? word_reg + ONE_WORD : word_reg;
    word_before_next = walk_entry ? word_reg : word_before_reg;
    started_next = started_reg || (walk_entry && data_ok && in_payload);
    case (state_reg)
      STATE_IDLE: begin
        if (hand_walk) begin
          start_walk = 1'b1;
        end else if (hand_drain) begin
          state_next = STATE_DRAIN;
          flush_next = 1'b0;
        end
      end
      STATE_WALK: begin
        if (walk_done) begin
          alc_ready  = 1'b1;
          class_fire = 1'b1;
          if (hand_walk) begin
            start_walk = 1'b1;
          end else begin
            state_next = STATE_IDLE;
          end
        end else if (advance) begin
          alc_ready = 1'b1;
          word_next = {POS_X_W{1'b0}};
          word_before_next = {POS_X_W{1'b1}};
          started_next = 1'b0;
        end
        // End the walk early. A walk that the line cuts reports only an
        // allocation whose first report word came, and drains the rest of its
        // burst without reports.
        if (terminate) begin
          class_fire = 1'b1;
          close_now  = started_reg && !cut_reg;
          if (advance) begin
            state_next = STATE_DRAIN;
            flush_next = 1'b1;
          end else begin
            alc_ready = 1'b1;
            report_missing_now = !report_word && (word_reg <= report_last) &&
                !(fall_now && (word_reg == ZERO_WORDS));
            if (alc_last) begin
              state_next = STATE_IDLE;
            end else begin
              state_next = STATE_DRAIN;
              flush_next = !fall_now;
            end
          end
          if (hand_walk) begin
            if (!advance && alc_last) begin
              start_walk = 1'b1;
            end else begin
              pend_next = 1'b1;
            end
          end
        end
      end
      STATE_DRAIN: begin
        if (drain_step) begin
          alc_ready = 1'b1;
        end
        // Go straight on to a drain handed meanwhile, the oldest queued one first
        if (drain_step && alc_last && ((queued_reg != ZERO_QUEUED) || hand_drain)) begin
          flush_next = 1'b0;
          drop_next  = 1'b0;
          if (queued_reg != ZERO_QUEUED) begin
            drop_next = queued_drop_reg[0];
            queued_drop_next = queued_drop_reg >> 1;
          end
          if (!hand_drain) begin
            queued_next = queued_reg - ONE_QUEUED;
          end
          if (hand_walk) begin
            pend_next = 1'b1;
          end
          // No hand comes with an overflow, so the late hand stays out of the list
          if (entry_overflow) begin
            queued_drop_next = (queued_drop_reg >> 1) | (FIRST_PLACE << (queued_reg - ONE_QUEUED));
            queued_next = queued_reg;
          end
        end else if (drain_step && alc_last) begin
          state_next = STATE_IDLE;
          drop_next  = 1'b0;
          if (pend_reg && entry_overflow) begin
            state_next = STATE_DRAIN;
            flush_next = 1'b0;
            drop_next  = 1'b1;
          end else if (pend_reg) begin
            start_walk = 1'b1;
            start_from_pend = 1'b1;
            pend_next = 1'b0;
            pend_fall_next = 1'b0;
          end else if (hand_walk) begin
            start_walk = 1'b1;
          end
        end else begin
          if (hand_walk) begin
            pend_next = 1'b1;
          end
          if (hand_drain) begin
            queued_next = queued_reg + ONE_QUEUED;
          end
          if (entry_overflow) begin
            queued_drop_next = queued_drop_reg | (FIRST_PLACE << queued_reg);
            queued_next = queued_reg + ONE_QUEUED;
          end
        end
        // End a walk that waits when the entry queue overflows. It records its
        // class now, and its allocations, which follow those of every drain
        // ahead of it, are drained last with their reports dropped.
        if (entry_overflow) begin
          pend_next = 1'b0;
          pend_fall_next = 1'b0;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
    if (start_walk) begin
      state_next = STATE_WALK;
      overlap_next = start_from_pend ? pend_overlap : hand_overlap;
      truncated_next = 1'b0;
      cut_next = 1'b0;
      codeword_bad_next = 1'b0;
      word_next = {POS_X_W{1'b0}};
      word_before_next = {POS_X_W{1'b1}};
      started_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
      flush_reg <= 1'b0;
      queued_reg <= ZERO_QUEUED;
      queued_drop_reg <= {DRAIN_PLACES{1'b0}};
      drop_reg <= 1'b0;
      pend_reg <= 1'b0;
      pend_fall_reg <= 1'b0;
      pend_load_reg <= 1'b0;
      fall_due_reg <= 1'b0;
      overlap_reg <= 1'b0;
      truncated_reg <= 1'b0;
      cut_reg <= 1'b0;
      codeword_bad_reg <= 1'b0;
      word_reg <= {POS_X_W{1'b0}};
      word_before_reg <= {POS_X_W{1'b1}};
      started_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      flush_reg <= flush_next;
      queued_reg <= queued_next;
      queued_drop_reg <= queued_drop_next;
      drop_reg <= drop_next;
      pend_reg <= pend_next;
      pend_fall_reg <= pend_fall_next;
      pend_load_reg <= hand_walk && !start_walk;
      fall_due_reg <= start_from_pend && (pend_fall_reg || line_fall);
      overlap_reg <= overlap_next;
      truncated_reg <= truncated_next;
      cut_reg <= cut_next;
      codeword_bad_reg <= codeword_bad_next;
      word_reg <= word_next;
      word_before_reg <= word_before_next;
      started_reg <= started_next;
    end
  end

  // Load the burst under walk
  always @(posedge clk) begin
    if (start_walk) begin
      offset_reg <= start_from_pend ? pend_offset : hand_offset;
      delim_reg <= start_from_pend ? pend_delim : hand_delim;
      onu_reg <= start_from_pend ? pend_onu : hand_onu;
      eqd_reg <= start_from_pend ? pend_eqd : hand_eqd;
      frame_reg <= start_from_pend ? pend_frame : hand_frame;
      received_reg <= start_from_pend ? pend_received : hand_received;
      mismatch_reg <= start_from_pend ? (pend_received != pend_rate) : (hand_received != hand_rate);
    end
  end

  // Keep a walk that waits from the hand a cycle later. The hand arrives late
  // from the tracker's search compares and would otherwise enable every wait
  // register, so each cycle's hand is held and the wait loads from that copy.
  always @(posedge clk) begin
    handed_offset_reg <= hand_offset;
    handed_overlap_reg <= hand_overlap;
    handed_delim_reg <= hand_delim;
    handed_onu_reg <= hand_onu;
    handed_eqd_reg <= hand_eqd;
    handed_frame_reg <= hand_frame;
    handed_rate_reg <= hand_rate;
    handed_received_reg <= hand_received;
    if (pend_load_reg) begin
      pend_offset_reg <= handed_offset_reg;
      pend_overlap_reg <= handed_overlap_reg;
      pend_delim_reg <= handed_delim_reg;
      pend_onu_reg <= handed_onu_reg;
      pend_eqd_reg <= handed_eqd_reg;
      pend_frame_reg <= handed_frame_reg;
      pend_rate_reg <= handed_rate_reg;
      pend_received_reg <= handed_received_reg;
    end
  end

  assign pend_offset = pend_load_reg ? handed_offset_reg : pend_offset_reg;
  assign pend_overlap = pend_load_reg ? handed_overlap_reg : pend_overlap_reg;
  assign pend_delim = pend_load_reg ? handed_delim_reg : pend_delim_reg;
  assign pend_onu = pend_load_reg ? handed_onu_reg : pend_onu_reg;
  assign pend_eqd = pend_load_reg ? handed_eqd_reg : pend_eqd_reg;
  assign pend_frame = pend_load_reg ? handed_frame_reg : pend_frame_reg;
  assign pend_rate = pend_load_reg ? handed_rate_reg : pend_rate_reg;
  assign pend_received = pend_load_reg ? handed_received_reg : pend_received_reg;

  // Keep the first report word of a 10G report
  always @(posedge clk) begin
    if (walk_entry && (word_reg == {POS_X_W{1'b0}})) begin
      word0_reg <= ent_data[31:0];
      word0_ok_reg <= data_ok;
      word0_poison_reg <= poison;
    end
  end

  // Report to ingest
  always @(*) begin
    rpt_valid = report_word || report_missing_now || (drain_step && flush_reg);
  end

  assign rpt_can_wait = (state_reg == STATE_DRAIN);
  // Zero a first word the walk never reached, so it does not repeat the previous
  // allocation's. A 25G report is one word that carries both 10G words.
  assign rpt_word0 = ((state_reg == STATE_DRAIN) || (report_missing_now && (word_reg == {POS_X_W{1'b0}})))
      ? 32'd0 : received_reg ? ent_data[63:32] : word0_reg;
  assign rpt_word1 = report_word ? ent_data[31:0] : 32'd0;
  assign rpt_frame = frame_reg;
  assign rpt_galloc = {PORT_INDEX, alc_alloc & ALLOC_MASK};
  assign rpt_missing = !report_word || !data_ok || (!received_reg && !word0_ok_reg);
  assign rpt_fec = report_word && ((!received_reg && word0_ok_reg && word0_poison_reg) || (data_ok && poison));
  assign rpt_rate = received_reg;
  assign rpt_drop = drain_step && drop_reg;

  // Payload words
  always @(posedge clk) begin
    if (rst) begin
      pl_valid_reg <= 1'b0;
      pl_close_reg <= 1'b0;
    end else begin
      pl_valid_reg <= walk_entry && data_ok && in_payload;
      pl_close_reg <= close_now;
    end
  end

  always @(posedge clk) begin
    if (walking) begin
      pl_data_reg   <= ent_data;
      pl_rate_reg   <= received_reg;
      pl_poison_reg <= poison;
      pl_galloc_reg <= {PORT_INDEX, alc_alloc & ALLOC_MASK};
      pl_first_reg  <= (word_reg == payload_first);
      pl_last_reg   <= alloc_end;
    end
  end

  // Events, drift and the on-time count
  assign walk_class_ierr = (burst_class == `ELD_CLASS_OVERLAP) ?
      `ELD_IERR_OVERLAP
      : (burst_class == `ELD_CLASS_RATE_MISMATCH) ?
      `ELD_IERR_RATE_MISMATCH
      : (burst_class == `ELD_CLASS_TRUNCATED) ?
      `ELD_IERR_TRUNCATED
      : (burst_class == `ELD_CLASS_EARLY) ?
      `ELD_IERR_EARLY
      : `ELD_IERR_LATE;

  // Class a walk that the entry queue's overflow ends from its wait, as if the
  // line fell before its first word. It sends no drift sample.
  assign pend_class_ierr = pend_overlap ?
      `ELD_IERR_OVERLAP
      : (pend_received != pend_rate) ?
      `ELD_IERR_RATE_MISMATCH
      : `ELD_IERR_TRUNCATED;
  assign pend_onu_global = {PORT_INDEX, pend_onu & ONU_MASK};

  assign class_valid = (class_fire && (burst_class != `ELD_CLASS_ON_TIME)) || entry_overflow;
  assign class_ierr = entry_overflow ? pend_class_ierr : walk_class_ierr;
  assign class_addr = entry_overflow
      ? {pend_frame[15:0], pend_delim, 21'd0, pend_onu_global}
      : {frame_reg[15:0], delim_reg, 21'd0, onu_global};

  assign fec_event_valid = walk_entry && data_ok && ent_fec_valid && (ent_fec_corrected != 4'd0);
  assign fec_event_addr = {frame_reg[15:0], timeline_pos, 21'd0, onu_global};

  // A rate-mismatched burst keeps its drift sample also when it is cut short
  assign drift_valid = class_fire && !overlap_now && (mismatch_reg || !truncated_now);
  assign drift_onu = onu_global;
  assign drift_offset = offset_reg;
  assign drift_eqd = eqd_reg;
  assign on_time = class_fire && (burst_class == `ELD_CLASS_ON_TIME);

  assign idle = (state_reg == STATE_IDLE);

  // Take a drain behind the current one, which discards a frame's bursts one a
  // cycle, but never behind a waiting walk
  assign drain_ready = idle || ((state_reg == STATE_DRAIN) && !pend_reg && (queued_reg < QUEUED_FULL));

  // Hold the line's entries while a walk waits, until a line fall ends it
  assign entry_hold = pend_reg && !pend_fall_reg;

  // Drive the registered outputs
  assign pl_valid = pl_valid_reg;
  assign pl_data = pl_data_reg;
  assign pl_rate = pl_rate_reg;
  assign pl_poison = pl_poison_reg;
  assign pl_galloc = pl_galloc_reg;
  assign pl_first = pl_first_reg;
  assign pl_last = pl_last_reg;
  assign pl_close = pl_close_reg;

endmodule
