// Checkers for the shared FIFOs

module eld_fifo_flops_checker #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3,
    parameter ADDR_W  = 2
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_ready,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count,
    input logic [ ADDR_W-1:0] wr_ptr_reg,
    input logic [ ADDR_W-1:0] rd_ptr_reg
);

  logic push;
  logic pop;
  int   pointer_distance;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign pointer_distance = (int'(wr_ptr_reg) - int'(rd_ptr_reg) + DEPTH) % DEPTH;

  // Occupancy bounds and flags
  a_count_range :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);
  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != 0));
  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (rst) !rst |-> s_ready == (count != DEPTH));

  // Pointers agree with the count
  a_pointers_match_count :
  assert property (@(posedge clk) disable iff (rst) pointer_distance == (int'(count) % DEPTH));

  // Count follows the transfers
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

  // No write when full, no read when empty
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (rst) s_valid && count == DEPTH && !pop |=> $stable(
      wr_ptr_reg
  ));
  a_no_read_when_empty :
  assert property (@(posedge clk) disable iff (rst) m_ready && count == 0 |=> $stable(rd_ptr_reg));

  // Head word holds until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

endmodule

module eld_fifo_ram_checker #(
    parameter WIDTH          = 32,
    parameter DEPTH          = 256,
    parameter COUNT_W        = 9,
    parameter OUTPUT_COUNT_W = 2
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      s_valid,
    input logic                      s_ready,
    input logic                      m_valid,
    input logic                      m_ready,
    input logic [         WIDTH-1:0] m_data,
    input logic [       COUNT_W-1:0] count,
    input logic [       COUNT_W-1:0] ram_count_reg,
    input logic                      inflight_reg,
    input logic [OUTPUT_COUNT_W-1:0] output_count,
    input logic                      output_push,
    input logic                      output_s_ready,
    input logic                      ram_read,
    input logic                      ram_write
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Every word is in exactly one place
  a_count_split :
  assert property (@(posedge clk) disable iff (rst) int'(count) == int'(ram_count_reg) + int'(
      inflight_reg
  ) + int'(output_count));
  a_count_range :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);
  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (rst) !rst |-> s_ready == (count != DEPTH));

  // No write when full, no read when empty
  a_ram_no_read_when_empty :
  assert property (@(posedge clk) disable iff (rst) ram_read |-> ram_count_reg != 0);
  a_ram_no_write_when_full :
  assert property (@(posedge clk) disable iff (rst) ram_write |-> ram_count_reg < DEPTH);
  a_output_room :
  assert property (@(posedge clk) disable iff (rst) output_push |-> output_s_ready);

  // Head word holds until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // A stored word reaches the output within two cycles
  a_output_progress :
  assert property (@(posedge clk) disable iff (rst) count != 0 |-> ##[0:2] m_valid);

endmodule

module eld_async_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
    parameter PTR_W = 5
) (
    input logic             wr_clk,
    input logic             wr_rst,
    input logic             wr_flush,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic             wr_overflow,
    input logic             wr_full_reg,
    input logic [PTR_W-1:0] wr_ptr_bin_reg,
    input logic [PTR_W-1:0] wr_ptr_gray_reg,
    input logic             rd_clk,
    input logic             rd_rst,
    input logic             rd_flush,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [PTR_W-1:0] rd_ptr_bin_reg,
    input logic [PTR_W-1:0] rd_ptr_gray_reg
);

  logic [PTR_W-1:0] occupancy;
  logic             steady;

  // True occupancy, sampled across the domains
  assign occupancy = wr_ptr_bin_reg - rd_ptr_bin_reg;
  assign steady = !wr_rst && !rd_rst && !wr_flush && !rd_flush;

  // Gray copies match the binary pointers
  a_wr_gray :
  assert property (@(posedge wr_clk) disable iff (wr_rst) wr_ptr_gray_reg == (wr_ptr_bin_reg ^ (wr_ptr_bin_reg >> 1)));
  a_rd_gray :
  assert property (@(posedge rd_clk) disable iff (rd_rst) rd_ptr_gray_reg == (rd_ptr_bin_reg ^ (rd_ptr_bin_reg >> 1)));

  // Pointers never pass each other
  a_wr_occupancy :
  assert property (@(posedge wr_clk) disable iff (!steady) occupancy <= DEPTH);
  a_rd_occupancy :
  assert property (@(posedge rd_clk) disable iff (!steady) occupancy <= DEPTH);

  // No write when full, no read when empty
  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (wr_rst || wr_flush) wr_valid && !wr_ready |=> $stable(
      wr_ptr_bin_reg
  ));
  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!steady) rd_valid |-> occupancy != 0);
  a_rd_pointer_hold :
  assert property (@(posedge rd_clk) disable iff (rd_rst || rd_flush) !(rd_valid && rd_ready) |=> $stable(
      rd_ptr_bin_reg
  ));

  // Overflow flags exactly the dropped offers
  a_overflow :
  assert property (@(posedge wr_clk) disable iff (wr_rst) !$past(
      wr_rst
  ) |-> wr_overflow == $past(
      wr_valid && wr_full_reg && !wr_flush
  ));

  // Head word holds until popped
  a_head_stable :
  assert property (@(posedge rd_clk) disable iff (rd_rst || rd_flush) rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ));

