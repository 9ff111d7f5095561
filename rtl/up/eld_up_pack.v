// Payload packer of one port

`include "eld_defs.vh"

module eld_up_pack (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_pay_valid,
    input  wire [`ELD_PHY_DATA_W-1:0] s_pay_word,
    input  wire                       s_pay_rate,
    input  wire                       s_pay_poison,
    input  wire [  `ELD_GALLOC_W-1:0] s_pay_alloc,
    input  wire                       s_pay_first,
    input  wire                       s_pay_last,
    input  wire                       s_pay_close,
    output wire                       m_beat_valid,
    output wire [    `ELD_BEAT_W-1:0] m_beat_data,
    output wire [                4:0] m_beat_halves,
    output wire [                7:0] m_beat_user,
    output wire                       m_beat_first,
    output wire                       m_beat_last,
    output wire                       m_beat_close,
    output wire [  `ELD_GALLOC_W-1:0] m_beat_alloc,
    output wire                       poisoned_valid,
    output wire [  `ELD_GALLOC_W-1:0] poisoned_alloc
);

  localparam HALF_W = 16;
  localparam BEAT_W = `ELD_BEAT_W;
  localparam BEAT_HALVES = 16;
  localparam WORD_HALVES = `ELD_PHY_DATA_W / HALF_W;
  localparam WORD_10G_HALVES = `ELD_WORD_10G_W / HALF_W;
  localparam SPILL_HALVES = WORD_HALVES - 1;
  localparam SPAN_HALVES = BEAT_HALVES + SPILL_HALVES;
  localparam LANES = `ELD_BEAT_LANES;
  localparam FILL_W = 4;
  localparam COUNT_W = 5;
  localparam ALLOC_W = `ELD_GALLOC_W;
  localparam [COUNT_W-1:0] HALVES_10G = `ELD_WORD_BYTES_10G / 2;
  localparam [COUNT_W-1:0] HALVES_25G = `ELD_WORD_BYTES_25G / 2;
  localparam [COUNT_W-1:0] FULL_COUNT = BEAT_HALVES;
  localparam [COUNT_W-1:0] ZERO_LANE_COUNT = 2;
  localparam [LANES-1:0] ALL_LANES = {LANES{1'b1}};
  localparam [WORD_HALVES-1:0] PRESENT_10G = {
    {(WORD_HALVES - WORD_10G_HALVES) {1'b0}}, {WORD_10G_HALVES{1'b1}}
  };
  localparam [WORD_HALVES-1:0] PRESENT_25G = {WORD_HALVES{1'b1}};
  localparam [LANES-1:0] LANES_10G = 8'b0000_0001;
  localparam [LANES-1:0] LANES_25G = 8'b0000_0111;

  // Packet state
  reg                           open_reg;
  reg                           open_next;
  reg  [           ALLOC_W-1:0] alloc_reg;
  reg  [            FILL_W-1:0] fill_reg;
  reg  [            FILL_W-1:0] fill_next;
  reg  [       BEAT_HALVES-1:0] position_reg;
  reg                           first_pending_reg;
  reg                           first_pending_next;
  reg                           poison_seen_reg;
  reg                           poison_seen_next;
  reg                           spill_reg;
  reg                           spill_close_reg;
  reg  [            BEAT_W-1:0] held_data_reg;
  reg  [            BEAT_W-1:0] held_data_next;
  reg  [             LANES-1:0] held_user_reg;
  reg  [             LANES-1:0] held_user_next;

  // Word as halfwords, 10G words zero above their 32 bits
  wire [HALF_W*WORD_HALVES-1:0] word;
  wire [       WORD_HALVES-1:0] word_present;
  wire [           COUNT_W-1:0] word_count;
  wire [             LANES-1:0] word_lanes;
  wire [             LANES-1:0] word_poison;

  // Word rotated to the fill position over the beat and the next one
  reg  [HALF_W*SPAN_HALVES-1:0] span_data;
  reg  [       SPAN_HALVES-1:0] span_cover;
  wire [            BEAT_W-1:0] span_low;
  wire [            BEAT_W-1:0] span_high;
  wire [             LANES-1:0] low_lanes;
  wire [             LANES-1:0] high_lanes;

  // Decisions for this cycle
  wire                          start;
  wire                          restart;
  wire                          accept;
  wire                          extend;
  wire                          ends;
  wire [           COUNT_W-1:0] total;
  wire                          full;
  wire                          word_ends;
  wire                          spill;
  wire                          close_alone;
  wire                          close_held;
  wire                          word_beat;
  wire                          emit;
  wire                          packet_ends;
  wire                          packet_poison;

  // Beat register
  reg                           beat_valid_reg;
  reg  [            BEAT_W-1:0] beat_data_reg;
  reg  [            BEAT_W-1:0] beat_data_next;
  reg  [           COUNT_W-1:0] beat_halves_reg;
  reg  [           COUNT_W-1:0] beat_halves_next;
  reg  [             LANES-1:0] beat_user_reg;
  reg  [             LANES-1:0] beat_user_next;
  reg                           beat_first_reg;
  reg                           beat_first_next;
  reg                           beat_last_reg;
  reg                           beat_last_next;
  reg                           beat_close_reg;
  reg                           beat_close_next;
  reg  [           ALLOC_W-1:0] beat_alloc_reg;
  reg                           poisoned_valid_reg;
  reg  [           ALLOC_W-1:0] poisoned_alloc_reg;

  // Take the word at its rate
  assign word = s_pay_rate ? s_pay_word : {{(HALF_W * WORD_HALVES - `ELD_WORD_10G_W) {1'b0}}, s_pay_word[`ELD_WORD_10G_W-1:0]};
  assign word_present = s_pay_rate ? PRESENT_25G : PRESENT_10G;
  assign word_count = s_pay_rate ? HALVES_25G : HALVES_10G;
  assign word_lanes = s_pay_rate ? LANES_25G : LANES_10G;
  assign word_poison = {LANES{s_pay_poison}};

  // Classify the input. A first word while a packet is still open closes the
  // old packet with poison in this cycle and starts the new one, whose own
  // end flags are then ignored because only one beat can leave per cycle.
  assign start = s_pay_valid && s_pay_first;
  assign restart = start && open_reg;
  assign accept = s_pay_valid && (open_reg || s_pay_first);
  assign extend = accept && !start;
  assign ends = !restart && (s_pay_last || s_pay_close);
  assign total = (start ? {COUNT_W{1'b0}} : {1'b0, fill_reg}) + word_count;
  assign full = extend && total[FILL_W];
  assign word_ends = accept && ends;
  assign spill = word_ends && total[FILL_W] && (total[FILL_W-1:0] != {FILL_W{1'b0}});
  assign close_alone = !s_pay_valid && s_pay_close && open_reg;
  assign close_held = restart || close_alone;
  assign word_beat = full || word_ends;
  assign emit = spill_reg || close_held || word_beat;
  assign packet_ends = restart || word_ends || close_alone;

  assign packet_poison = restart ? poison_seen_reg :
                         ((!start && poison_seen_reg) || (accept && s_pay_poison));

  // Rotate the word by the held position. The position is kept one-hot, so
  // every halfword is an and-or of at most five input halfwords.
  integer position;
  integer half;
  always @(*) begin
    span_data  = {(HALF_W * SPAN_HALVES) {1'b0}};
    span_cover = {SPAN_HALVES{1'b0}};
    for (position = 0; position < BEAT_HALVES; position = position + 1) begin
      for (half = 0; half < WORD_HALVES; half = half + 1) begin
        span_data[HALF_W*(position+half)+:HALF_W] = span_data[HALF_W*(position+half)+:HALF_W] |
            ({HALF_W{position_reg[position]}} & word[HALF_W*half+:HALF_W]);
        span_cover[position+half] = span_cover[position+half] |
            (position_reg[position] & word_present[half]);
      end
    end
  end

  assign span_low = span_data[0+:BEAT_W];
  assign span_high = {
    {(BEAT_W - HALF_W * SPILL_HALVES) {1'b0}}, span_data[BEAT_W+:HALF_W*SPILL_HALVES]
  };

  // Mark the lanes that the word reaches in each beat
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign low_lanes[lane] = span_cover[2*lane] || span_cover[2*lane+1];
      if (2 * lane + 1 < SPILL_HALVES) begin : g_spill
        assign high_lanes[lane] = span_cover[BEAT_HALVES+2*lane] || span_cover[BEAT_HALVES+2*lane+1];
      end else begin : g_no_spill
        assign high_lanes[lane] = 1'b0;
      end
    end
  endgenerate

  // Build the beat that leaves: the spilled end of the last packet, the held
  // bytes of a packet closed without a word, or the beat that the word completes
  always @(*) begin
    beat_data_next   = held_data_reg;
    beat_halves_next = {1'b0, fill_reg};
    beat_user_next   = ALL_LANES;
    beat_first_next  = first_pending_reg;
    beat_last_next   = 1'b1;
    beat_close_next  = 1'b1;

    if (spill_reg) begin
      beat_user_next  = spill_close_reg ? ALL_LANES : held_user_reg;
      beat_first_next = 1'b0;
      beat_close_next = spill_close_reg;
    end else if (close_held) begin
      // A close with no pending byte carries one zero lane
      if (fill_reg == {FILL_W{1'b0}}) begin
        beat_halves_next = ZERO_LANE_COUNT;
      end
    end else begin
      if (start) begin
        beat_data_next = {{(BEAT_W - HALF_W * WORD_HALVES) {1'b0}}, word};
        beat_user_next = word_lanes & word_poison;
      end else begin
        beat_data_next = held_data_reg | span_low;
        beat_user_next = held_user_reg | (low_lanes & word_poison);
      end
      beat_halves_next = total[FILL_W] ? FULL_COUNT : total;
      beat_first_next  = start || first_pending_reg;
      beat_last_next   = word_ends && !spill;
      beat_close_next  = word_ends && !spill && s_pay_close;
      if (beat_close_next) begin
        beat_user_next = ALL_LANES;
      end
    end
  end

  // Keep the bytes that have not left, zero above the fill
  always @(*) begin
    held_data_next = held_data_reg;
    held_user_next = held_user_reg;
    if (start) begin
      held_data_next = {{(BEAT_W - HALF_W * WORD_HALVES) {1'b0}}, word};
      held_user_next = word_lanes & word_poison;
    end else if (full) begin
      held_data_next = span_high;
      held_user_next = high_lanes & word_poison;
    end else if (extend) begin
      held_data_next = held_data_reg | span_low;
      held_user_next = held_user_reg | (low_lanes & word_poison);
    end
  end

  // Step the packet state
  always @(*) begin
    open_next          = open_reg;
    fill_next          = fill_reg;
    first_pending_next = first_pending_reg;
    poison_seen_next   = poison_seen_reg;

    if (spill_reg || close_alone) begin
      fill_next = {FILL_W{1'b0}};
    end

    if (start) begin
      open_next          = 1'b1;
      first_pending_next = 1'b1;
      poison_seen_next   = 1'b0;
    end

    if (accept) begin
      fill_next        = total[FILL_W-1:0];
      poison_seen_next = poison_seen_next || s_pay_poison;
      if (word_beat) begin
        first_pending_next = 1'b0;
      end
      if (word_ends) begin
        open_next = 1'b0;
        if (!spill) begin
          fill_next = {FILL_W{1'b0}};
        end
      end
    end

    if (close_alone) begin
      open_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      open_reg          <= 1'b0;
      fill_reg          <= {FILL_W{1'b0}};
      position_reg      <= {{(BEAT_HALVES - 1) {1'b0}}, 1'b1};
      first_pending_reg <= 1'b0;
      poison_seen_reg   <= 1'b0;
      spill_reg         <= 1'b0;
      spill_close_reg   <= 1'b0;
    end else begin
      open_reg          <= open_next;
      fill_reg          <= fill_next;
      position_reg      <= {{(BEAT_HALVES - 1) {1'b0}}, 1'b1} << fill_next;
      first_pending_reg <= first_pending_next;
      poison_seen_reg   <= poison_seen_next;
      spill_reg         <= spill;
      spill_close_reg   <= spill && s_pay_close;
    end
  end

  // Hold the packet's bytes and allocation
  always @(posedge clk) begin
    if (start) begin
      alloc_reg <= s_pay_alloc;
    end
    held_data_reg <= held_data_next;
    held_user_reg <= held_user_next;
  end

  // Register the beat and the poison event
  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg     <= 1'b0;
      poisoned_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg     <= emit;
      poisoned_valid_reg <= packet_ends && packet_poison;
    end
  end

  // Load the beat data on every cycle. The buffer reads it only with a valid
  // beat, and an enable would put the input valid on every data bit's mux.
  always @(posedge clk) begin
    beat_data_reg <= beat_data_next;
  end

  always @(posedge clk) begin
    if (emit) begin
      beat_halves_reg <= beat_halves_next;
      beat_user_reg   <= beat_user_next;
      beat_first_reg  <= beat_first_next;
      beat_last_reg   <= beat_last_next;
      beat_close_reg  <= beat_close_next;
      beat_alloc_reg  <= (start && !restart && !spill_reg) ? s_pay_alloc : alloc_reg;
    end
    if (packet_ends) begin
      poisoned_alloc_reg <= (start && !restart) ? s_pay_alloc : alloc_reg;
    end
  end

  assign m_beat_valid   = beat_valid_reg;
  assign m_beat_data    = beat_data_reg;
  assign m_beat_halves  = beat_halves_reg;
  assign m_beat_user    = beat_user_reg;
  assign m_beat_first   = beat_first_reg;
  assign m_beat_last    = beat_last_reg;
  assign m_beat_close   = beat_close_reg;
  assign m_beat_alloc   = beat_alloc_reg;
  assign poisoned_valid = poisoned_valid_reg;
  assign poisoned_alloc = poisoned_alloc_reg;

endmodule
