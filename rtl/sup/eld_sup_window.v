// Supervisor window responses and ranging outcomes

`include "eld_defs.vh"

module eld_sup_window #(
    parameter PORT          = 0,
    parameter ONUS_PER_PORT = 256,
    parameter FRAME_LENGTH  = `ELD_FRAME_WORDS
) (
    input  wire                    clk,
    input  wire                    rst,
    // Line entry of the lane
    input  wire                    line_fall,
    input  wire                    ent_live,
    input  wire                    ent_boundary,
    input  wire [  `ELD_POS_W-1:0] ent_pos,
    input  wire                    ent_delim,
    input  wire                    ent_word_valid,
    input  wire [            63:0] ent_data,
    input  wire                    ent_rate,
    input  wire                    monitor_active,
    // Frame and record events of the tracker
    input  wire                    run_start,
    input  wire [`ELD_FRAME_W-1:0] run_frame,
    input  wire                    run_continued,
    input  wire                    header_take,
    input  wire [`ELD_FRAME_W-1:0] header_frame_taken,
    input  wire                    wrec_valid,
    input  wire                    wrec_checked,
    input  wire                    wrec_withheld,
    input  wire [`ELD_FRAME_W-1:0] wrec_frame,
    input  wire [             1:0] wrec_kind,
    input  wire [  `ELD_ONU_W-1:0] wrec_onu,
    input  wire                    wrec_continued,
    input  wire [    `ELD_POS_W:0] wrec_limit,
    input  wire                    wrec_rate,
    // Good discovery responses
    output wire                    m_disc_valid,
    output wire [            63:0] m_disc_sn,
    output wire [  `ELD_POS_W-1:0] m_disc_xr,
    output wire [`ELD_FRAME_W-1:0] m_disc_frame,
    // Ranged ONUs
    output wire                    m_range_valid,
    output wire [  `ELD_ONU_W-1:0] m_range_onu,
    output wire [  `ELD_POS_W-1:0] m_range_xr,
    // Ranging outcomes for the port record
    output wire                    outcome_valid,
    output wire [             7:0] outcome_ierr,
    output wire [            63:0] outcome_addr,
    output wire                    lost_valid,
    output wire [            63:0] lost_addr,
    // RANGING counts
    output wire [            31:0] ranged_count,
    output wire [            31:0] failed_count
);

  localparam integer ONU_MASK_VALUE = ONUS_PER_PORT - 1;
  localparam [`ELD_ONU_W-1:0] ONU_MASK = ONU_MASK_VALUE[`ELD_ONU_W-1:0];
  localparam [`ELD_PORT_W-1:0] PORT_INDEX = PORT[`ELD_PORT_W-1:0];
  localparam integer FRAME_LENGTH_VALUE = FRAME_LENGTH;
  localparam [`ELD_POS_W-1:0] FRAME_WORDS = FRAME_LENGTH_VALUE[`ELD_POS_W-1:0];
  localparam [`ELD_POS_W:0] FRAME_WORDS_X = FRAME_LENGTH_VALUE[`ELD_POS_W:0];
  localparam [`ELD_FRAME_W-1:0] ONE_FRAME = 1;

  // Words counted in a response, by kind and rate
  localparam [1:0] WORDS_DISCOVERY = 2'd3;
  localparam [1:0] WORDS_RANGING = 2'd2;
  localparam [1:0] WORDS_DISCOVERY_25G = 2'd2;
  localparam [1:0] WORDS_RANGING_25G = 2'd1;

  // Window context: the own part, then the continued part
  reg                     ctx_valid_reg;
  reg                     ctx_continued_reg;
  reg                     ctx_cut_reg;
  reg  [             1:0] ctx_kind_reg;
  reg                     ctx_rate_reg;
  reg  [             1:0] ctx_words_reg;
  reg  [  `ELD_ONU_W-1:0] ctx_onu_reg;
  reg  [`ELD_FRAME_W-1:0] ctx_frame_reg;
  reg  [`ELD_FRAME_W-1:0] ctx_next_frame_reg;
  reg  [    `ELD_POS_W:0] ctx_limit_reg;
  reg                     ctx_long_reg;
  reg  [  `ELD_POS_W-1:0] ctx_rest_reg;
  reg                     ctx_seen_reg;

  // Response under assembly
  reg                     resp_active_reg;
  reg                     resp_first_reg;
  reg  [  `ELD_POS_W-1:0] resp_xr_reg;
  reg  [             1:0] resp_count_reg;
  reg                     resp_mismatch_reg;
  reg  [            31:0] resp_word0_reg;
  reg  [            31:0] resp_word1_reg;
  reg  [            15:0] resp_crc_reg;

  // Decisions of the entry cycle
  wire                    boundary;
  wire                    own_part;
  wire                    carry_on;
  wire                    own_ends;
  wire                    part_over;
  wire                    close_end;
  wire                    close_drop;
  wire                    abort;
  wire                    in_window;
  wire                    taking;
  wire                    response_cut;
  wire                    word_in;
  wire                    response_full;
  wire                    response_short;
  wire                    response_end;
  wire                    response_start;
  wire [  `ELD_POS_W-1:0] window_pos;
  wire [            15:0] crc_base;
  wire                    record_start;
  wire                    record_lost;

  // Response end stage
  reg                     end_valid_reg;
  reg                     end_complete_reg;
  reg                     end_mismatch_reg;
  reg                     end_first_reg;
  reg  [             1:0] end_kind_reg;
  reg  [  `ELD_ONU_W-1:0] end_onu_reg;
  reg  [`ELD_FRAME_W-1:0] end_frame_reg;
  reg  [  `ELD_POS_W-1:0] end_xr_reg;
  reg  [            31:0] end_word0_reg;
  reg  [            31:0] end_word1_reg;
  reg  [            31:0] end_last_reg;
  reg  [            15:0] end_crc_reg;
  reg                     close_valid_reg;
  reg  [             7:0] close_ierr_reg;
  reg  [  `ELD_ONU_W-1:0] close_onu_reg;
  reg  [            15:0] close_frame_reg;
  reg                     lost_valid_reg;
  reg  [  `ELD_ONU_W-1:0] lost_onu_reg;
  reg  [            15:0] lost_frame_reg;

  // Outcome stage
  reg                     disc_valid_reg;
  reg  [            63:0] disc_sn_reg;
  reg  [  `ELD_POS_W-1:0] disc_xr_reg;
  reg  [`ELD_FRAME_W-1:0] disc_frame_reg;
  reg                     range_valid_reg;
  reg  [  `ELD_ONU_W-1:0] range_onu_reg;
  reg  [  `ELD_POS_W-1:0] range_xr_reg;
  reg                     outcome_valid_reg;
  reg  [             7:0] outcome_ierr_reg;
  reg  [            63:0] outcome_addr_reg;
  reg                     lost_out_valid_reg;
  reg  [            63:0] lost_out_addr_reg;
  reg  [            31:0] ranged_count_reg;
  reg  [            31:0] failed_count_reg;
  wire                    crc_good;
  wire                    onu_match;
  wire                    ranging_end;
  wire                    ranging_close;
  wire                    ranged;
  wire [             7:0] end_ierr;
  wire [             1:0] record_words;
  wire                    crc_match;
  wire                    split_last;
  wire                    ranging_25g;
  wire [            15:0] end_crc;
  wire [            31:0] end_last;
  wire [            31:0] end_word0;

  // Advance the CRC by one bit, MSB first
  function [15:0] crc_bit;
    input [15:0] crc;
    input bit_in;
    begin
      crc_bit = {crc[14:0], 1'b0} ^ ((crc[15] ^ bit_in) ? `ELD_CRC16_POLY : 16'h0000);
    end
  endfunction

  // Advance the CRC over a whole word
  function [15:0] crc_word;
    input [15:0] crc;
    input [31:0] data;
    integer i;
    begin
      crc_word = crc;
      for (i = 31; i >= 0; i = i - 1) begin
        crc_word = crc_bit(crc_word, data[i]);
      end
    end
  endfunction

  // Advance the CRC over the upper half of a word
  function [15:0] crc_half;
    input [15:0] crc;
    input [15:0] data;
    integer i;
    begin
      crc_half = crc;
      for (i = 15; i >= 0; i = i - 1) begin
        crc_half = crc_bit(crc_half, data[i]);
      end
    end
  endfunction

  assign boundary = ent_live && ent_boundary;

  // Start a context from a checked own window, or lose a ranging window whose
  // frame is not checked or whose map was withheld
  assign record_start = wrec_valid && !wrec_continued && wrec_checked && !wrec_withheld
      && ((wrec_kind == `ELD_WIN_DISCOVERY) || (wrec_kind == `ELD_WIN_RANGING));
  assign record_lost = wrec_valid && !wrec_continued && (!wrec_checked || wrec_withheld)
      && (wrec_kind == `ELD_WIN_RANGING);

  // Follow the window's parts. The own part ends at the window's length or at
  // the boundary; a long window goes on only into a checked frame right after
  // the own frame whose first record is the continued window.
  assign own_part = ctx_valid_reg && !ctx_continued_reg;
  assign carry_on = own_part && boundary && ctx_long_reg && !ctx_cut_reg && run_start
      && (run_frame == ctx_next_frame_reg) && run_continued;
  assign own_ends = own_part && !carry_on && (boundary || ({1'b0, ent_pos} >= ctx_limit_reg));
  assign part_over = ctx_valid_reg && ctx_continued_reg && (boundary || (ent_pos >= ctx_rest_reg));
  assign abort = ctx_valid_reg && line_fall;
  assign close_end = ent_live && !abort && (part_over || (own_ends && !ctx_long_reg));
  assign close_drop = ent_live && !abort && own_ends && ctx_long_reg;

  // Take responses inside the window's checked parts
  assign window_pos = (ctx_continued_reg || carry_on) ? ent_pos + FRAME_WORDS : ent_pos;
  assign in_window = ctx_valid_reg && !own_ends && !part_over;
  assign taking = ent_live && !line_fall && monitor_active && in_window;

  assign response_cut = resp_active_reg && (close_end || close_drop);
  assign word_in = taking && resp_active_reg && !ent_delim && ent_word_valid;
  assign response_full = word_in && (resp_count_reg + 2'd1 == ctx_words_reg);
  assign response_short = taking && resp_active_reg && (ent_delim || !ent_word_valid);
  assign response_end = response_full || response_short || response_cut;
  assign response_start = taking && ent_delim;
  assign crc_base = (resp_count_reg == 2'd0) ? `ELD_CRC16_INIT : resp_crc_reg;

  // Count a response's words at the window's rate
  assign record_words = (wrec_kind == `ELD_WIN_DISCOVERY)
      ? (wrec_rate ? WORDS_DISCOVERY_25G : WORDS_DISCOVERY)
      : (wrec_rate ? WORDS_RANGING_25G : WORDS_RANGING);

  // Step the context
  always @(posedge clk) begin
    if (rst) begin
      ctx_valid_reg     <= 1'b0;
      ctx_continued_reg <= 1'b0;
      ctx_cut_reg       <= 1'b0;
      ctx_seen_reg      <= 1'b0;
    end else begin
      if (abort || close_end || close_drop) begin
        ctx_valid_reg <= 1'b0;
      end
      if (carry_on) begin
        ctx_continued_reg <= 1'b1;
      end
      if (own_part && header_take && (header_frame_taken != ctx_next_frame_reg)) begin
        ctx_cut_reg <= 1'b1;
      end
      if (response_start) begin
        ctx_seen_reg <= 1'b1;
      end
      if (record_start) begin
        ctx_valid_reg     <= 1'b1;
        ctx_continued_reg <= 1'b0;
        ctx_cut_reg       <= 1'b0;
        ctx_seen_reg      <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (record_start) begin
      ctx_kind_reg       <= wrec_kind;
      ctx_rate_reg       <= wrec_rate;
      ctx_words_reg      <= record_words;
      ctx_onu_reg        <= wrec_onu;
      ctx_frame_reg      <= wrec_frame;
      ctx_next_frame_reg <= wrec_frame + ONE_FRAME;
      ctx_limit_reg      <= wrec_limit;
      ctx_long_reg       <= (wrec_limit > FRAME_WORDS_X);
      ctx_rest_reg       <= wrec_limit[`ELD_POS_W-1:0] - FRAME_WORDS;
    end
  end

  // Assemble the response words and their CRC. A 25G word holds two 32-bit data
  // words, so its CRC step takes 64 bits from the initial value: a 25G discovery
  // response carries the serial number in its first word, and the CRC word in
  // bits 63:32 of its second.
  always @(posedge clk) begin
    if (rst) begin
      resp_active_reg <= 1'b0;
    end else if (abort || record_start) begin
      resp_active_reg <= 1'b0;
    end else if (response_start) begin
      resp_active_reg <= 1'b1;
    end else if (response_end) begin
      resp_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (response_start) begin
      resp_first_reg    <= !ctx_seen_reg;
      resp_xr_reg       <= window_pos;
      resp_count_reg    <= 2'd0;
      resp_mismatch_reg <= (ent_rate != ctx_rate_reg);
    end else if (word_in) begin
      resp_count_reg <= resp_count_reg + 2'd1;
      if (ctx_rate_reg) begin
        resp_crc_reg <= crc_word(crc_word(`ELD_CRC16_INIT, ent_data[63:32]), ent_data[31:0]);
      end else begin
        resp_crc_reg <= crc_word(crc_base, ent_data[31:0]);
      end
      if (resp_count_reg == 2'd0) begin
        resp_word0_reg <= ctx_rate_reg ? ent_data[63:32] : ent_data[31:0];
      end
      if (resp_count_reg == (ctx_rate_reg ? 2'd0 : 2'd1)) begin
        resp_word1_reg <= ent_data[31:0];
      end
    end
  end

  // Pick the last data word, the CRC ahead of it and data word 0 at the response's
  // end. A 25G ranging response ends on its first word, which holds all three.
  assign ranging_25g = ctx_rate_reg && (ctx_kind_reg == `ELD_WIN_RANGING);
  assign split_last = ctx_rate_reg && (ctx_kind_reg == `ELD_WIN_DISCOVERY);
  assign end_crc = ranging_25g ? crc_word(`ELD_CRC16_INIT, ent_data[63:32]) : resp_crc_reg;
  assign end_last = split_last ? ent_data[63:32] : ent_data[31:0];
  assign end_word0 = ranging_25g ? ent_data[63:32] : resp_word0_reg;

  // Register each response end, window close and lost record
  always @(posedge clk) begin
    if (rst) begin
      end_valid_reg   <= 1'b0;
      close_valid_reg <= 1'b0;
      lost_valid_reg  <= 1'b0;
    end else begin
      end_valid_reg <= response_end && !abort;
      close_valid_reg <= (ctx_kind_reg == `ELD_WIN_RANGING)
          && ((abort && !(ctx_seen_reg && !(resp_active_reg && resp_first_reg)))
              || ((close_end || close_drop) && !ctx_seen_reg));
      lost_valid_reg <= record_lost;
    end
  end

  always @(posedge clk) begin
    end_complete_reg <= response_full;
    end_mismatch_reg <= resp_mismatch_reg;
    end_first_reg    <= resp_first_reg;
    end_kind_reg     <= ctx_kind_reg;
    end_onu_reg      <= ctx_onu_reg;
    end_frame_reg    <= ctx_frame_reg;
    end_xr_reg       <= resp_xr_reg;
    end_word0_reg    <= end_word0;
    end_word1_reg    <= resp_word1_reg;
    end_last_reg     <= end_last;
    end_crc_reg      <= end_crc;
    close_ierr_reg   <= (abort || close_drop) ? `ELD_IERR_RNG_LOST : `ELD_IERR_RNG_NONE;
    close_onu_reg    <= ctx_onu_reg;
    close_frame_reg  <= ctx_frame_reg[15:0];
    lost_onu_reg     <= wrec_onu;
    lost_frame_reg   <= wrec_frame[15:0];
  end

  // Check the response and decide the outcome. A response at the other rate than
  // the window's fails its CRC whatever its data.
  assign crc_match = (crc_half(end_crc_reg, end_last_reg[31:16]) == end_last_reg[15:0]);
  assign crc_good = !end_mismatch_reg && crc_match;
  assign onu_match = ((end_word0_reg[`ELD_ONU_W-1:0] & ONU_MASK) == (end_onu_reg & ONU_MASK));
  assign ranging_end = end_valid_reg && end_first_reg && (end_kind_reg == `ELD_WIN_RANGING);
  assign ranging_close = close_valid_reg;
  assign ranged = ranging_end && end_complete_reg && crc_good && onu_match;
  assign end_ierr = (end_complete_reg && crc_good) ? `ELD_IERR_RNG_ONU : `ELD_IERR_RNG_CRC;

  always @(posedge clk) begin
    if (rst) begin
      disc_valid_reg     <= 1'b0;
      range_valid_reg    <= 1'b0;
      outcome_valid_reg  <= 1'b0;
      lost_out_valid_reg <= 1'b0;
    end else begin
      disc_valid_reg     <= end_valid_reg && (end_kind_reg == `ELD_WIN_DISCOVERY) && end_complete_reg && crc_good;
      range_valid_reg <= ranged;
      outcome_valid_reg <= (ranging_end && !ranged) || ranging_close;
      lost_out_valid_reg <= lost_valid_reg;
    end
  end

  always @(posedge clk) begin
    disc_sn_reg       <= {end_word0_reg, end_word1_reg};
    disc_xr_reg       <= end_xr_reg;
    disc_frame_reg    <= end_frame_reg;
    range_onu_reg     <= end_onu_reg & ONU_MASK;
    range_xr_reg      <= end_xr_reg;
    lost_out_addr_reg <= {lost_frame_reg, 16'd0, 21'd0, PORT_INDEX, lost_onu_reg & ONU_MASK};
    if (ranging_close) begin
      outcome_ierr_reg <= close_ierr_reg;
      outcome_addr_reg <= {close_frame_reg, 16'd0, 21'd0, PORT_INDEX, close_onu_reg & ONU_MASK};
    end else begin
      outcome_ierr_reg <= end_ierr;
      outcome_addr_reg <= {
        end_frame_reg[15:0], end_xr_reg, 21'd0, PORT_INDEX, end_onu_reg & ONU_MASK
      };
    end
  end

  // Count ranged and failed windows
  always @(posedge clk) begin
    if (rst) begin
      ranged_count_reg <= 32'd0;
      failed_count_reg <= 32'd0;
    end else begin
      if (range_valid_reg) begin
        ranged_count_reg <= ranged_count_reg + 32'd1;
      end
      failed_count_reg <= failed_count_reg + {31'd0, outcome_valid_reg} + {31'd0, lost_out_valid_reg};
    end
  end

  assign m_disc_valid  = disc_valid_reg;
  assign m_disc_sn     = disc_sn_reg;
  assign m_disc_xr     = disc_xr_reg;
  assign m_disc_frame  = disc_frame_reg;
  assign m_range_valid = range_valid_reg;
  assign m_range_onu   = range_onu_reg;
  assign m_range_xr    = range_xr_reg;
  assign outcome_valid = outcome_valid_reg;
  assign outcome_ierr  = outcome_ierr_reg;
  assign outcome_addr  = outcome_addr_reg;
  assign lost_valid    = lost_out_valid_reg;
  assign lost_addr     = lost_out_addr_reg;
  assign ranged_count  = ranged_count_reg;
  assign failed_count  = failed_count_reg;

endmodule
