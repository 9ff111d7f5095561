// Checkers for the upstream path

`include "eld_defs.vh"

// Payload stream and its per-port packets
module eld_up_stream_checker #(
    parameter NUM_PORTS = 8
) (
    input logic         clk,
    input logic         rst,
    input logic         m_axis_up_tvalid,
    input logic         m_axis_up_tready,
    input logic [255:0] m_axis_up_tdata,
    input logic [ 31:0] m_axis_up_tkeep,
    input logic         m_axis_up_tlast,
    input logic [  2:0] m_axis_up_tdest,
    input logic [ 12:0] m_axis_up_tid,
    input logic [  7:0] m_axis_up_tuser
);

  logic                 transfer;
  logic [NUM_PORTS-1:0] open_reg;
  logic [         12:0] open_tid_reg[NUM_PORTS];
  logic [          7:0] kept_lanes;

  assign transfer = m_axis_up_tvalid && m_axis_up_tready;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      kept_lanes[lane] = m_axis_up_tkeep[4*lane];
    end
  end

  // Valid and payload hold until ready
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) m_axis_up_tvalid && !m_axis_up_tready |=> m_axis_up_tvalid);
  a_payload_stable :
  assert property (@(posedge clk) disable iff (rst) m_axis_up_tvalid && !m_axis_up_tready |=> $stable(
      {
        m_axis_up_tdata,
        m_axis_up_tkeep,
        m_axis_up_tlast,
        m_axis_up_tdest,
        m_axis_up_tid,
        m_axis_up_tuser
      }
  ));
  a_no_valid_in_reset :
  assert property (@(posedge clk) $past(rst) |-> !m_axis_up_tvalid);

  // Whole halfwords from byte 0, full beats before the last
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst) m_axis_up_tvalid |-> m_axis_up_tkeep[1:0] == 2'b11 && ((m_axis_up_tkeep + 32'd1) & m_axis_up_tkeep) == 32'd0);
  a_keep_halves :
  assert property (@(posedge clk) disable iff (rst) m_axis_up_tvalid |-> (m_axis_up_tkeep & 32'h5555_5555) == ((m_axis_up_tkeep >> 1) & 32'h5555_5555));

  // Poison only in lanes that hold bytes, unless the beat closes the packet
  a_user_in_kept_lanes :
  assert property (@(posedge clk) disable iff (rst) m_axis_up_tvalid && m_axis_up_tuser != 8'hFF |-> (m_axis_up_tuser & ~kept_lanes) == 8'h00);
  a_full_before_last :
  assert property (@(posedge clk) disable iff (rst) m_axis_up_tvalid && !m_axis_up_tlast |-> m_axis_up_tkeep == 32'hFFFF_FFFF);
  a_dest_range :
  assert property (@(posedge clk) disable iff (rst) m_axis_up_tvalid |-> int'(m_axis_up_tdest) < NUM_PORTS);
  a_tid_port :
  assert property (@(posedge clk) disable iff (rst) m_axis_up_tvalid |-> m_axis_up_tid[12:10] == m_axis_up_tdest);

  // Track the open packet of every port
  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg <= '0;
    end else if (transfer && int'(m_axis_up_tdest) < NUM_PORTS) begin
      open_reg[m_axis_up_tdest]     <= !m_axis_up_tlast;
      open_tid_reg[m_axis_up_tdest] <= m_axis_up_tid;
    end
  end

  // Keep one tid per port until its tlast
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port++) begin : g_port
      a_tid_until_last :
      assert property (@(posedge clk) disable iff (rst) transfer && m_axis_up_tdest == port && open_reg[port] |-> m_axis_up_tid == open_tid_reg[port]);
    end
  endgenerate

  c_backpressure :
  cover property (@(posedge clk) disable iff (rst) m_axis_up_tvalid && !m_axis_up_tready);
  c_partial_last :
  cover property (@(posedge clk) disable iff (rst) transfer && m_axis_up_tlast && m_axis_up_tkeep != 32'hFFFF_FFFF);
  c_half_lane_last :
  cover property (@(posedge clk) disable iff (rst) transfer && m_axis_up_tlast && m_axis_up_tkeep[3:2] == 2'b00);

endmodule

// Payload channel from a lane, and the beats of the packer
module eld_up_pack_checker (
    input logic       clk,
    input logic       rst,
    input logic       s_pay_valid,
    input logic       s_pay_rate,
    input logic       s_pay_first,
    input logic       s_pay_last,
    input logic       s_pay_close,
    input logic       open_reg,
    input logic       spill_reg,
    input logic [3:0] fill_reg,
    input logic       m_beat_valid,
    input logic [4:0] m_beat_halves,
    input logic [7:0] m_beat_user,
    input logic       m_beat_last,
    input logic       m_beat_close
);

  // A lane starts a packet only after the last one ended
  a_word_in_packet :
  assert property (@(posedge clk) disable iff (rst) s_pay_valid && !s_pay_first |-> open_reg);
  a_first_after_end :
  assert property (@(posedge clk) disable iff (rst) s_pay_valid && s_pay_first |-> !open_reg);

  // The spilled end of a packet leaves alone, so no word may end a packet in
  // that cycle. Report words keep allocations apart on every lane.
  a_spill_alone :
  assert property (@(posedge clk) disable iff (rst) spill_reg |-> !(s_pay_valid && s_pay_first && (s_pay_last || s_pay_close)));
  a_spill_ends :
  assert property (@(posedge clk) disable iff (rst) spill_reg |-> !open_reg);

  // A 10G packet fills whole lanes
  a_lane_fill :
  assert property (@(posedge clk) disable iff (rst) s_pay_valid && !s_pay_rate && !s_pay_first |-> fill_reg[0] == 1'b0);

  // Full beats before the last, and every close poisons the whole beat
  a_halves_range :
  assert property (@(posedge clk) disable iff (rst) m_beat_valid |-> m_beat_halves >= 5'd1 && m_beat_halves <= 5'd16);
  a_full_before_last :
  assert property (@(posedge clk) disable iff (rst) m_beat_valid && !m_beat_last |-> m_beat_halves == 5'd16);
  a_close_is_last :
  assert property (@(posedge clk) disable iff (rst) m_beat_valid && m_beat_close |-> m_beat_last && m_beat_user == 8'hFF);

  c_close_alone :
  cover property (@(posedge clk) disable iff (rst) !s_pay_valid && s_pay_close && open_reg);
  c_close_with_word :
  cover property (@(posedge clk) disable iff (rst) s_pay_valid && s_pay_close && open_reg);
  c_spill :
  cover property (@(posedge clk) disable iff (rst) spill_reg);

endmodule

// Burst buffer admission and its FIFO
module eld_up_buffer_checker #(
    parameter DEPTH   = 128,
    parameter COUNT_W = 8
) (
    input logic               clk,
    input logic               rst,
    input logic               s_beat_valid,
    input logic               s_beat_first,
    input logic               s_beat_last,
    input logic               write_beat,
    input logic               write_close,
    input logic               drop_whole,
    input logic               dropping_reg,
    input logic               push,
    input logic               push_ready,
    input logic               m_beat_valid,
    input logic               m_beat_ready,
    input logic [COUNT_W-1:0] count,
    input logic               data_room
);

  logic pop;

  assign pop = m_beat_valid && m_beat_ready;

  // No overflow or underflow, and a data beat never takes the last slot
  a_push_room :
  assert property (@(posedge clk) disable iff (rst) push |-> push_ready && int'(count) < DEPTH);
  a_data_leaves_slot :
  assert property (@(posedge clk) disable iff (rst) write_beat |-> int'(count) < DEPTH - 1);
  a_count_range :
  assert property (@(posedge clk) disable iff (rst) int'(count) <= DEPTH);
  a_count_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> int'(count) == int'($past(
      count
  )) + int'($past(
      push
  )) - int'($past(
      pop
  )));

  // The kept room flag agrees with the count
  a_room_matches_count :
  assert property (@(posedge clk) disable iff (rst) data_room == (int'(count) < DEPTH - 1));

  // A closing beat or a whole drop never fails for lack of room
  a_close_fits :
  assert property (@(posedge clk) disable iff (rst) write_close |-> int'(count) < DEPTH);
  a_one_action :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {write_beat, write_close, drop_whole}
  ));

  // Nothing more of an allocation is written after its closing beat
  a_drop_rest :
  assert property (@(posedge clk) disable iff (rst) write_close && !s_beat_last |=> dropping_reg);
  a_dropping_writes_nothing :
  assert property (@(posedge clk) disable iff (rst) dropping_reg && s_beat_valid && !s_beat_first |-> !push);

  c_close :
  cover property (@(posedge clk) disable iff (rst) write_close);
  c_drop_whole :
  cover property (@(posedge clk) disable iff (rst) drop_whole);

endmodule

// Entries toward the lanes
module eld_up_input_checker #(
    parameter NUM_PORTS = 8
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   line_up,
    input logic                                   hold_reg,
    input logic [                  NUM_PORTS-1:0] line_valid,
    input logic [`ELD_LINE_ENTRY_W*NUM_PORTS-1:0] line_entry
);

  // No entry reaches a lane while the line is down or the FIFOs restart
  a_entries_while_up :
  assert property (@(posedge clk) disable iff (rst) line_valid != '0 |-> $past(
      line_up
  ) && !$past(
      hold_reg
  ));

  // Every lane and the frame tick take the same entries in the same cycle
  a_valid_lockstep :
  assert property (@(posedge clk) disable iff (rst) line_valid == '0 || line_valid == '1);

  genvar port;
  generate
    for (port = 1; port < NUM_PORTS; port++) begin : g_port
      a_frame_start_agrees :
      assert property (@(posedge clk) disable iff (rst) line_valid[0] |-> line_entry[`ELD_LINE_ENTRY_W*port+`ELD_LINE_FRAME_START] == line_entry[`ELD_LINE_FRAME_START]);
    end
  endgenerate

  c_line_down :
  cover property (@(posedge clk) disable iff (rst) $fell(line_up));

endmodule

// Error event channel
module eld_up_event_checker (
    input logic        clk,
    input logic        rst,
    input logic        ev_valid,
    input logic        ev_ready,
    input logic [ 3:0] ev_record,
    input logic [ 1:0] ev_sev,
    input logic [ 7:0] ev_ierr,
    input logic [63:0] ev_addr,
    input logic        ev_covered
);

  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) ev_valid && !ev_ready |=> ev_valid);
  a_event_stable :
  assert property (@(posedge clk) disable iff (rst) ev_valid && !ev_ready |=> $stable(
      {ev_record, ev_sev, ev_ierr, ev_addr, ev_covered}
  ));
  a_port_record :
  assert property (@(posedge clk) disable iff (rst) ev_valid |-> ev_record < 4'd8);

endmodule

// The record takes an error every cycle outside reset, so no payload error may
// find its slot still full
module eld_up_loss_checker (
    input logic       clk,
    input logic       rst,
    input logic [1:0] lost_now
);

  a_no_payload_loss :
  assert property (@(posedge clk) disable iff (rst) lost_now == 2'b00);

endmodule
