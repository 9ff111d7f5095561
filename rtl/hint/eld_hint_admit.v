// Fronthaul hint admission

`include "eld_defs.vh"

module eld_hint_admit #(
    parameter NUM_PORTS       = 8,
    parameter ALLOCS_PER_PORT = 1024
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         init_done,
    // Hint stream
    input  wire                         s_axis_hint_tvalid,
    output wire                         s_axis_hint_tready,
    // Bits above the allocation field are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `ELD_HINT_W-1:0] s_axis_hint_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // Frame timing
    input  wire                         frame_tick,
    // Only the low half of the frame number is compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `ELD_FRAME_W-1:0] frame_number,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  1:0] map_lead,
    output wire                         tick_advance,
    output wire [`ELD_HINT_FRAME_W-1:0] hint_frame,
    // Pass interlock
    input  wire                         pass_hint_active,
    input  wire                         pass_hint_slot,
    input  wire [                  1:0] hint_clear_pending,
    // Hint table writes
    output wire                         hint_wr_valid,
    input  wire                         hint_wr_ready,
    output wire [      `ELD_PORT_W-1:0] hint_wr_port,
    output wire [     `ELD_ALLOC_W-1:0] hint_wr_index,
    output wire                         hint_wr_slot,
    output wire [ `ELD_SLOT_DATA_W-1:0] hint_wr_data,
    output wire [                  1:0] hint_write_pending,
    // Counters
    output wire [                 31:0] count_admitted,
    output wire [                 31:0] count_late,
    output wire [                 31:0] count_range
);

  localparam FRAME_W = `ELD_HINT_FRAME_W;
  localparam WORDS_W = `ELD_HINT_WORDS_MSB - `ELD_HINT_WORDS_LSB + 1;
  localparam PORT_W = `ELD_PORT_W;
  localparam ALLOC_W = `ELD_ALLOC_W;
  localparam [FRAME_W-1:0] LEAD0_AHEAD = 3;
  localparam [FRAME_W-1:0] LEAD1_AHEAD = 4;
  localparam [FRAME_W-1:0] LEAD2_AHEAD = 5;
  localparam integer PORT_LIMIT_VALUE = NUM_PORTS;
  localparam integer ALLOC_LIMIT_VALUE = ALLOCS_PER_PORT;
  localparam [PORT_W:0] PORT_LIMIT = PORT_LIMIT_VALUE[PORT_W:0];
  localparam [ALLOC_W:0] ALLOC_LIMIT = ALLOC_LIMIT_VALUE[ALLOC_W:0];

  // Write queue entry: port, index, slot and slot data
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = 3;
  localparam ENTRY_W = PORT_W + ALLOC_W + 1 + `ELD_SLOT_DATA_W;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam [QUEUE_COUNT_W-1:0] COUNT_ONE = 1;

  // Hint frame
  reg  [      FRAME_W-1:0] hint_frame_reg;
  reg  [      FRAME_W-1:0] lead0_frame_reg;
  reg  [      FRAME_W-1:0] lead1_frame_reg;
  reg  [      FRAME_W-1:0] lead2_frame_reg;
  wire [      FRAME_W-1:0] lead0_distance;
  wire [      FRAME_W-1:0] lead1_distance;
  wire [      FRAME_W-1:0] lead2_distance;
  wire                     lead0_after;
  wire                     lead1_after;
  wire                     lead2_after;
  reg  [      FRAME_W-1:0] tick_frame;
  reg                      tick_after;
  wire                     advance;

  // Beat fields
  wire [      WORDS_W-1:0] beat_words;
  wire [      FRAME_W-1:0] beat_frame;
  wire [       PORT_W-1:0] beat_port;
  wire [      ALLOC_W-1:0] beat_index;
  wire                     beat_bad;

  // Held hint
  reg                      held_valid_reg;
  reg  [      WORDS_W-1:0] held_words_reg;
  reg  [      FRAME_W-1:0] held_frame_reg;
  reg  [       PORT_W-1:0] held_port_reg;
  reg  [      ALLOC_W-1:0] held_index_reg;
  reg                      held_bad_reg;
  wire [      FRAME_W-1:0] distance;
  wire                     late;
  wire                     ahead;
  wire                     near;

  // Decision
  wire                     room;
  wire                     decide;
  wire                     pass_blocks;
  wire                     decide_late;
  wire                     decide_range;
  wire                     decide_admit;
  wire                     leave;
  wire                     tready;
  wire                     take;

  // Write queue
  // The queue has room whenever a hint is decided
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     queue_valid;
  wire                     queue_pop;
  wire [      ENTRY_W-1:0] queue_head;
  // The hints owed to the table are counted below instead
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [QUEUE_COUNT_W-1:0] owed_count_reg;

  // Write register
  wire                     slice_ready;
  wire                     write_valid;
  wire                     write_ready;
  wire [      ENTRY_W-1:0] write_entry;
  wire                     write_slot;
  wire                     write_blocked;
  wire                     write_fire;
  reg  [QUEUE_COUNT_W-1:0] even_count_reg;
  reg  [QUEUE_COUNT_W-1:0] odd_count_reg;
  wire                     push_even;
  wire                     push_odd;
  wire                     pop_even;
  wire                     pop_odd;

  // Counters
  reg  [             31:0] admitted_reg;
  reg  [             31:0] late_count_reg;
  reg  [             31:0] range_count_reg;

  // Prepare the frame that a tick would give at each lead. The frame number
  // steps by one at every tick, so the value from the cycle before is exact.
  always @(posedge clk) begin
    lead0_frame_reg <= frame_number[FRAME_W-1:0] + LEAD0_AHEAD;
    lead1_frame_reg <= frame_number[FRAME_W-1:0] + LEAD1_AHEAD;
    lead2_frame_reg <= frame_number[FRAME_W-1:0] + LEAD2_AHEAD;
  end

  // Compare each candidate with the hint frame
  assign lead0_distance = lead0_frame_reg - hint_frame_reg;
  assign lead1_distance = lead1_frame_reg - hint_frame_reg;
  assign lead2_distance = lead2_frame_reg - hint_frame_reg;
  assign lead0_after = !lead0_distance[FRAME_W-1] && (lead0_distance != {FRAME_W{1'b0}});
  assign lead1_after = !lead1_distance[FRAME_W-1] && (lead1_distance != {FRAME_W{1'b0}});
  assign lead2_after = !lead2_distance[FRAME_W-1] && (lead2_distance != {FRAME_W{1'b0}});

  // Select by the lead at the tick, 3 acting as 2
  always @(*) begin
    case (map_lead)
      2'd0: begin
        tick_frame = lead0_frame_reg;
        tick_after = lead0_after;
      end
      2'd1: begin
        tick_frame = lead1_frame_reg;
        tick_after = lead1_after;
      end
      default: begin
        tick_frame = lead2_frame_reg;
        tick_after = lead2_after;
      end
    endcase
  end

  assign advance = frame_tick && tick_after;

  // Move the hint frame forward only
  always @(posedge clk) begin
    if (rst) begin
      hint_frame_reg <= `ELD_HINT_RESET_FRAME;
    end else if (advance) begin
      hint_frame_reg <= tick_frame;
    end
  end

  // Split the beat
  assign beat_words = s_axis_hint_tdata[`ELD_HINT_WORDS_MSB:`ELD_HINT_WORDS_LSB];
  assign beat_frame = s_axis_hint_tdata[`ELD_HINT_FRAME_MSB:`ELD_HINT_FRAME_LSB];
  assign {beat_port, beat_index} = s_axis_hint_tdata[`ELD_HINT_ALLOC_MSB:`ELD_HINT_ALLOC_LSB];
  assign beat_bad = ({1'b0, beat_port} >= PORT_LIMIT) || ({1'b0, beat_index} >= ALLOC_LIMIT);

  // Place the held hint against the hint frame
  assign distance = held_frame_reg - hint_frame_reg;
  assign late = distance[FRAME_W-1];
  assign ahead = (distance[FRAME_W-2:4] != {(FRAME_W - 5) {1'b0}});
  assign near = (distance[FRAME_W-1:1] == {(FRAME_W - 1) {1'b0}});

  // Decide it in the first matching row, once the queue has room
  assign room = (owed_count_reg != QUEUE_FULL);
  assign decide = held_valid_reg && room;
  assign pass_blocks = pass_hint_active && (pass_hint_slot == held_frame_reg[0]);
  assign decide_late = decide && late;
  assign decide_range = decide && !late && (ahead || held_bad_reg);
  assign decide_admit = decide && !late && !ahead && !held_bad_reg && near && !pass_blocks;
  assign leave = decide_late || decide_range || decide_admit;

  // Take a beat whenever no hint stays behind
  assign tready = !rst && init_done && (!held_valid_reg || leave);
  assign take = s_axis_hint_tvalid && tready;

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg <= 1'b0;
    end else begin
      held_valid_reg <= take || (held_valid_reg && !leave);
    end
  end

  always @(posedge clk) begin
    if (take) begin
      held_words_reg <= beat_words;
      held_frame_reg <= beat_frame;
      held_port_reg  <= beat_port;
      held_index_reg <= beat_index;
      held_bad_reg   <= beat_bad;
    end
  end

  // Queue admitted hints for the table as whole slots
  eld_fifo_flops #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(decide_admit),
      .s_ready(queue_ready),
      .s_data({
        held_port_reg,
        held_index_reg,
        held_frame_reg[0],
        1'b1,
        {(`ELD_HSLOT_VALID - `ELD_HSLOT_STAMP_LSB - `ELD_STAMP_W) {1'b0}},
        held_frame_reg[`ELD_STAMP_W-1:0],
        held_words_reg
      }),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data(queue_head),
      .count(queue_count)
  );

  // Register the write ahead of the table, whose arbiter and check-bit encoder
  // leave no room for the queue's read select in the same cycle
  assign queue_pop = queue_valid && slice_ready;

  eld_reg_slice #(
      .WIDTH(ENTRY_W)
  ) u_write (
      .clk    (clk),
      .rst    (rst),
      .s_valid(queue_valid),
      .s_ready(slice_ready),
      .s_data (queue_head),
      .m_valid(write_valid),
      .m_ready(write_ready),
      .m_data (write_entry)
  );

  // Hold the write while the table still owes clears of its parity, so that a
  // clear never empties a slot after its hint was written
  assign {hint_wr_port, hint_wr_index, write_slot, hint_wr_data} = write_entry;
  assign write_blocked = write_slot ? hint_clear_pending[1] : hint_clear_pending[0];
  assign hint_wr_valid = write_valid && !write_blocked;
  assign hint_wr_slot = write_slot;
  assign write_ready = hint_wr_ready && !write_blocked;
  assign write_fire = hint_wr_valid && hint_wr_ready;

  // Count the hints of each parity on their way to the table, for the pass interlock
  assign push_even = decide_admit && !held_frame_reg[0];
  assign push_odd = decide_admit && held_frame_reg[0];
  assign pop_even = write_fire && !write_slot;
  assign pop_odd = write_fire && write_slot;

  always @(posedge clk) begin
    if (rst) begin
      even_count_reg <= {QUEUE_COUNT_W{1'b0}};
      odd_count_reg  <= {QUEUE_COUNT_W{1'b0}};
      owed_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (decide_admit && !write_fire) begin
        owed_count_reg <= owed_count_reg + COUNT_ONE;
      end else if (write_fire && !decide_admit) begin
        owed_count_reg <= owed_count_reg - COUNT_ONE;
      end
      if (push_even && !pop_even) begin
        even_count_reg <= even_count_reg + COUNT_ONE;
      end else if (pop_even && !push_even) begin
        even_count_reg <= even_count_reg - COUNT_ONE;
      end
      if (push_odd && !pop_odd) begin
        odd_count_reg <= odd_count_reg + COUNT_ONE;
      end else if (pop_odd && !push_odd) begin
        odd_count_reg <= odd_count_reg - COUNT_ONE;
      end
    end
  end

  // Count each decision in its own cycle
  always @(posedge clk) begin
    if (rst) begin
      admitted_reg    <= 32'd0;
      late_count_reg  <= 32'd0;
      range_count_reg <= 32'd0;
    end else begin
      if (decide_admit) begin
        admitted_reg <= admitted_reg + 32'd1;
      end
      if (decide_late) begin
        late_count_reg <= late_count_reg + 32'd1;
      end
      if (decide_range) begin
        range_count_reg <= range_count_reg + 32'd1;
      end
    end
  end

  assign s_axis_hint_tready = tready;
  assign tick_advance = advance;
  assign hint_frame = hint_frame_reg;
  assign hint_write_pending = {
    odd_count_reg != {QUEUE_COUNT_W{1'b0}}, even_count_reg != {QUEUE_COUNT_W{1'b0}}
  };
  assign count_admitted = admitted_reg;
  assign count_late = late_count_reg;
  assign count_range = range_count_reg;

endmodule
