// Supervisor parser entry queue

`include "eld_defs.vh"

module eld_sup_entry_queue #(
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       hold,
    input  wire                       s_fall,
    input  wire                       s_live,
    input  wire [     `ELD_POS_W-1:0] s_pos,
    input  wire [`ELD_PHY_DATA_W-1:0] s_data,
    input  wire                       s_word_valid,
    input  wire                       s_delim,
    input  wire                       s_fec_valid,
    input  wire [                3:0] s_fec_corrected,
    input  wire                       s_fec_uncorrectable,
    input  wire                       s_walk,
    input  wire                       s_drain,
    input  wire [                8:0] s_offset,
    input  wire                       s_overlap,
    input  wire [     `ELD_POS_W-1:0] s_hand_delim,
    input  wire [     `ELD_ONU_W-1:0] s_onu,
    input  wire [     `ELD_EQD_W-1:0] s_eqd,
    input  wire                       s_rate,
    input  wire                       s_received,
    input  wire [   `ELD_FRAME_W-1:0] s_frame,
    output wire                       m_fall,
    output wire                       m_live,
    output wire [     `ELD_POS_W-1:0] m_pos,
    output wire [`ELD_PHY_DATA_W-1:0] m_data,
    output wire                       m_word_valid,
    output wire                       m_delim,
    output wire                       m_fec_valid,
    output wire [                3:0] m_fec_corrected,
    output wire                       m_fec_uncorrectable,
    output wire                       m_walk,
    output wire                       m_drain,
    output wire [                8:0] m_offset,
    output wire                       m_overlap,
    output wire [     `ELD_POS_W-1:0] m_hand_delim,
    output wire [     `ELD_ONU_W-1:0] m_onu,
    output wire [     `ELD_EQD_W-1:0] m_eqd,
    output wire                       m_rate,
    output wire                       m_received,
    output wire [   `ELD_FRAME_W-1:0] m_frame,
    output wire                       empty,
    output wire                       overflow
);

  localparam LINE_W = `ELD_POS_W + `ELD_PHY_DATA_W + 3 + 4 + 1;
  localparam HAND_W = 9 + 1 + `ELD_POS_W + `ELD_ONU_W + `ELD_EQD_W + 2 + `ELD_FRAME_W;
  localparam FIELDS_W = LINE_W + HAND_W;
  localparam ENTRY_W = 4 + FIELDS_W;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer WAIT_LIMIT_VALUE = DEPTH - 1;
  localparam [COUNT_W-1:0] WAIT_LIMIT = WAIT_LIMIT_VALUE[COUNT_W-1:0];

  wire [ ENTRY_W-1:0] s_entry;
  wire [ ENTRY_W-1:0] head;
  wire [FIELDS_W-1:0] s_fields;
  wire [FIELDS_W-1:0] head_fields;
  wire                head_fall;
  wire                head_live;
  wire                head_walk;
  wire                head_drain;
  wire                queued;
  // Only the lane checker reads the room
  /* verilator lint_off UNUSEDSIGNAL */
  wire                room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ COUNT_W-1:0] count;
  wire                offer;
  wire                held_full;
  wire                push;
  wire                pop;
  wire                direct;

  assign s_fields = {
    s_pos,
    s_data,
    s_word_valid,
    s_delim,
    s_fec_valid,
    s_fec_corrected,
    s_fec_uncorrectable,
    s_offset,
    s_overlap,
    s_hand_delim,
    s_onu,
    s_eqd,
    s_rate,
    s_received,
    s_frame
  };
  assign s_entry = {s_fall, s_live, s_walk, s_drain, s_fields};

  // Queue the entries behind a waiting walk, and every later one until the
  // parser has caught up. A hand comes only with an entry, so the push is
  // decided from the entry flags and the hand's late compares reach no enable.
  // A fall is queued only behind a queued entry. With the queue empty it goes
  // straight to a waiting walk, which no word of its burst has reached.
  assign offer = (queued || hold) && (s_live || (s_fall && queued));

  // Let at most DEPTH - 1 entries wait under the hold. The FIFO's ready is
  // registered, so a full FIFO refuses an entry even in a cycle that pops, and
  // the last place takes the entry of the cycle in which the hold ends. An
  // entry that would be the fourth to wait is dropped instead, and the parser
  // ends the waiting walk. The entries already queued then go on to the parser,
  // which drains and reads none of them.
  assign held_full = hold && (count == WAIT_LIMIT);
  assign overflow = offer && held_full;
  assign push = offer && !held_full;
  assign pop = queued && !hold;
  assign direct = !queued && !hold;

  eld_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(room),
      .s_data (s_entry),
      .m_valid(queued),
      .m_ready(pop),
      .m_data (head),
      .count  (count)
  );

  assign {head_fall, head_live, head_walk, head_drain, head_fields} = head;

  // Pass the line on, or the queue's head
  assign m_fall = queued ? (pop && head_fall) : s_fall;
  assign m_live = direct ? s_live : (pop && head_live);
  assign m_walk = direct ? s_walk : (pop && head_walk);
  assign m_drain = direct ? s_drain : (pop && head_drain);
  assign {
    m_pos,
    m_data,
    m_word_valid,
    m_delim,
    m_fec_valid,
    m_fec_corrected,
    m_fec_uncorrectable,
    m_offset,
    m_overlap,
    m_hand_delim,
    m_onu,
    m_eqd,
    m_rate,
    m_received,
    m_frame
  } = queued ? head_fields : s_fields;

  assign empty = !queued;

endmodule
