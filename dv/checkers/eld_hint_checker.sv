// Hint admission checker

`include "eld_defs.vh"

module eld_hint_checker (
    input logic                         clk,
    input logic                         rst,
    input logic                         init_done,
    input logic                         s_axis_hint_tvalid,
    input logic                         s_axis_hint_tready,
    input logic [      `ELD_HINT_W-1:0] s_axis_hint_tdata,
    input logic                         frame_tick,
    input logic [     `ELD_FRAME_W-1:0] frame_number,
    input logic                         tick_advance,
    input logic                         pass_hint_active,
    input logic                         pass_hint_slot,
    input logic [                  1:0] hint_clear_pending,
    input logic [`ELD_HINT_FRAME_W-1:0] hint_frame,
    input logic                         hint_wr_valid,
    input logic                         hint_wr_ready,
    input logic [      `ELD_PORT_W-1:0] hint_wr_port,
    input logic [     `ELD_ALLOC_W-1:0] hint_wr_index,
    input logic                         hint_wr_slot,
    input logic [ `ELD_SLOT_DATA_W-1:0] hint_wr_data,
    input logic [                  1:0] hint_write_pending,
    input logic [                 31:0] count_admitted,
    input logic [                 31:0] count_late,
    input logic [                 31:0] count_range,
    input logic                         held_valid_reg,
    input logic [`ELD_HINT_FRAME_W-1:0] held_frame_reg,
    input logic                         decide_admit,
    input logic                         decide_late,
    input logic                         decide_range
);

  localparam int FRAME_W = `ELD_HINT_FRAME_W;
  localparam int OWED_W = 4;
  localparam int WRITE_W = `ELD_PORT_W + `ELD_ALLOC_W + 1 + `ELD_SLOT_DATA_W;
  localparam logic [FRAME_W-1:0] HALF_RANGE = 16'd32767;

  logic               take;
  logic               decided;
  logic               write;
  logic [WRITE_W-1:0] write_fields;

  assign take = s_axis_hint_tvalid && s_axis_hint_tready;
  assign decided = decide_admit || decide_late || decide_range;
  assign write = hint_wr_valid && hint_wr_ready;
  assign write_fields = {hint_wr_port, hint_wr_index, hint_wr_slot, hint_wr_data};

  // Keep last cycle's values beside the current ones. Every property below is
  // one expression over them, so the same lines serve simulation and proofs.
  logic                  live_reg;
  logic                  tvalid_wait_reg;
  logic [`ELD_HINT_W-1:0] tdata_reg;
  logic                  write_wait_reg;
  logic [   WRITE_W-1:0] write_fields_reg;
  logic                  tick_reg;
  logic                  advance_reg;
  logic [ `ELD_FRAME_W-1:0] frame_number_reg;
  logic [     FRAME_W-1:0] hint_frame_reg;
  logic [           31:0] admitted_reg;
  logic [           31:0] late_reg;
  logic [           31:0] range_reg;
  logic                  admit_reg;
  logic                  late_step_reg;
  logic                  range_step_reg;

  always_ff @(posedge clk) begin
    live_reg         <= !rst;
    tvalid_wait_reg  <= !rst && s_axis_hint_tvalid && !s_axis_hint_tready;
    tdata_reg        <= s_axis_hint_tdata;
    write_wait_reg   <= !rst && hint_wr_valid && !hint_wr_ready;
    write_fields_reg <= write_fields;
    tick_reg         <= frame_tick;
    advance_reg      <= tick_advance;
    frame_number_reg <= frame_number;
    hint_frame_reg   <= hint_frame;
    admitted_reg     <= count_admitted;
    late_reg         <= count_late;
    range_reg        <= count_range;
    admit_reg        <= decide_admit;
    late_step_reg    <= decide_late;
    range_step_reg   <= decide_range;
  end

  // Follow each taken hint until its decision
  logic open_reg;

  always_ff @(posedge clk) begin
    open_reg <= !rst && (take || (open_reg && !decided));
  end

  // Count admitted hints of each parity not yet written
  logic [OWED_W-1:0] owed_even_reg;
  logic [OWED_W-1:0] owed_odd_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      owed_even_reg <= '0;
      owed_odd_reg  <= '0;
    end else begin
      owed_even_reg <= owed_even_reg + OWED_W'(decide_admit && !held_frame_reg[0])
          - OWED_W'(write && !hint_wr_slot);
      owed_odd_reg <= owed_odd_reg + OWED_W'(decide_admit && held_frame_reg[0])
          - OWED_W'(write && hint_wr_slot);
    end
  end

  // A pass that uses hints may read its parity once it has seen none of that
  // parity owed, and from then on until it ends
  logic may_read_reg;
  logic pending_read_slot;

  assign pending_read_slot = pass_hint_slot ? hint_write_pending[1] : hint_write_pending[0];

  always_ff @(posedge clk) begin
    may_read_reg <= !rst && pass_hint_active && (may_read_reg || !pending_read_slot);
  end

  // The hint source holds a refused beat
