// Supervisor frame and search tracker

`include "eld_defs.vh"

module eld_sup_track (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    port_active,
    input  wire                    line_up,
    input  wire                    line_fall,
    input  wire                    ent_live,
    input  wire                    ent_boundary,
    input  wire [  `ELD_POS_W-1:0] ent_pos,
    input  wire [`ELD_FRAME_W-1:0] ent_frame,
    input  wire [`ELD_FRAME_W-1:0] ent_port_frame,
    input  wire                    ent_begun,
    input  wire                    ent_signal,
    input  wire                    ent_delim,
    input  wire                    ent_rate,
    input  wire                    s_rec_valid,
    output wire                    s_rec_ready,
    input  wire                    s_rec_header,
    input  wire                    s_rec_window,
    input  wire                    s_rec_burst,
    input  wire                    s_rec_quiet,
    input  wire                    s_rec_end,
    input  wire [`ELD_FRAME_W-1:0] s_rec_frame,
    input  wire [             1:0] s_rec_window_kind,
    input  wire                    s_rec_withheld,
    input  wire                    s_rec_continued,
    input  wire [  `ELD_ONU_W-1:0] s_rec_onu,
    input  wire [  `ELD_EQD_W-1:0] s_rec_eqd,
    input  wire [    `ELD_POS_W:0] s_rec_start,
    input  wire [    `ELD_POS_W:0] s_rec_limit,
    input  wire [  `ELD_POS_W-1:0] s_rec_delim,
    input  wire [    `ELD_POS_W:0] s_rec_search_low,
    input  wire [    `ELD_POS_W:0] s_rec_search_high,
    input  wire [    `ELD_POS_W:0] s_rec_free,
    input  wire [    `ELD_POS_W:0] s_rec_close,
    input  wire                    s_rec_close_valid,
    input  wire                    s_rec_rate,
    input  wire                    parse_drain_ready,
    output reg                     hand_walk,
    output reg                     hand_drain,
    output wire [             8:0] hand_offset,
    output wire                    hand_overlap,
    output wire [  `ELD_POS_W-1:0] hand_delim,
    output wire [  `ELD_ONU_W-1:0] hand_onu,
    output wire [  `ELD_EQD_W-1:0] hand_eqd,
    output wire                    hand_rate,
    output wire                    hand_received,
    output wire [`ELD_FRAME_W-1:0] frame,
    output reg                     missing_valid,
    output wire                    monitor_active,
    output wire                    monitored,
    output wire                    mark_hold,
    output wire                    run_start,
    output wire [`ELD_FRAME_W-1:0] run_frame,
    output wire                    run_continued,
    output wire                    header_take,
    output wire [`ELD_FRAME_W-1:0] header_frame_taken,
    output wire                    wrec_valid,
    output wire                    wrec_checked,
    output wire                    wrec_withheld,
    output wire [`ELD_FRAME_W-1:0] wrec_frame,
    output wire [             1:0] wrec_kind,
    output wire [  `ELD_ONU_W-1:0] wrec_onu,
    output wire                    wrec_continued,
    output wire [    `ELD_POS_W:0] wrec_limit,
    output wire                    wrec_rate,
    output wire                    fall_valid,
    output wire [`ELD_FRAME_W-1:0] fall_frame
);

  localparam POS_X_W = `ELD_POS_W + 1;
  localparam REC_W = 5 + `ELD_FRAME_W + 2 + 2 + `ELD_ONU_W + `ELD_EQD_W + 6 * POS_X_W + `ELD_POS_W + 2;

  // Sequencer states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_HOLD = 3'd1;
  localparam [2:0] STATE_RUN = 3'd2;
  localparam [2:0] STATE_DISCARD = 3'd3;

  // Record head
  wire [       REC_W-1:0] s_rec_data;
  wire [       REC_W-1:0] rec_data;
  wire                    rec_valid;
  reg                     rec_ready;
  wire                    rec_header;
  wire                    rec_window;
  wire                    rec_burst;
  wire                    rec_quiet;
  wire                    rec_end;
  wire [`ELD_FRAME_W-1:0] rec_frame;
  wire [             1:0] rec_window_kind;
  wire                    rec_withheld;
  wire                    rec_continued;
  wire [  `ELD_ONU_W-1:0] rec_onu;
  wire [  `ELD_EQD_W-1:0] rec_eqd;
  wire [     POS_X_W-1:0] rec_start;
  wire [     POS_X_W-1:0] rec_limit;
  wire [  `ELD_POS_W-1:0] rec_delim;
  wire [     POS_X_W-1:0] rec_search_low;
  wire [     POS_X_W-1:0] rec_search_high;
  wire [     POS_X_W-1:0] rec_free;
  wire [     POS_X_W-1:0] rec_close;
  wire                    rec_close_valid;
  wire                    rec_rate;

  reg  [             2:0] state_reg;
  reg  [             2:0] state_next;
  reg  [`ELD_FRAME_W-1:0] held_frame_reg;
  reg                     held_withheld_reg;
  reg  [`ELD_FRAME_W-1:0] frame_reg;
  reg                     withheld_reg;
  reg                     monitor_reg;
  reg                     monitor_next;
  reg                     start_run;
  reg                     take_header;

  // Frame cut by a line reset
  reg                     fall_valid_reg;
  reg                     cut_valid_reg;
  reg  [`ELD_FRAME_W-1:0] cut_frame_reg;

  // Frame windows
  reg                     rd_valid_reg;
  reg  [     POS_X_W-1:0] rd_start_reg;
  reg  [     POS_X_W-1:0] rd_limit_reg;
  reg                     quiet_valid_reg;
  reg  [     POS_X_W-1:0] quiet_start_reg;
  reg  [     POS_X_W-1:0] quiet_limit_reg;
  reg  [     POS_X_W-1:0] quiet_last_reg;
  reg                     quiet_shared_reg;
  reg                     quiet_shared;
  reg                     tail_valid_reg;
  reg  [     POS_X_W-1:0] tail_close_reg;

  // Latest sample with signal low
  reg                     low_valid_reg;
  reg  [  `ELD_POS_W-1:0] low_pos_reg;

  wire [     POS_X_W-1:0] pos;
  wire [`ELD_FRAME_W-1:0] header_frame;
  // Only the sign of each frame difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ELD_FRAME_W-1:0] ahead_held;
  wire [`ELD_FRAME_W-1:0] ahead_now;
  wire [`ELD_FRAME_W-1:0] behind_cut;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    due_held;
  wire                    due_now;
  wire                    header_due;
  wire                    header_stale_at_boundary;
  wire                    header_stale_now;
  wire                    held_cut;
  wire                    in_search;
  wire                    delim_found;
  wire                    search_over;
  wire                    low_seen;
  reg                     in_span;
  reg                     in_window;
  reg                     in_quiet;
  wire                    boundary;
  wire                    run_burst;
  wire                    use_head;

  // Register the record head, so that the search and frame compares start from
  // flops rather than from the timeline's head select
  assign s_rec_data = {
    s_rec_header,
    s_rec_window,
    s_rec_burst,
    s_rec_quiet,
    s_rec_end,
    s_rec_frame,
    s_rec_window_kind,
    s_rec_withheld,
    s_rec_continued,
    s_rec_onu,
    s_rec_eqd,
    s_rec_start,
    s_rec_limit,
    s_rec_delim,
    s_rec_search_low,
    s_rec_search_high,
    s_rec_free,
    s_rec_close,
    s_rec_close_valid,
    s_rec_rate
  };

  eld_reg_slice #(
      .WIDTH(REC_W)
  ) u_record_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rec_valid),
      .s_ready(s_rec_ready),
      .s_data (s_rec_data),
      .m_valid(rec_valid),
      .m_ready(rec_ready),
      .m_data (rec_data)
  );

  assign {
    rec_header,
    rec_window,
    rec_burst,
    rec_quiet,
    rec_end,
    rec_frame,
    rec_window_kind,
    rec_withheld,
    rec_continued,
    rec_onu,
    rec_eqd,
    rec_start,
    rec_limit,
    rec_delim,
    rec_search_low,
    rec_search_high,
    rec_free,
    rec_close,
    rec_close_valid,
    rec_rate
  } = rec_data;

  assign pos = {1'b0, ent_pos};
  assign boundary = ent_live && ent_boundary;

  // Compare the held and the queued header with the port frame side by side,
  // so the state only picks a result and does not lead into the subtraction
  assign header_frame = (state_reg == STATE_HOLD) ? held_frame_reg : rec_frame;
  assign ahead_held = held_frame_reg - ent_port_frame;
  assign ahead_now = rec_frame - ent_port_frame;
  assign due_held = (held_frame_reg == ent_port_frame);
  assign due_now = (rec_frame == ent_port_frame);
  assign header_due = (state_reg == STATE_HOLD) ? due_held : due_now;
  assign header_stale_at_boundary = (state_reg == STATE_HOLD) ? ahead_held[`ELD_FRAME_W-1] : ahead_now[`ELD_FRAME_W-1];
  assign header_stale_now = ent_begun && (ahead_now[`ELD_FRAME_W-1] || due_now);

  // Note the frame that a line reset cut before the port's boundary. That frame
  // and every earlier one never begin at the port, so a held header of one is
  // dropped at once. Until the next boundary the timeline reader skips the rest
  // of every frame up to the one of the fall.
  always @(posedge clk) begin
    if (rst) begin
      fall_valid_reg <= 1'b0;
      cut_valid_reg  <= 1'b0;
    end else if (line_fall) begin
      fall_valid_reg <= 1'b1;
      cut_valid_reg  <= (ent_frame != ent_port_frame);
    end else if (boundary) begin
      fall_valid_reg <= 1'b0;
      cut_valid_reg  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (line_fall) begin
      cut_frame_reg <= ent_frame;
    end
  end

  assign behind_cut = cut_frame_reg - held_frame_reg;
  assign held_cut = cut_valid_reg && !behind_cut[`ELD_FRAME_W-1];

  // Search the current burst window
  assign run_burst = (state_reg == STATE_RUN) && rec_valid && rec_burst;
  assign in_search = (pos >= rec_search_low) && (pos <= rec_search_high);
  assign delim_found = run_burst && ent_live && ent_delim && in_search;
  assign search_over = run_burst && ent_live && !delim_found && (pos >= rec_search_high);
  assign low_seen = (ent_live && !ent_signal) || (low_valid_reg && ({1'b0, low_pos_reg} >= rec_free));

  assign hand_offset = pos[8:0] - rec_delim[8:0];
  assign hand_overlap = !low_seen;
  assign hand_delim = rec_delim;
  assign hand_onu = rec_onu;
  assign hand_eqd = rec_eqd;
  assign hand_rate = rec_rate;
  assign hand_received = ent_rate;
  assign frame = frame_reg;

  // Step the sequencer
  always @(*) begin
    state_next = state_reg;
    rec_ready = 1'b0;
    hand_walk = 1'b0;
    hand_drain = 1'b0;
    missing_valid = 1'b0;
    start_run = 1'b0;
    take_header = 1'b0;
    case (state_reg)
      STATE_IDLE: begin
        if (rec_valid && rec_header) begin
          rec_ready   = 1'b1;
          take_header = 1'b1;
          if (boundary) begin
            if (header_due && port_active) begin
              start_run  = 1'b1;
              state_next = STATE_RUN;
            end else if (header_due || header_stale_at_boundary) begin
              state_next = STATE_DISCARD;
            end else begin
              state_next = STATE_HOLD;
            end
          end else if (header_stale_now) begin
            state_next = STATE_DISCARD;
          end else begin
            state_next = STATE_HOLD;
          end
        end else if (rec_valid && (!rec_burst || parse_drain_ready)) begin
          rec_ready  = 1'b1;
          hand_drain = rec_burst;
        end
      end
      STATE_HOLD: begin
        if (boundary) begin
          if (header_due && port_active) begin
            start_run  = 1'b1;
            state_next = STATE_RUN;
          end else if (header_due || header_stale_at_boundary) begin
            state_next = STATE_DISCARD;
          end
        end else if (held_cut) begin
          state_next = STATE_DISCARD;
        end
      end
      STATE_RUN: begin
        if (line_fall || boundary) begin
          state_next = STATE_DISCARD;
        end else if (rec_valid) begin
          if (rec_header) begin
            state_next = STATE_IDLE;
          end else if (rec_burst) begin
            if (delim_found) begin
              rec_ready = 1'b1;
              hand_walk = 1'b1;
            end else if (search_over) begin
              rec_ready = 1'b1;
              hand_drain = 1'b1;
              missing_valid = 1'b1;
            end
          end else begin
            rec_ready = 1'b1;
            if (rec_end) begin
              state_next = STATE_IDLE;
            end
          end
        end
      end
      STATE_DISCARD: begin
        if (rec_valid) begin
          if (rec_header) begin
            state_next = STATE_IDLE;
          end else if (!rec_burst || parse_drain_ready) begin
            rec_ready  = 1'b1;
            hand_drain = rec_burst;
            if (rec_end) begin
              state_next = STATE_IDLE;
            end
          end
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  // Keep the monitor on from the frame boundary to the next boundary
  always @(*) begin
    monitor_next = monitor_reg;
    if (boundary) begin
      monitor_next = start_run;
    end
    if (line_fall || !line_up) begin
      monitor_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= STATE_IDLE;
      monitor_reg <= 1'b0;
    end else begin
      state_reg   <= state_next;
      monitor_reg <= monitor_next;
    end
  end

  always @(posedge clk) begin
    if (take_header) begin
      held_frame_reg <= rec_frame;
      held_withheld_reg <= rec_withheld;
    end
    if (start_run) begin
      frame_reg <= header_frame;
      withheld_reg <= (state_reg == STATE_HOLD) ? held_withheld_reg : rec_withheld;
    end
  end

  // Register the frame windows
  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
      quiet_valid_reg <= 1'b0;
      quiet_shared_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
    end else if (start_run) begin
      rd_valid_reg <= 1'b0;
      quiet_valid_reg <= 1'b0;
      quiet_shared_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
    end else if ((state_reg == STATE_RUN) && rec_valid && rec_ready) begin
      if (rec_window) begin
        rd_valid_reg <= 1'b1;
      end
      if (rec_quiet) begin
        quiet_valid_reg  <= 1'b1;
        quiet_shared_reg <= quiet_shared;
        tail_valid_reg   <= rec_close_valid;
      end
    end
  end

  always @(posedge clk) begin
    if ((state_reg == STATE_RUN) && rec_valid && rec_ready) begin
      if (rec_window) begin
        rd_start_reg <= rec_start;
        rd_limit_reg <= rec_limit;
      end
      if (rec_quiet) begin
        quiet_start_reg <= rec_start;
        quiet_limit_reg <= rec_limit;
        quiet_last_reg  <= rec_limit - 1'b1;
        tail_close_reg  <= rec_close;
      end
    end
  end

  // A quiet window that a window part runs into marks only at its last position
  always @(*) begin
    quiet_shared = rd_valid_reg && (rd_limit_reg > rec_start);
  end

  // Track the latest low signal of the frame
  always @(posedge clk) begin
    if (rst) begin
      low_valid_reg <= 1'b0;
    end else if (ent_live && !ent_signal) begin
      low_valid_reg <= 1'b1;
    end else if (boundary || line_fall) begin
      low_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ent_live && !ent_signal) begin
      low_pos_reg <= ent_pos;
    end
  end

  // Classify the position for the rogue monitor
  assign use_head = (state_reg == STATE_RUN) || (start_run && (state_reg == STATE_HOLD));

  always @(*) begin
    in_window = 1'b0;
    in_quiet  = 1'b0;
    in_span   = 1'b0;
    if (use_head && rec_valid) begin
      if (rec_window) begin
        in_window = (pos >= rec_start) && (pos < rec_limit);
      end else if (rec_burst) begin
        in_span = (rec_close_valid && (pos <= rec_close)) || (pos >= rec_start);
      end else if (rec_quiet) begin
        in_quiet = (pos >= rec_start) && (pos < rec_limit);
        in_span  = rec_close_valid && (pos <= rec_close);
      end
    end else if (use_head || start_run) begin
      in_span = 1'b1;
    end else begin
      in_quiet = quiet_valid_reg && (pos >= quiet_start_reg) && (pos < quiet_limit_reg);
      in_span  = tail_valid_reg && (pos <= tail_close_reg);
    end
    if (!start_run && rd_valid_reg && (pos >= rd_start_reg) && (pos < rd_limit_reg)) begin
      in_window = 1'b1;
    end
  end

  assign monitor_active = ent_live && (boundary ? start_run : monitor_reg);
  assign monitored = in_quiet || !(in_window || in_span);

  // Hold the mark in a shared quiet window until its last position. Where the
  // quiet record is still at the head, its last position has not come yet.
  assign mark_hold = in_quiet && ((use_head && rec_valid && rec_quiet)
      ? quiet_shared
      : (quiet_shared_reg && (pos != quiet_last_reg)));

  // Frame and window record events for the window responses
  assign run_start = start_run;
  assign run_frame = header_frame;
  assign run_continued = use_head && rec_valid && rec_window && rec_continued;
  assign header_take = take_header;
  assign header_frame_taken = rec_frame;
  assign wrec_valid = rec_valid && rec_ready && rec_window;
  assign wrec_checked = (state_reg == STATE_RUN);
  assign wrec_withheld = withheld_reg;
  // A run starts from the held header and takes no other, so the held frame is
  // the running one too. Using it keeps the state decode out of the window's
  // frame increment.
  assign wrec_frame = held_frame_reg;
  assign wrec_kind = rec_window_kind;
  assign wrec_onu = rec_onu;
  assign wrec_continued = rec_continued;
  assign wrec_limit = rec_limit;
  assign wrec_rate = rec_rate;
  assign fall_valid = fall_valid_reg;
  assign fall_frame = cut_frame_reg;

endmodule
