// Hint admission interlock proof

`include "eld_defs.vh"

module eld_hint_formal #(
    parameter NUM_PORTS       = 2,
    parameter ALLOCS_PER_PORT = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_axis_hint_tvalid,
    input logic [`ELD_HINT_W-1:0] s_axis_hint_tdata,
    input logic [            1:0] map_lead,
    input logic                   hint_wr_ready,
    // Choices of the surroundings
    input logic                   tick_choice,
    input logic                   init_choice,
    input logic                   start_choice,
    input logic                   slot_choice,
    input logic                   read_choice,
    input logic                   end_choice,
    input logic [            1:0] clear_open_choice,
    input logic [            1:0] clear_close_choice
);

  logic                          s_axis_hint_tready;
  logic                          tick_advance;
  logic [`ELD_HINT_FRAME_W-1:0]  hint_frame;
  logic                          hint_wr_valid;
  logic [      `ELD_PORT_W-1:0]  hint_wr_port;
  logic [     `ELD_ALLOC_W-1:0]  hint_wr_index;
  logic                          hint_wr_slot;
  logic [ `ELD_SLOT_DATA_W-1:0]  hint_wr_data;
  logic [                  1:0]  hint_write_pending;
  logic [                 31:0]  count_admitted;
  logic [                 31:0]  count_late;
  logic [                 31:0]  count_range;

  // Surroundings as registers
  logic                          frame_tick;
  logic [     `ELD_FRAME_W-1:0]  frame_number;
  logic                          init_done;
  logic                          pass_running;
  logic                          pass_hint_active;
  logic                          pass_hint_slot;
  logic                          reading;
  logic [                  1:0]  hint_clear_pending;

  eld_hint_admit #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_admit (
      .clk               (clk),
      .rst               (rst),
      .init_done         (init_done),
      .s_axis_hint_tvalid(s_axis_hint_tvalid),
      .s_axis_hint_tready(s_axis_hint_tready),
      .s_axis_hint_tdata (s_axis_hint_tdata),
      .frame_tick        (frame_tick),
      .frame_number      (frame_number),
      .map_lead          (map_lead),
      .tick_advance      (tick_advance),
      .hint_frame        (hint_frame),
      .pass_hint_active  (pass_hint_active),
      .pass_hint_slot    (pass_hint_slot),
      .hint_clear_pending(hint_clear_pending),
      .hint_wr_valid     (hint_wr_valid),
      .hint_wr_ready     (hint_wr_ready),
      .hint_wr_port      (hint_wr_port),
      .hint_wr_index     (hint_wr_index),
      .hint_wr_slot      (hint_wr_slot),
      .hint_wr_data      (hint_wr_data),
      .hint_write_pending(hint_write_pending),
      .count_admitted    (count_admitted),
      .count_late        (count_late),
      .count_range       (count_range)
  );

  `include "eld_hint_binds.svh"

  // Start in reset
  logic initial_reg = 1'b1;

  always_ff @(posedge clk) begin
    initial_reg <= 1'b0;
  end

  always_comb begin
    if (initial_reg) assume (rst);
  end

  // Frame core: a tick at any cycle, the frame number stepping with it
  always_ff @(posedge clk) begin
    if (rst) begin
      frame_tick   <= 1'b0;
      frame_number <= '1;
    end else begin
      frame_tick <= tick_choice;
      if (tick_choice) frame_number <= frame_number + 1'b1;
    end
  end

  // Tables finish their initialization once and stay done
  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
    end else if (init_choice) begin
      init_done <= 1'b1;
    end
  end

  // DBA: a pass starts the cycle after a tick that finds it idle, uses hints
  // when the tick advanced the hint frame, keeps its slot parity, may start
  // reading once nothing of its parity is owed and ends at any time
  always_ff @(posedge clk) begin
    if (rst) begin
      pass_running     <= 1'b0;
      pass_hint_active <= 1'b0;
      pass_hint_slot   <= 1'b0;
      reading          <= 1'b0;
    end else if (!pass_running) begin
      if (frame_tick && init_done && start_choice) begin
        pass_running     <= 1'b1;
        pass_hint_active <= tick_advance;
        pass_hint_slot   <= slot_choice;
      end
      reading <= 1'b0;
    end else if (end_choice) begin
      pass_running     <= 1'b0;
      pass_hint_active <= 1'b0;
      reading          <= 1'b0;
    end else if (pass_hint_active && read_choice && !hint_write_pending[pass_hint_slot]) begin
      reading <= 1'b1;
    end
  end

  // Hint table: a clear of the pass's parity opens only after the pass has
  // read, and closes at any time, during or after the pass
  for (genvar slot = 0; slot < 2; slot++) begin : g_clear
    always_ff @(posedge clk) begin
      if (rst) begin
        hint_clear_pending[slot] <= 1'b0;
      end else begin
        hint_clear_pending[slot] <= (hint_clear_pending[slot] && !clear_close_choice[slot]) ||
            (reading && (pass_hint_slot == slot) && clear_open_choice[slot]);
      end
    end
  end

  // No hint write reaches the parity that a running pass reads, nor one whose
  // clears are still open
  logic write;

  assign write = hint_wr_valid && hint_wr_ready;

  always_comb begin
    if (!rst) begin
      assert (!(write && pass_hint_active && reading && (hint_wr_slot == pass_hint_slot)));
      assert (!(write && hint_clear_pending[hint_wr_slot]));
    end
  end

  // Lemmas that make the proof inductive: the queue's count, pointers and
  // held entries agree, its entries are whole valid slots, and the counts per
  // parity and the checker's own counts match the entries held
  localparam int ENTRY_SLOT = `ELD_SLOT_DATA_W;

  logic [2:0] held_even;
  logic [2:0] held_odd;

  always_comb begin
    held_even = '0;
    held_odd  = '0;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < u_admit.u_queue.count_reg) begin
        if (u_admit.u_queue.mem[2'(u_admit.u_queue.rd_ptr_reg + 2'(i))][ENTRY_SLOT]) held_odd = held_odd + 3'd1;
        else held_even = held_even + 3'd1;
      end
    end
    if (u_admit.u_write.out_valid_reg) begin
      if (u_admit.u_write.out_data_reg[ENTRY_SLOT]) held_odd = held_odd + 3'd1;
      else held_even = held_even + 3'd1;
    end
    if (u_admit.u_write.skid_valid_reg) begin
      if (u_admit.u_write.skid_data_reg[ENTRY_SLOT]) held_odd = held_odd + 3'd1;
      else held_even = held_even + 3'd1;
    end
  end

  always_comb begin
    if (!rst) begin
      assert (u_admit.u_queue.count_reg <= 3'd4);
      assert (u_admit.u_queue.m_valid_reg == (u_admit.u_queue.count_reg != 3'd0));
      assert (u_admit.u_queue.s_ready_reg == (u_admit.u_queue.count_reg != 3'd4));
      assert (u_admit.u_queue.wr_ptr_reg == 2'(u_admit.u_queue.rd_ptr_reg + u_admit.u_queue.count_reg[1:0]));
      for (int i = 0; i < 4; i++) begin
        if (3'(i) < u_admit.u_queue.count_reg) begin
          assert (u_admit.u_queue.mem[2'(u_admit.u_queue.rd_ptr_reg + 2'(i))][`ELD_HSLOT_VALID]);
          assert (u_admit.u_queue.mem[2'(u_admit.u_queue.rd_ptr_reg + 2'(i))]
                  [`ELD_HSLOT_VALID-1:`ELD_HSLOT_STAMP_LSB+`ELD_STAMP_W] == '0);
        end
      end
      assert (!u_admit.u_write.skid_valid_reg || u_admit.u_write.out_valid_reg);
      if (u_admit.u_write.out_valid_reg) begin
        assert (u_admit.u_write.out_data_reg[`ELD_HSLOT_VALID]);
        assert (u_admit.u_write.out_data_reg[`ELD_HSLOT_VALID-1:`ELD_HSLOT_STAMP_LSB+`ELD_STAMP_W] == '0);
      end
      if (u_admit.u_write.skid_valid_reg) begin
        assert (u_admit.u_write.skid_data_reg[`ELD_HSLOT_VALID]);
        assert (u_admit.u_write.skid_data_reg[`ELD_HSLOT_VALID-1:`ELD_HSLOT_STAMP_LSB+`ELD_STAMP_W] == '0);
      end
      assert (u_admit.owed_count_reg <= 3'd4);
      assert (u_admit.owed_count_reg == held_even + held_odd);
      assert (u_admit.even_count_reg == held_even);
      assert (u_admit.odd_count_reg == held_odd);
      assert (u_admit.u_hint_checker.owed_even_reg == 4'(held_even));
      assert (u_admit.u_hint_checker.owed_odd_reg == 4'(held_odd));
      assert (!pass_hint_active || pass_running);
      assert (!reading || (pass_hint_active && !hint_write_pending[pass_hint_slot]));
    end
  end

  // Show a write of the pass's parity just before the pass reads it, a head
  // held behind open clears, a full queue and a hint for the pass's own
  // frame parity admitted in the tick's cycle
  logic admitted_at_tick_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      admitted_at_tick_reg <= 1'b0;
    end else if (frame_tick && tick_advance && u_admit.decide_admit) begin
      admitted_at_tick_reg <= 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      cover (write && pass_hint_active && !reading && (hint_wr_slot == pass_hint_slot) && admitted_at_tick_reg);
      cover (u_admit.write_valid && !hint_wr_valid);
      cover (u_admit.held_valid_reg && (u_admit.owed_count_reg == 3'd4));
      cover (reading && admitted_at_tick_reg && (hint_write_pending == 2'b00) && (count_admitted == 32'd2));
    end
  end

endmodule
