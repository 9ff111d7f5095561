// Burst buffer of one port

`include "eld_defs.vh"

module eld_up_buffer #(
    parameter DEPTH   = 128,
    parameter COUNT_W = 8
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     s_beat_valid,
    input  wire [  `ELD_BEAT_W-1:0] s_beat_data,
    input  wire [              4:0] s_beat_halves,
    input  wire [              7:0] s_beat_user,
    input  wire                     s_beat_first,
    input  wire                     s_beat_last,
    input  wire                     s_beat_close,
    input  wire [`ELD_GALLOC_W-1:0] s_beat_alloc,
    output wire                     m_beat_valid,
    input  wire                     m_beat_ready,
    output wire [  `ELD_BEAT_W-1:0] m_beat_data,
    output wire [              4:0] m_beat_halves,
    output wire [              7:0] m_beat_user,
    output wire                     m_beat_last,
    output wire                     m_beat_close,
    output wire [`ELD_GALLOC_W-1:0] m_beat_alloc,
    output wire [      COUNT_W-1:0] level,
    output wire                     overflow_valid,
    output wire                     dropped_valid,
    output wire [`ELD_GALLOC_W-1:0] event_alloc
);

  localparam DATA_W = `ELD_BEAT_W;
  localparam ALLOC_W = `ELD_GALLOC_W;
  localparam HALVES_W = 5;
  localparam ENTRY_W = DATA_W + HALVES_W + 8 + 1 + 1 + ALLOC_W;
  localparam [HALVES_W-1:0] ZERO_LANE_HALVES = 2;
  localparam integer DATA_LIMIT_VALUE = DEPTH - 1;
  localparam [COUNT_W-1:0] DATA_LIMIT = DATA_LIMIT_VALUE[COUNT_W-1:0];

  // Entry fields, data at the bottom
  localparam HALVES_LSB = DATA_W;
  localparam USER_LSB = HALVES_LSB + HALVES_W;
  localparam LAST_BIT = USER_LSB + 8;
  localparam CLOSE_BIT = LAST_BIT + 1;
  localparam ALLOC_LSB = CLOSE_BIT + 1;

  reg                dropping_reg;
  reg                dropping_next;
  wire [COUNT_W-1:0] count;
  reg  [COUNT_W-1:0] count_next;
  reg                data_room_reg;
  wire               data_room;
  wire               pop;
  wire               write_beat;
  wire               write_close;
  wire               drop_whole;
  wire               push;
  wire               push_ready;
  wire [ENTRY_W-1:0] push_entry;
  wire [ENTRY_W-1:0] pop_entry;
  reg                overflow_valid_reg;
  reg                dropped_valid_reg;
  reg  [ALLOC_W-1:0] event_alloc_reg;

  // Data beats leave the last slot free, so a closing beat always fits. The room flag is
  // kept from the next count rather than compared on the count, to keep the compare off
  // the push path into the wide FIFO.
  assign pop = m_beat_valid && m_beat_ready;

  always @(*) begin
    case ({
      push && push_ready, pop
    })
      2'b10:   count_next = count + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      2'b01:   count_next = count - {{(COUNT_W - 1) {1'b0}}, 1'b1};
      default: count_next = count;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      data_room_reg <= 1'b1;
    end else begin
      data_room_reg <= (count_next < DATA_LIMIT);
    end
  end

  assign data_room   = data_room_reg;
  assign drop_whole  = s_beat_valid && s_beat_first && !data_room;
  assign write_beat  = s_beat_valid && data_room && (s_beat_first || !dropping_reg);
  assign write_close = s_beat_valid && !data_room && !s_beat_first && !dropping_reg;
  assign push        = write_beat || write_close;

  // Drop the rest of an allocation once one of its beats is lost
  always @(*) begin
    dropping_next = dropping_reg;
    if (s_beat_valid) begin
      if (s_beat_first) begin
        dropping_next = drop_whole && !s_beat_last;
      end else if (write_close) begin
        dropping_next = !s_beat_last;
      end else if (dropping_reg && s_beat_last) begin
        dropping_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dropping_reg <= 1'b0;
    end else begin
      dropping_reg <= dropping_next;
    end
  end

  // Replace a lost beat by one poisoned zero lane that ends the packet
  assign push_entry[0+:DATA_W]            = write_close ? {DATA_W{1'b0}} : s_beat_data;
  assign push_entry[HALVES_LSB+:HALVES_W] = write_close ? ZERO_LANE_HALVES : s_beat_halves;
  assign push_entry[USER_LSB+:8]          = write_close ? 8'hFF : s_beat_user;
  assign push_entry[LAST_BIT]             = write_close || s_beat_last;
  assign push_entry[CLOSE_BIT]            = write_close || s_beat_close;
  assign push_entry[ALLOC_LSB+:ALLOC_W]   = s_beat_alloc;

  eld_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data (push_entry),
      .m_valid(m_beat_valid),
      .m_ready(m_beat_ready),
      .m_data (pop_entry),
      .count  (count)
  );

  assign m_beat_data   = pop_entry[0+:DATA_W];
  assign m_beat_halves = pop_entry[HALVES_LSB+:HALVES_W];
  assign m_beat_user   = pop_entry[USER_LSB+:8];
  assign m_beat_last   = pop_entry[LAST_BIT];
  assign m_beat_close  = pop_entry[CLOSE_BIT];
  assign m_beat_alloc  = pop_entry[ALLOC_LSB+:ALLOC_W];
  assign level         = count;

  // Register the loss events
  always @(posedge clk) begin
    if (rst) begin
      overflow_valid_reg <= 1'b0;
      dropped_valid_reg  <= 1'b0;
    end else begin
      overflow_valid_reg <= write_close;
      dropped_valid_reg  <= drop_whole;
    end
  end

  always @(posedge clk) begin
    if (write_close || drop_whole) begin
      event_alloc_reg <= s_beat_alloc;
    end
  end

  assign overflow_valid = overflow_valid_reg;
  assign dropped_valid  = dropped_valid_reg;
  assign event_alloc    = event_alloc_reg;

endmodule
