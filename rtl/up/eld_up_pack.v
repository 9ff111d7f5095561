// Payload packer of one port

`include "eld_defs.vh"

module eld_up_pack (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         s_pay_valid,
    input  wire [    `ELD_LANE_W-1:0] s_pay_word,
    input  wire                         s_pay_poison,
    input  wire [    `ELD_GALLOC_W-1:0] s_pay_alloc,
    input  wire                         s_pay_first,
    input  wire                         s_pay_last,
    input  wire                         s_pay_close,
    output wire                         m_beat_valid,
    output wire [    `ELD_BEAT_W-1:0] m_beat_data,
    output wire [                  2:0] m_beat_words,
    output wire [                  7:0] m_beat_user,
    output wire                         m_beat_first,
    output wire                         m_beat_last,
    output wire                         m_beat_close,
    output wire [    `ELD_GALLOC_W-1:0] m_beat_alloc,
    output wire                         poisoned_valid,
    output wire [    `ELD_GALLOC_W-1:0] poisoned_alloc
);

  localparam WORD_W = `ELD_LANE_W;
  localparam LANES = 8;
  localparam SLOT_W = 3;
  localparam FILL_W = 4;
  localparam ALLOC_W = `ELD_GALLOC_W;
  localparam integer LAST_SLOT_VALUE = LANES - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_VALUE[SLOT_W-1:0];
  localparam [FILL_W-1:0] ONE_FILL = 1;

  // Packet state
  reg                     open_reg;
  reg                     open_next;
  reg  [     ALLOC_W-1:0] alloc_reg;
  reg  [      SLOT_W-1:0] count_reg;
  reg  [      SLOT_W-1:0] count_next;
  reg                     first_pending_reg;
  reg                     first_pending_next;
  reg                     poison_seen_reg;
  reg                     poison_seen_next;
  reg  [WORD_W*LANES-1:0] data_reg;
  reg  [       LANES-1:0] poison_reg;

  // Decisions for this cycle
  wire                    start;
  wire                    restart;
  wire                    accept;
  wire [      SLOT_W-1:0] slot;
  wire                    ends;
  wire                    word_ends;
  wire                    close_alone;
  wire                    emit;
  wire [      FILL_W-1:0] fill;
  wire                    packet_ends;
  wire                    packet_poison;
  wire                    beat_close;
  wire                    fresh;

  // Beat register
  reg                     beat_valid_reg;
  reg  [WORD_W*LANES-1:0] beat_data_reg;
  wire [WORD_W*LANES-1:0] beat_data_next;
  reg  [      SLOT_W-1:0] beat_words_reg;
  wire [      SLOT_W-1:0] beat_words_next;
  reg  [       LANES-1:0] beat_user_reg;
  wire [       LANES-1:0] beat_user_next;
  reg                     beat_first_reg;
  reg                     beat_last_reg;
  reg                     beat_close_reg;
  reg  [     ALLOC_W-1:0] beat_alloc_reg;
  reg                     poisoned_valid_reg;
  reg  [     ALLOC_W-1:0] poisoned_alloc_reg;

  // Classify the input. A first word while a packet is still open closes the
  // old packet with poison in this cycle and starts the new one, whose own
  // end flags are then ignored because only one beat can leave per cycle.
  assign start = s_pay_valid && s_pay_first;
  assign restart = start && open_reg;
  assign accept = s_pay_valid && (open_reg || s_pay_first);
  assign slot = start ? {SLOT_W{1'b0}} : count_reg;
  assign ends = !restart && (s_pay_last || s_pay_close);
  assign word_ends = accept && ((slot == LAST_SLOT) || ends);
  assign close_alone = !s_pay_valid && s_pay_close && open_reg;

  // Emit a beat for the old packet, or for the word or close of this cycle
  assign emit = restart || word_ends || close_alone;
  assign fill = (accept && !restart) ? {1'b0, slot} + ONE_FILL : {1'b0, count_reg};
  assign beat_close = restart || (accept && ends && s_pay_close) || close_alone;
  assign packet_ends = restart || (accept && ends) || close_alone;

  assign packet_poison = restart ? poison_seen_reg :
                         ((!start && poison_seen_reg) || (accept && s_pay_poison));

  // Build the lanes, zero above the fill. The lane selects are decoded from
  // the packet state first, so the input valid and first flags only gate them.
  assign fresh = start && !open_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [FILL_W-1:0] LANE_ID = lane;
      wire lane_next;
      wire lane_opens;
      wire lane_stored;
      wire lane_take;
      wire lane_hold;

      // Decode the lane from the packet state
      assign lane_next = open_reg && (count_reg == LANE_ID[SLOT_W-1:0]);
      assign lane_opens = !open_reg && (LANE_ID == {FILL_W{1'b0}});
      assign lane_stored = (LANE_ID < {1'b0, count_reg});

      // Take the input word or the stored one
      assign lane_take = s_pay_valid && (s_pay_first ? lane_opens : lane_next);
      assign lane_hold = lane_stored && !fresh;

      assign beat_data_next[WORD_W*lane+:WORD_W] = lane_take ? s_pay_word :
                                                   lane_hold ? data_reg[WORD_W*lane+:WORD_W] :
                                                   {WORD_W{1'b0}};
      assign beat_user_next[lane] = beat_close || (lane_take && s_pay_poison) || (lane_hold && poison_reg[lane]);
    end
  endgenerate

  // A close with no pending word carries one zero word
  assign beat_words_next = (fill == {FILL_W{1'b0}}) ? {SLOT_W{1'b0}} : fill[SLOT_W-1:0] - 1'b1;

  // Step the packet state
  always @(*) begin
    open_next          = open_reg;
    count_next         = count_reg;
    first_pending_next = first_pending_reg;
    poison_seen_next   = poison_seen_reg;

    if (start) begin
      open_next          = 1'b1;
      count_next         = {SLOT_W{1'b0}};
      first_pending_next = 1'b1;
      poison_seen_next   = 1'b0;
    end

    if (accept) begin
      count_next       = slot + 1'b1;
      poison_seen_next = poison_seen_next || s_pay_poison;
      if (word_ends) begin
        count_next         = {SLOT_W{1'b0}};
        first_pending_next = 1'b0;
      end
      if (ends) begin
        open_next = 1'b0;
      end
    end

    if (close_alone) begin
      open_next  = 1'b0;
      count_next = {SLOT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      open_reg          <= 1'b0;
      count_reg         <= {SLOT_W{1'b0}};
      first_pending_reg <= 1'b0;
      poison_seen_reg   <= 1'b0;
    end else begin
      open_reg          <= open_next;
      count_reg         <= count_next;
      first_pending_reg <= first_pending_next;
      poison_seen_reg   <= poison_seen_next;
    end
  end

  // Store the word in its lane
  integer i;
  always @(posedge clk) begin
    if (start) begin
      alloc_reg <= s_pay_alloc;
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (accept && (slot == i[SLOT_W-1:0])) begin
        data_reg[WORD_W*i+:WORD_W] <= s_pay_word;
        poison_reg[i]              <= s_pay_poison;
      end
    end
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
      beat_words_reg <= beat_words_next;
      beat_user_reg  <= beat_user_next;
      beat_first_reg <= restart ? first_pending_reg : (start || first_pending_reg);
      beat_last_reg  <= packet_ends;
      beat_close_reg <= beat_close;
      beat_alloc_reg <= (start && !restart) ? s_pay_alloc : alloc_reg;
    end
    if (packet_ends) begin
      poisoned_alloc_reg <= (start && !restart) ? s_pay_alloc : alloc_reg;
    end
  end

  assign m_beat_valid   = beat_valid_reg;
  assign m_beat_data    = beat_data_reg;
  assign m_beat_words   = beat_words_reg;
  assign m_beat_user    = beat_user_reg;
  assign m_beat_first   = beat_first_reg;
  assign m_beat_last    = beat_last_reg;
  assign m_beat_close   = beat_close_reg;
  assign m_beat_alloc   = beat_alloc_reg;
  assign poisoned_valid = poisoned_valid_reg;
  assign poisoned_alloc = poisoned_alloc_reg;

endmodule