endmodule

module eld_reg_slice_checker #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             out_valid_reg,
    input logic             skid_valid_reg
);

  logic [1:0] count;
  assign count = 2'(out_valid_reg) + 2'(skid_valid_reg);

  // The skid entry is used only behind a full output
  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (rst) skid_valid_reg |-> out_valid_reg);

  // Count follows the transfers
  a_count_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> int'(count) == int'($past(
      count
  )) + int'($past(
      s_valid && s_ready
  )) - int'($past(
      m_valid && m_ready
  )));

  // Output holds until taken
  a_output_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // An input word taken into an empty slice shows next
  a_empty_passes :
  assert property (@(posedge clk) disable iff (rst) s_valid && s_ready && !m_valid |=> m_valid && m_data == $past(
      s_data
  ));

endmodule

module eld_fifo_skip_checker #(
    parameter WIDTH          = 32,
    parameter DEPTH          = 256,
    parameter MARK_DEPTH     = 4,
    parameter COUNT_W        = 9,
    parameter OUTPUT_COUNT_W = 2,
    parameter MARK_COUNT_W   = 3
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      s_valid,
    input logic                      s_ready,
    input logic                      s_mark,
    input logic                      m_valid,
    input logic                      m_ready,
    input logic [         WIDTH-1:0] m_data,
    input logic                      m_mark,
    input logic                      drop,
    input logic [       COUNT_W-1:0] count,
    input logic [       COUNT_W-1:0] ram_count_reg,
    input logic [       COUNT_W-1:0] wr_seq_reg,
    input logic [       COUNT_W-1:0] rd_seq_reg,
    input logic                      inflight_reg,
    input logic [OUTPUT_COUNT_W-1:0] output_count,
    input logic                      output_push,
    input logic                      output_s_ready,
    input logic                      ram_read,
    input logic                      ram_write,
    input logic                      mark_push,
    input logic                      mark_s_ready,
    input logic [  MARK_COUNT_W-1:0] mark_count,
    input logic                      jump_all,
    input logic                      jump_armed_reg
);

  // Every word is in exactly one place, and the sequence numbers agree with the count
  a_count_split :
  assert property (@(posedge clk) disable iff (rst) int'(count) == int'(ram_count_reg) + int'(
      inflight_reg
  ) + int'(output_count));
  a_count_range :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);
  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (rst) !rst |-> s_ready == (count != DEPTH));
  a_seq_matches_count :
  assert property (@(posedge clk) disable iff (rst) COUNT_W'(wr_seq_reg - rd_seq_reg) == ram_count_reg);

  // No write when full, no read when empty or during a jump
  a_ram_no_read_when_empty :
  assert property (@(posedge clk) disable iff (rst) ram_read |-> ram_count_reg != 0);
  a_ram_no_write_when_full :
  assert property (@(posedge clk) disable iff (rst) ram_write |-> ram_count_reg < DEPTH);
  a_no_read_in_jump :
  assert property (@(posedge clk) disable iff (rst) (jump_all || jump_armed_reg) |-> !ram_read);
  a_output_room :
  assert property (@(posedge clk) disable iff (rst) output_push |-> output_s_ready);

  // The frames in flight never outnumber the mark slots
  a_mark_room :
  assert property (@(posedge clk) disable iff (rst) mark_push |-> mark_s_ready);
  a_mark_count_range :
  assert property (@(posedge clk) disable iff (rst) mark_count <= MARK_DEPTH);

  // The output shows a word exactly while it holds one
  a_output_valid_matches :
  assert property (@(posedge clk) disable iff (rst) m_valid == (output_count != 0));

  // A marked word is never dropped, and the head holds until it is popped or dropped
  a_drop_unmarked :
  assert property (@(posedge clk) disable iff (rst) drop |-> m_valid && !m_mark);
  a_head_stable :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready && !drop |=> m_valid && $stable(
      m_data
  ) && $stable(
      m_mark
  ));

endmodule
