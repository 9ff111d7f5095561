// Supervisor timeline reader

`include "eld_defs.vh"

module eld_sup_timeline #(
    parameter RECORD_DEPTH = 4,
    parameter ALLOC_DEPTH  = 4
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [             7:0] sup_margin,
    input  wire [             7:0] sup_release,
    input  wire                    s_tl_valid,
    output wire                    s_tl_ready,
    input  wire [   `ELD_TL_W-1:0] s_tl_data,
    output wire                    s_tl_skip,
    input  wire                    line_fall,
    input  wire [`ELD_FRAME_W-1:0] ent_frame,
    input  wire                    fall_valid,
    input  wire [`ELD_FRAME_W-1:0] fall_frame,
    output wire                    m_rec_valid,
    input  wire                    m_rec_ready,
    output wire                    m_rec_header,
    output wire                    m_rec_window,
    output wire                    m_rec_burst,
    output wire                    m_rec_quiet,
    output wire                    m_rec_end,
    output wire [`ELD_FRAME_W-1:0] m_rec_frame,
    output wire [             1:0] m_rec_window_kind,
    output wire                    m_rec_withheld,
    output wire                    m_rec_continued,
    output wire [  `ELD_ONU_W-1:0] m_rec_onu,
    output wire [  `ELD_EQD_W-1:0] m_rec_eqd,
    output wire [    `ELD_POS_W:0] m_rec_start,
    output wire [    `ELD_POS_W:0] m_rec_limit,
    output wire [  `ELD_POS_W-1:0] m_rec_delim,
    output wire [    `ELD_POS_W:0] m_rec_search_low,
    output wire [    `ELD_POS_W:0] m_rec_search_high,
    output wire [    `ELD_POS_W:0] m_rec_free,
    output wire [    `ELD_POS_W:0] m_rec_close,
    output wire                    m_rec_close_valid,
    output wire                    m_rec_rate,
    output wire                    m_alc_valid,
    input  wire                    m_alc_ready,
    output wire [`ELD_ALLOC_W-1:0] m_alc_alloc,
    output wire [    `ELD_POS_W:0] m_alc_span,
    output wire                    m_alc_last
);

  localparam POS_X_W = `ELD_POS_W + 1;

  // Record kinds
  localparam [2:0] KIND_HEADER = 3'd1;
  localparam [2:0] KIND_WINDOW = 3'd2;
  localparam [2:0] KIND_BURST = 3'd3;
  localparam [2:0] KIND_QUIET = 3'd4;
  localparam [2:0] KIND_END = 3'd5;

  // Record fields (the frame number shares bits with the search bounds)
  localparam KIND_LSB = 0;
  localparam WKIND_LSB = 3;
  localparam ONU_LSB = 5;
  localparam EQD_LSB = ONU_LSB + `ELD_ONU_W;
  localparam START_LSB = EQD_LSB + `ELD_EQD_W;
  localparam LIMIT_LSB = START_LSB + POS_X_W;
  localparam DELIM_LSB = LIMIT_LSB + POS_X_W;
  localparam LOW_LSB = DELIM_LSB + `ELD_POS_W;
  localparam HIGH_LSB = LOW_LSB + POS_X_W;
  localparam FRAME_LSB = LOW_LSB;
  localparam WITHHELD_BIT = WKIND_LSB;
  localparam CONTINUED_BIT = EQD_LSB;
  localparam FREE_LSB = HIGH_LSB + POS_X_W;
  localparam CLOSE_LSB = FREE_LSB + POS_X_W;
  localparam CLOSE_VALID_BIT = CLOSE_LSB + POS_X_W;
  localparam RATE_BIT = CLOSE_VALID_BIT + 1;
  localparam RECORD_W = RATE_BIT + 1;

  // Allocation fields
  localparam ALC_ALLOC_LSB = 0;
  localparam ALC_SPAN_LSB = `ELD_ALLOC_W;
  localparam ALC_LAST_BIT = ALC_SPAN_LSB + POS_X_W;
  localparam ALC_W = ALC_LAST_BIT + 1;

  // Size the record queue to take a push while a freed slot refills from it
  localparam REC_QUEUE_DEPTH = RECORD_DEPTH - 1;
  localparam REC_COUNT_W = $clog2(REC_QUEUE_DEPTH + 1);
  localparam integer RECORD_DEPTH_VALUE = RECORD_DEPTH;
  localparam [REC_COUNT_W:0] REC_FULL = RECORD_DEPTH_VALUE[REC_COUNT_W:0];

  localparam [POS_X_W-1:0] ONE_POS = 1;
  localparam [POS_X_W-1:0] TWO_POS = 2;
  localparam [POS_X_W-1:0] PRE_SLACK = `ELD_MARGIN_PRE_SLACK;

  // Decoded descriptor stage
  reg                     desc_valid_reg;
  reg  [   `ELD_TL_W-1:0] desc_reg;
  reg  [             1:0] clamp_step_reg;
  reg  [     POS_X_W-1:0] gap_reg;
  reg  [     POS_X_W-1:0] pre_bound_reg;
  reg  [     POS_X_W-1:0] burst_margin_reg;
  reg  [     POS_X_W-1:0] prev_margin_reg;
  wire [     POS_X_W-1:0] gap_room;
  wire                    clamp_wait;
  reg  [     POS_X_W-1:0] desc_delim_reg;
  reg  [     POS_X_W-1:0] desc_end_reg;
  wire                    desc_take;
  wire                    desc_done;

  // Frame cursor
  reg  [     POS_X_W-1:0] prev_end_reg;
  reg  [     POS_X_W-1:0] prev_end_next;
  reg                     first_reg;
  reg                     first_next;
  reg                     held_valid_reg;
  reg                     held_valid_next;
  reg  [`ELD_ALLOC_W-1:0] held_alloc_reg;
  reg  [     POS_X_W-1:0] held_span_reg;
  reg                     burst_rate_reg;
  wire [     POS_X_W-1:0] report_words;
  wire [     POS_X_W-1:0] report_short;

  // Queue pushes
  reg                     rec_push;
  reg  [             2:0] rec_kind;
  reg  [    RECORD_W-1:0] rec_data;
  wire                    rec_s_ready;

  // The slots check room themselves, so the queue's ready is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    rec_queue_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    rec_queue_valid;
  wire                    rec_queue_push;
  wire                    rec_queue_pop;
  wire [    RECORD_W-1:0] rec_queue_head;
  wire [ REC_COUNT_W-1:0] rec_queue_count;
  wire [   REC_COUNT_W:0] rec_total;
  wire                    rec_bypass;

  // Two head slots, one of them the head
  reg  [    RECORD_W-1:0] slot0_reg;
  reg  [    RECORD_W-1:0] slot1_reg;
  reg  [             1:0] slot_valid_reg;
  reg  [             1:0] slot_valid_next;
  reg                     head_sel_reg;
  wire                    head_valid;
  wire                    head_pop;
  wire                    fill_sel;
  wire                    fill_free;
  wire                    fill;
  wire [    RECORD_W-1:0] fill_data;
  reg                     alc_push;
  reg                     alc_push_last;
  wire [       ALC_W-1:0] alc_data;
  wire                    alc_s_ready;
  wire [       ALC_W-1:0] alc_head;
  wire                    alc_queue_valid;
  wire                    alc_queue_ready;
  wire [       ALC_W-1:0] alc_queue_head;
  wire [    RECORD_W-1:0] rec_head;

  // Skip of the frames that a line reset ends
  reg  [`ELD_FRAME_W-1:0] frame_reg;
  reg                     frame_valid_reg;
  reg                     last_header_reg;
  reg                     last_burst_reg;
  reg                     skip_frame_reg;
  reg                     skipping_reg;
  // Only the sign of each frame difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ELD_FRAME_W-1:0] fall_ahead_now;
  wire [`ELD_FRAME_W-1:0] fall_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    ended_now;
  wire                    ended;
  wire                    in_is_header;
  wire                    in_is_window;
  wire                    in_is_burst;
  wire                    skip_start;
  wire                    skipping;
  wire                    desc_drop;
  wire                    take_ready;
  wire                    held_flush;

  // Descriptor fields
  wire [             1:0] desc_kind;
  wire [             1:0] window_kind;
  wire [     POS_X_W-1:0] window_start;
  wire [     POS_X_W-1:0] window_length;
  wire [     POS_X_W-1:0] burst_start;
  wire [     POS_X_W-1:0] margin;
  wire [     POS_X_W-1:0] release_words;
  wire                    is_header;
  wire                    is_window;
  wire                    is_burst;
  wire                    is_alloc;
  wire                    is_trailer;
  wire                    is_quiet;
  wire                    needs_record;
  wire                    needs_alloc;

  assign desc_kind = desc_reg[`ELD_TL_KIND_MSB:`ELD_TL_KIND_LSB];
  assign window_kind = desc_reg[`ELD_TL_WIN_KIND_MSB:`ELD_TL_WIN_KIND_LSB];
  assign window_start = {1'b0, desc_reg[`ELD_TL_START_MSB:`ELD_TL_START_LSB]};
  assign window_length = {1'b0, desc_reg[`ELD_TL_LEN_MSB:`ELD_TL_LEN_LSB]};
  assign burst_start = {1'b0, desc_reg[`ELD_TL_BST_START_MSB:`ELD_TL_BST_START_LSB]};
  assign margin = {{(POS_X_W - 8) {1'b0}}, sup_margin};
  assign release_words = {{(POS_X_W - 8) {1'b0}}, sup_release};

  assign is_burst = desc_reg[`ELD_TL_BURST];
  assign is_header = !is_burst && (desc_kind == `ELD_TL_HEADER);
  assign is_window = !is_burst && (desc_kind == `ELD_TL_WINDOW);
  assign is_alloc = !is_burst && (desc_kind == `ELD_TL_ALLOC);
  assign is_trailer = !is_burst && (desc_kind == `ELD_TL_TRAILER);
  assign is_quiet = is_window && (window_kind == `ELD_WIN_QUIET);

  // Every descriptor but an allocation becomes a record and releases the held allocation
  assign needs_record = is_header || is_window || is_burst || is_trailer;
  assign needs_alloc = held_valid_reg && (is_alloc || needs_record);
  assign desc_done = desc_valid_reg && !clamp_wait && (!needs_record || rec_s_ready) &&
      (!needs_alloc || alc_s_ready);

  // Skip the rest of every frame that a line reset ends: the frame running at
  // the port, whose records the tracker discards, and a frame cut before the
  // port's boundary. The FIFO drops every descriptor up to the next header, so
  // the 772 of a full frame go in a few cycles instead of one a cycle, and the
  // next frame's header is at hand by its boundary. A window after the header is
  // kept for its ranging outcome. A burst keeps its first allocation, so the
  // parser never waits for one that was skipped. The rest of a burst whose walk
  // the reset cut is skipped as well, because those allocations take no report.
  // A burst that has not yet become a record is dropped with its allocations.
  assign in_is_burst = s_tl_data[`ELD_TL_BURST];
  assign in_is_header = !in_is_burst && (s_tl_data[`ELD_TL_KIND_MSB:`ELD_TL_KIND_LSB] == `ELD_TL_HEADER);
  assign in_is_window = !in_is_burst && (s_tl_data[`ELD_TL_KIND_MSB:`ELD_TL_KIND_LSB] == `ELD_TL_WINDOW);

  assign fall_ahead_now = ent_frame - frame_reg;
  assign fall_ahead = fall_frame - frame_reg;
  assign ended_now = line_fall && !fall_ahead_now[`ELD_FRAME_W-1];
  assign ended = fall_valid && !fall_ahead[`ELD_FRAME_W-1];

  assign skip_start = skip_frame_reg && !skipping_reg && (!last_header_reg || (s_tl_valid && !in_is_window)) &&
      ((desc_valid_reg && is_burst && !desc_done) || !last_burst_reg);
  assign skipping = skipping_reg || skip_start;
  assign s_tl_skip = skipping;
  assign desc_drop = skipping && desc_valid_reg && is_burst && !desc_done;

  assign take_ready = !desc_valid_reg || desc_done || desc_drop;
  assign desc_take = s_tl_valid && s_tl_ready;
  assign s_tl_ready = take_ready && !(skipping && !in_is_header);

  always @(posedge clk) begin
    if (rst) begin
      frame_valid_reg <= 1'b0;
      last_header_reg <= 1'b0;
      last_burst_reg <= 1'b0;
      skip_frame_reg <= 1'b0;
      skipping_reg <= 1'b0;
    end else begin
      if (desc_take) begin
        last_header_reg <= in_is_header;
        last_burst_reg  <= in_is_burst;
      end
      if (desc_take && in_is_header) begin
        frame_valid_reg <= 1'b1;
        skip_frame_reg <= 1'b0;
        skipping_reg <= 1'b0;
      end else begin
        if (frame_valid_reg && (ended_now || ended)) begin
          skip_frame_reg <= 1'b1;
        end
        if (skip_start) begin
          skipping_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (desc_take && in_is_header) begin
      frame_reg <= s_tl_data[`ELD_TL_FRAME_MSB:`ELD_TL_FRAME_LSB];
    end
  end

  // Capture a descriptor with its sums
  always @(posedge clk) begin
    if (rst) begin
      desc_valid_reg <= 1'b0;
    end else if (desc_take) begin
      desc_valid_reg <= 1'b1;
    end else if (desc_done || desc_drop) begin
      desc_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (desc_take) begin
      desc_reg <= s_tl_data;
      desc_delim_reg <= {1'b0, s_tl_data[`ELD_TL_BST_START_MSB:`ELD_TL_BST_START_LSB]}
          + {{(POS_X_W - 6) {1'b0}}, s_tl_data[`ELD_TL_BST_PRE_MSB:`ELD_TL_BST_PRE_LSB]}
          + {{(POS_X_W - 2) {1'b0}}, s_tl_data[`ELD_TL_BST_DELIM_MSB:`ELD_TL_BST_DELIM_LSB]};
      desc_end_reg <= {1'b0, s_tl_data[`ELD_TL_START_MSB:`ELD_TL_START_LSB]}
          + {1'b0, s_tl_data[`ELD_TL_LEN_MSB:`ELD_TL_LEN_LSB]} + report_words;
    end
  end

  // Keep the rate of the latest burst descriptor for the allocations that follow it
  always @(posedge clk) begin
    if (desc_take && in_is_burst) begin
      burst_rate_reg <= s_tl_data[`ELD_TL_RATE];
    end
  end

  assign report_words = burst_rate_reg ? ONE_POS : TWO_POS;
  assign report_short = {{(POS_X_W - 1) {1'b0}}, burst_rate_reg};

  // Clamp the margin of each burst to its own guard and preamble, over two cycles before
  // the record is built. The guard is the gap the map left before the burst.
  assign clamp_wait = is_burst && (clamp_step_reg != 2'd2);
  assign gap_room = (gap_reg > release_words) ? gap_reg - release_words - ONE_POS : {POS_X_W{1'b0}};

  always @(posedge clk) begin
    if (rst || desc_take || desc_done || desc_drop) begin
      clamp_step_reg <= 2'd0;
    end else if (desc_valid_reg && is_burst && clamp_wait) begin
      clamp_step_reg <= clamp_step_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (clamp_step_reg == 2'd0) begin
      gap_reg <= (burst_start > prev_end_reg) ? burst_start - prev_end_reg : {POS_X_W{1'b0}};
      pre_bound_reg <= {{(POS_X_W - 6) {1'b0}}, desc_reg[`ELD_TL_BST_PRE_MSB:`ELD_TL_BST_PRE_LSB]} +
          release_words + PRE_SLACK;
    end
    if (clamp_step_reg == 2'd1) begin
      if ((margin <= gap_room) && (margin <= pre_bound_reg)) begin
        burst_margin_reg <= margin;
      end else if (gap_room <= pre_bound_reg) begin
        burst_margin_reg <= gap_room;
      end else begin
        burst_margin_reg <= pre_bound_reg;
      end
    end
  end

  // Remember the margin of the burst whose end is the cursor
  always @(posedge clk) begin
    if (rst) begin
      prev_margin_reg <= {POS_X_W{1'b0}};
    end else if (desc_done && is_burst) begin
      prev_margin_reg <= burst_margin_reg;
    end
  end

  // Build the record
  always @(*) begin
    rec_push = desc_done && needs_record;
    rec_kind = KIND_END;
    rec_data = {RECORD_W{1'b0}};
    if (is_header) begin
      rec_kind = KIND_HEADER;
      rec_data[FRAME_LSB+:`ELD_FRAME_W] = desc_reg[`ELD_TL_FRAME_MSB:`ELD_TL_FRAME_LSB];
      rec_data[WITHHELD_BIT] = desc_reg[`ELD_TL_HDR_WITHHELD];
    end else if (is_quiet) begin
      rec_kind = KIND_QUIET;
      rec_data[START_LSB+:POS_X_W] = window_start;
      rec_data[LIMIT_LSB+:POS_X_W] = window_start + window_length;
      rec_data[CLOSE_LSB+:POS_X_W] = prev_end_reg + prev_margin_reg + release_words - ONE_POS;
      rec_data[CLOSE_VALID_BIT] = !first_reg;
    end else if (is_window) begin
      rec_kind = KIND_WINDOW;
      rec_data[WKIND_LSB+:2] = window_kind;
      rec_data[ONU_LSB+:`ELD_ONU_W] = desc_reg[`ELD_TL_WIN_ONU_MSB:`ELD_TL_WIN_ONU_LSB];
      rec_data[CONTINUED_BIT] = desc_reg[`ELD_TL_WIN_CONTINUED];
      rec_data[START_LSB+:POS_X_W] = window_start;
      rec_data[LIMIT_LSB+:POS_X_W] = window_start + window_length;
      rec_data[RATE_BIT] = desc_reg[`ELD_TL_RATE];
    end else if (is_burst) begin
      rec_kind = KIND_BURST;
      rec_data[ONU_LSB+:`ELD_ONU_W] = desc_reg[`ELD_TL_BST_ONU_MSB:`ELD_TL_BST_ONU_LSB];
      rec_data[EQD_LSB+:`ELD_EQD_W] = desc_reg[`ELD_TL_BST_EQD_MSB:`ELD_TL_BST_EQD_LSB];
      rec_data[START_LSB+:POS_X_W] = (burst_start > burst_margin_reg) ? burst_start - burst_margin_reg
          : {POS_X_W{1'b0}};
      rec_data[DELIM_LSB+:`ELD_POS_W] = desc_delim_reg[`ELD_POS_W-1:0];
      rec_data[LOW_LSB+:POS_X_W] = (desc_delim_reg > burst_margin_reg) ? desc_delim_reg - burst_margin_reg
          : {POS_X_W{1'b0}};
      rec_data[HIGH_LSB+:POS_X_W] = desc_delim_reg + burst_margin_reg;
      rec_data[FREE_LSB+:POS_X_W] = first_reg ? prev_end_reg : prev_end_reg + release_words;
      rec_data[CLOSE_LSB+:POS_X_W] = prev_end_reg + prev_margin_reg + release_words - ONE_POS;
      rec_data[CLOSE_VALID_BIT] = !first_reg;
      rec_data[RATE_BIT] = desc_reg[`ELD_TL_RATE];
    end
    rec_data[KIND_LSB+:3] = rec_kind;
  end

  // Hand the held allocation on as the last of its burst once the skip has
  // started and no descriptor is in flight. The skip takes only a header, which
  // may not come until a later map is built, and the parser's drain must not wait
  // for it.
  assign held_flush = skipping_reg && held_valid_reg && !desc_valid_reg && alc_s_ready;

  // Hold one allocation back until the next descriptor tells whether it ends its burst
  always @(*) begin
    alc_push = (desc_done && needs_alloc) || held_flush;
    alc_push_last = held_flush || !is_alloc;
    held_valid_next = held_valid_reg && !held_flush;
    prev_end_next = prev_end_reg;
    first_next = first_reg;
    if (desc_done) begin
      if (is_alloc) begin
        held_valid_next = 1'b1;
        prev_end_next   = desc_end_reg;
      end else if (needs_record) begin
        held_valid_next = 1'b0;
      end
      if (is_header) begin
        prev_end_next = {POS_X_W{1'b0}};
        first_next = 1'b1;
      end else if (is_window && !is_quiet) begin
        prev_end_next = window_start + window_length;
      end else if (is_burst) begin
        first_next = 1'b0;
      end
    end
  end

  assign alc_data = {alc_push_last, held_span_reg, held_alloc_reg};

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg <= 1'b0;
      prev_end_reg <= {POS_X_W{1'b0}};
      first_reg <= 1'b1;
    end else begin
      held_valid_reg <= held_valid_next;
      prev_end_reg <= prev_end_next;
      first_reg <= first_next;
    end
  end

  // Hold the allocation with the index of its last air-time word less one, which is
  // len at 10G and len - 1 at 25G, so the walk finds its end with an equality
  always @(posedge clk) begin
    if (desc_done && is_alloc) begin
      held_alloc_reg <= desc_reg[`ELD_TL_ALC_ALLOC_MSB:`ELD_TL_ALC_ALLOC_LSB];
      held_span_reg  <= {1'b0, desc_reg[`ELD_TL_LEN_MSB:`ELD_TL_LEN_LSB]} - report_short;
    end
  end

  // Hold the record head in one of two slots and fill the free slot from
  // registered state alone. The consumer's ready then only flips the head
  // select, and a record still shows one cycle after its push.
  assign head_valid = slot_valid_reg[head_sel_reg];
  assign head_pop = head_valid && m_rec_ready;
  assign fill_sel = head_valid ? !head_sel_reg : head_sel_reg;
  assign fill_free = (slot_valid_reg != 2'b11);
  assign fill = fill_free && (rec_queue_valid || rec_push);
  assign fill_data = rec_queue_valid ? rec_queue_head : rec_data;
  assign rec_bypass = rec_push && !rec_queue_valid && fill_free;
  assign rec_queue_push = rec_push && !rec_bypass;
  assign rec_queue_pop = rec_queue_valid && fill_free;

  // Count the slots against the record depth
  assign rec_total = {1'b0, rec_queue_count} + {{REC_COUNT_W{1'b0}}, slot_valid_reg[0]}
      + {{REC_COUNT_W{1'b0}}, slot_valid_reg[1]};
  assign rec_s_ready = (rec_total != REC_FULL);

  eld_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(REC_QUEUE_DEPTH)
  ) u_record_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rec_queue_push),
      .s_ready(rec_queue_s_ready),
      .s_data (rec_data),
      .m_valid(rec_queue_valid),
      .m_ready(rec_queue_pop),
      .m_data (rec_queue_head),
      .count  (rec_queue_count)
  );

  // Step the slots
  always @(*) begin
    slot_valid_next = slot_valid_reg;
    if (head_pop) begin
      slot_valid_next[head_sel_reg] = 1'b0;
    end
    if (fill) begin
      slot_valid_next[fill_sel] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= 2'b00;
      head_sel_reg   <= 1'b0;
    end else begin
      slot_valid_reg <= slot_valid_next;
      if (head_pop) begin
        head_sel_reg <= !head_sel_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (fill && !fill_sel) begin
      slot0_reg <= fill_data;
    end
    if (fill && fill_sel) begin
      slot1_reg <= fill_data;
    end
  end

  assign rec_head = head_sel_reg ? slot1_reg : slot0_reg;
  assign m_rec_valid = head_valid;

  // Allocation queue
  eld_fifo #(
      .WIDTH(ALC_W),
      .DEPTH(ALLOC_DEPTH)
  ) u_alloc_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(alc_push),
      .s_ready(alc_s_ready),
      .s_data (alc_data),
      .m_valid(alc_queue_valid),
      .m_ready(alc_queue_ready),
      .m_data (alc_queue_head),
      // The occupancy is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Register the head, so that the walk's compares start from flops
  eld_reg_slice #(
      .WIDTH(ALC_W)
  ) u_alloc_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(alc_queue_valid),
      .s_ready(alc_queue_ready),
      .s_data (alc_queue_head),
      .m_valid(m_alc_valid),
      .m_ready(m_alc_ready),
      .m_data (alc_head)
  );

  // Unpack the queue heads
  assign m_rec_header = (rec_head[KIND_LSB+:3] == KIND_HEADER);
  assign m_rec_window = (rec_head[KIND_LSB+:3] == KIND_WINDOW);
  assign m_rec_burst = (rec_head[KIND_LSB+:3] == KIND_BURST);
  assign m_rec_quiet = (rec_head[KIND_LSB+:3] == KIND_QUIET);
  assign m_rec_end = (rec_head[KIND_LSB+:3] == KIND_END);
  assign m_rec_frame = rec_head[FRAME_LSB+:`ELD_FRAME_W];
  assign m_rec_window_kind = rec_head[WKIND_LSB+:2];
  assign m_rec_withheld = rec_head[WITHHELD_BIT];
  assign m_rec_continued = rec_head[CONTINUED_BIT];
  assign m_rec_onu = rec_head[ONU_LSB+:`ELD_ONU_W];
  assign m_rec_eqd = rec_head[EQD_LSB+:`ELD_EQD_W];
  assign m_rec_start = rec_head[START_LSB+:POS_X_W];
  assign m_rec_limit = rec_head[LIMIT_LSB+:POS_X_W];
  assign m_rec_delim = rec_head[DELIM_LSB+:`ELD_POS_W];
  assign m_rec_search_low = rec_head[LOW_LSB+:POS_X_W];
  assign m_rec_search_high = rec_head[HIGH_LSB+:POS_X_W];
  assign m_rec_free = rec_head[FREE_LSB+:POS_X_W];
  assign m_rec_close = rec_head[CLOSE_LSB+:POS_X_W];
  assign m_rec_close_valid = rec_head[CLOSE_VALID_BIT];
  assign m_rec_rate = rec_head[RATE_BIT];

  assign m_alc_alloc = alc_head[ALC_ALLOC_LSB+:`ELD_ALLOC_W];
  assign m_alc_span = alc_head[ALC_SPAN_LSB+:POS_X_W];
  assign m_alc_last = alc_head[ALC_LAST_BIT];

endmodule