`ifdef FORMAL
  p_source_hold :
  assume property (@(posedge clk) rst || !tvalid_wait_reg || (s_axis_hint_tvalid && (s_axis_hint_tdata == tdata_reg)));
`else
  p_source_hold :
  assert property (@(posedge clk) rst || !tvalid_wait_reg || (s_axis_hint_tvalid && (s_axis_hint_tdata == tdata_reg)));
`endif

  // No beat is taken in reset or before the tables are initialized
  a_ready_in_reset :
  assert property (@(posedge clk) !(rst && s_axis_hint_tready));
  a_ready_after_init :
  assert property (@(posedge clk) init_done || !s_axis_hint_tready);

  // One decision at most per cycle, each for a hint taken earlier and not yet decided
  a_one_decision :
  assert property (@(posedge clk)
      !(decide_admit && decide_late) && !(decide_admit && decide_range) && !(decide_late && decide_range));
  a_decision_has_hint :
  assert property (@(posedge clk) rst || !decided || open_reg);
  a_held_is_open :
  assert property (@(posedge clk) rst || (held_valid_reg == open_reg));
  a_take_when_free :
  assert property (@(posedge clk) rst || !take || !open_reg || decided);

  // Each counter adds one for each decision of its kind
  a_count_step :
  assert property (@(posedge clk) rst || !live_reg ||
      ((count_admitted == admitted_reg + 32'(admit_reg)) && (count_late == late_reg + 32'(late_step_reg))
      && (count_range == range_reg + 32'(range_step_reg))));

  // The hint frame starts at 1, moves only in the cycle after a tick and never back
  a_hint_frame_reset :
  assert property (@(posedge clk) rst || live_reg || (hint_frame == `ELD_HINT_RESET_FRAME));
  a_hint_frame_at_tick :
  assert property (@(posedge clk) rst || !live_reg || tick_reg || (hint_frame == hint_frame_reg));
  a_advance_at_tick :
  assert property (@(posedge clk) !tick_advance || frame_tick);
  a_advance_moves :
  assert property (@(posedge clk) rst || !live_reg || ((hint_frame != hint_frame_reg) == advance_reg));
  a_hint_frame_forward :
  assert property (@(posedge clk) rst || !live_reg || (FRAME_W'(hint_frame - hint_frame_reg) <= HALF_RANGE));

  // The frame number steps by one at each tick, which the hint frame relies on
  a_tick_frame_step :
  assert property (@(posedge clk) rst || !live_reg || !frame_tick || (frame_number == frame_number_reg + 1));

  // No hint of the parity that the running pass reads is admitted
  a_admit_other_parity :
  assert property (@(posedge clk) !(decide_admit && pass_hint_active && (pass_hint_slot == held_frame_reg[0])));

  // The owed flags count exactly the admitted hints not yet written
  a_pending_exact :
  assert property (@(posedge clk) rst ||
      (hint_write_pending == {owed_odd_reg != '0, owed_even_reg != '0}));

  // Once the pass may read its parity, nothing of that parity is owed and no
  // write reaches it, and no write reaches a parity whose clears are open
  a_read_parity_settled :
  assert property (@(posedge clk) rst || !(pass_hint_active && may_read_reg && pending_read_slot));
  a_write_not_read_parity :
  assert property (@(posedge clk) rst ||
      !(write && pass_hint_active && may_read_reg && (hint_wr_slot == pass_hint_slot)));
  a_write_not_cleared_parity :
  assert property (@(posedge clk) rst ||
      !(hint_wr_valid && (hint_wr_slot ? hint_clear_pending[1] : hint_clear_pending[0])));

  // Table writes hold until taken and carry a whole valid slot
  a_write_hold :
  assert property (@(posedge clk) rst || !write_wait_reg || (hint_wr_valid && (write_fields == write_fields_reg)));
  a_write_slot :
  assert property (@(posedge clk) rst || !hint_wr_valid ||
      (hint_wr_data[`ELD_HSLOT_VALID] && (hint_wr_data[`ELD_HSLOT_VALID-1:`ELD_HSLOT_STAMP_LSB+`ELD_STAMP_W] == '0)));

`ifndef FORMAL

  // Count the outcomes for the test log
  int unsigned admitted_count = 0;
  int unsigned late_count = 0;
  int unsigned range_count = 0;
  int unsigned waited_count = 0;

  always_ff @(posedge clk) begin
    if (!rst) begin
      admitted_count <= admitted_count + 32'(decide_admit);
      late_count <= late_count + 32'(decide_late);
      range_count <= range_count + 32'(decide_range);
      waited_count <= waited_count + 32'(held_valid_reg && !decided);
    end
  end

  final begin
    if (admitted_count + late_count + range_count > 0) begin
      $display("%m: %0d hints admitted, %0d late, %0d out of range, %0d cycles waited",
               admitted_count, late_count, range_count, waited_count);
    end
  end

`endif

endmodule
