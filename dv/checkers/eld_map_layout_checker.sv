// Map builder layout checker

`include "eld_defs.vh"

module eld_map_layout_checker (
    input logic                   clk,
    input logic                   rst,
    // Ports
    input logic                   map_frame_valid,
    input logic                   map_frame_ready,
    input logic [ `ELD_POS_W-1:0] map_frame_usable_end,
    input logic [ `ELD_POS_W-1:0] map_frame_quiet_start,
    input logic [            7:0] map_frame_guard,
    input logic                   desc_valid,
    input logic [           63:0] desc_data,
    // Builder state
    input logic [            2:0] state_reg,
    input logic [   `ELD_POS_W:0] cursor_reg,
    input logic                   prev_valid_reg,
    input logic [            9:0] alloc_count_reg,
    input logic [            8:0] burst_count_reg,
    input logic                   alloc_pending_reg,
    input logic [           63:0] alloc_desc_reg,
    input logic                   grant_full_reg,
    input logic [`ELD_RATE_W-1:0] grant_len_reg,
    input logic [            5:0] grant_pre_reg,
    input logic [            1:0] grant_delim_reg,
    input logic                   grant_rate_reg,
    input logic                   prev_rate_reg,
    input logic [   `ELD_POS_W:0] grant_overhead_reg,
    input logic [ `ELD_POS_W+1:0] grant_cost_new_reg,
    input logic [ `ELD_POS_W+1:0] grant_cost_old_reg,
    input logic                   trim_new_reg,
    input logic [ `ELD_POS_W+1:0] trim_alloc_start_reg,
    input logic [ `ELD_POS_W-1:0] trim_burst_start_reg,
    input logic [ `ELD_POS_W+3:0] trim_limit_reg,
    input logic [ `ELD_POS_W-1:0] win_len_reg,
    input logic [ `ELD_POS_W-1:0] usable_end_reg,
    input logic [ `ELD_POS_W-1:0] quiet_start_reg,
    input logic [            7:0] guard_reg,
    input logic                   plan_new,
    input logic [ `ELD_POS_W+1:0] plan_alloc_start,
    input logic [ `ELD_POS_W-1:0] plan_burst_start
);

  localparam SUM_W = `ELD_POS_W + 4;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_HEADER = 3'd1;
  localparam [2:0] S_WINDOW = 3'd2;
  localparam [2:0] S_GRANTS = 3'd3;
  localparam [2:0] S_TRIM = 3'd4;
  localparam [2:0] S_QUIET = 3'd5;
  localparam [2:0] S_TRAILER = 3'd6;

  // Latch the parameters of the accepted frame
  logic [`ELD_POS_W-1:0] frame_usable_end_reg;
  logic [`ELD_POS_W-1:0] frame_quiet_start_reg;
  logic [           7:0] frame_guard_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_usable_end_reg  <= '0;
      frame_quiet_start_reg <= '0;
      frame_guard_reg       <= '0;
    end else if (map_frame_valid && map_frame_ready) begin
      frame_usable_end_reg  <= map_frame_usable_end;
      frame_quiet_start_reg <= map_frame_quiet_start;
      frame_guard_reg       <= map_frame_guard;
    end
  end

  // Decode the descriptor on the output
  wire [3:0] desc_type = desc_data[`ELD_DESC_TYPE_MSB:`ELD_DESC_TYPE_LSB];
  wire desc_header = desc_valid && (desc_type == `ELD_DESC_HEADER);
  wire             desc_window = desc_valid && (desc_type == `ELD_DESC_WINDOW) &&
                                 (desc_data[`ELD_WIN_KIND_MSB:`ELD_WIN_KIND_LSB] != `ELD_WIN_QUIET);
  wire desc_burst = desc_valid && (desc_type == `ELD_DESC_BURST);
  wire desc_alloc = desc_valid && (desc_type == `ELD_DESC_ALLOC);
  wire desc_trailer = desc_valid && (desc_type == `ELD_DESC_TRAILER);

  wire [SUM_W-1:0] window_end = SUM_W'(desc_data[`ELD_WIN_LEN_MSB:`ELD_WIN_LEN_LSB]);
  wire [SUM_W-1:0] burst_start = SUM_W'(desc_data[`ELD_BST_START_MSB:`ELD_BST_START_LSB]);
  wire [SUM_W-1:0] burst_body = burst_start + SUM_W'(desc_data[`ELD_BST_PRE_MSB:`ELD_BST_PRE_LSB]) +
                                SUM_W'(desc_data[`ELD_BST_DELIM_MSB:`ELD_BST_DELIM_LSB]) + SUM_W'(1);
  wire [SUM_W-1:0] alloc_start = SUM_W'(desc_data[`ELD_ALC_START_MSB:`ELD_ALC_START_LSB]);
  wire desc_burst_rate = desc_data[`ELD_BST_RATE];
  logic burst_rate_reg;
  wire [SUM_W-1:0] alloc_report = burst_rate_reg ? SUM_W'(`ELD_REPORT_WORDS_25G) : SUM_W'(`ELD_REPORT_WORDS);
  wire [SUM_W-1:0] alloc_end = alloc_start + alloc_report +
                               SUM_W'(desc_data[`ELD_ALC_LEN_MSB:`ELD_ALC_LEN_LSB]);
  wire [10:0] trailer_allocs = 11'(desc_data[`ELD_TRL_NALLOC_MSB:`ELD_TRL_NALLOC_LSB]);
  wire [10:0] trailer_bursts = 11'(desc_data[`ELD_TRL_NBURST_MSB:`ELD_TRL_NBURST_LSB]);

  // Track the layout written so far
  logic [SUM_W-1:0] window_part_reg;
  logic [SUM_W-1:0] last_end_reg;
  logic [SUM_W-1:0] last_end_next;
  logic in_burst_reg;
  logic in_burst_next;
  logic burst_rate_next;
  logic [10:0] alloc_total_reg;
  logic [10:0] alloc_total_next;
  logic [10:0] burst_total_reg;
  logic [10:0] burst_total_next;

  always_comb begin
    last_end_next    = last_end_reg;
    in_burst_next    = in_burst_reg;
    burst_rate_next  = burst_rate_reg;
    alloc_total_next = alloc_total_reg;
    burst_total_next = burst_total_reg;
    if (desc_header) begin
      last_end_next    = '0;
      in_burst_next    = 1'b0;
      burst_rate_next  = 1'b0;
      alloc_total_next = '0;
      burst_total_next = '0;
    end else if (desc_window) begin
      last_end_next = (window_end > SUM_W'(`ELD_FRAME_WORDS)) ? SUM_W'(`ELD_FRAME_WORDS) : window_end;
    end else if (desc_burst) begin
      last_end_next    = burst_body;
      in_burst_next    = 1'b1;
      burst_rate_next  = desc_burst_rate;
      burst_total_next = burst_total_reg + 11'd1;
    end else if (desc_alloc) begin
      last_end_next    = alloc_end;
      alloc_total_next = alloc_total_reg + 11'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || desc_header) begin
      window_part_reg <= '0;
    end else if (desc_window) begin
      window_part_reg <= window_end;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      last_end_reg    <= '0;
      in_burst_reg    <= 1'b0;
      burst_rate_reg  <= 1'b0;
      alloc_total_reg <= '0;
      burst_total_reg <= '0;
    end else begin
      last_end_reg    <= last_end_next;
      in_burst_reg    <= in_burst_next;
      burst_rate_reg  <= burst_rate_next;
      alloc_total_reg <= alloc_total_next;
      burst_total_reg <= burst_total_next;
    end
  end

  // Name the builder states that the invariants below relate
  wire             in_layout = (state_reg == S_GRANTS) || (state_reg == S_TRIM) ||
                               (state_reg == S_QUIET) || (state_reg == S_TRAILER);
  wire             early = (state_reg == S_HEADER) || (state_reg == S_WINDOW);
  wire             closing = (state_reg == S_QUIET) || (state_reg == S_TRAILER);
  wire [SUM_W-1:0] cursor = SUM_W'(cursor_reg);
  wire [SUM_W-1:0] pending_start = SUM_W'(alloc_desc_reg[`ELD_ALC_START_MSB:`ELD_ALC_START_LSB]);
  wire [SUM_W-1:0] pending_end = pending_start +
                                 (burst_rate_next ? SUM_W'(`ELD_REPORT_WORDS_25G) : SUM_W'(`ELD_REPORT_WORDS)) +
                                 SUM_W'(alloc_desc_reg[`ELD_ALC_LEN_MSB:`ELD_ALC_LEN_LSB]);
  wire grant_held = grant_full_reg || (state_reg == S_TRIM);
  wire [17:0] grant_report = grant_rate_reg ? 18'(`ELD_REPORT_WORDS_25G) : 18'(`ELD_REPORT_WORDS);
  wire [`ELD_POS_W+3:0] trim_limit = (`ELD_POS_W + 4)'(usable_end_reg) - (`ELD_POS_W + 4)'(grant_report);

`ifdef FORMAL

  // Check every descriptor against the layout rules
  always_comb begin
    if (!rst && desc_burst) begin
      assert (burst_start >= last_end_reg + SUM_W'(frame_guard_reg));
      assert (burst_total_reg < `ELD_MAX_BURSTS_FRAME);
    end
    if (!rst && desc_alloc) begin
      assert (in_burst_reg);
      assert (alloc_start >= last_end_reg);
      assert (alloc_end <= SUM_W'(frame_usable_end_reg));
      assert (alloc_end <= SUM_W'(frame_quiet_start_reg));
      assert (alloc_total_reg < `ELD_MAX_ALLOCS_FRAME);
    end
    if (!rst && desc_trailer) begin
      assert (trailer_allocs == alloc_total_reg);
      assert (trailer_bursts == burst_total_reg);
    end
  end

  // Show that full frames and trimmed grants are reachable
  always_comb begin
    if (!rst) begin
      cover (desc_trailer && (trailer_allocs == `ELD_MAX_ALLOCS_FRAME));
      cover (desc_trailer && (trailer_bursts == `ELD_MAX_BURSTS_FRAME));
      cover (desc_alloc && (alloc_end == SUM_W'(frame_usable_end_reg)) && (alloc_total_reg == 11'd2));
    end
  end

  // Helper invariants that make the proof inductive
  always_comb begin
    if (!rst) begin
      assert (state_reg <= S_TRAILER);
      assert (usable_end_reg == frame_usable_end_reg);
      assert (quiet_start_reg == frame_quiet_start_reg);
      assert (guard_reg == frame_guard_reg);
      assert (usable_end_reg <= quiet_start_reg);
      assert (quiet_start_reg <= `ELD_FRAME_WORDS);
      assert (alloc_count_reg <= `ELD_MAX_ALLOCS_FRAME);
      assert (burst_count_reg <= `ELD_MAX_BURSTS_FRAME);
      assert (!prev_valid_reg || (cursor_reg <= {1'b0, usable_end_reg}));
      assert (prev_valid_reg || ((alloc_count_reg == 10'd0) && (burst_count_reg == 9'd0) &&
                                 (cursor_reg == ((win_len_reg > 16'(`ELD_FRAME_WORDS))
                                     ? 17'(`ELD_FRAME_WORDS) : {1'b0, win_len_reg}))));
      if (state_reg == S_IDLE) begin
        assert (!grant_full_reg && !alloc_pending_reg);
      end
      if (early) begin
        assert (!grant_full_reg && !alloc_pending_reg && !prev_valid_reg);
      end
      if (state_reg == S_WINDOW) begin
        assert (desc_header && (last_end_next == '0));
      end
      if (in_layout) begin
        assert (alloc_count_reg == alloc_total_next + 11'(alloc_pending_reg));
        assert (burst_count_reg == burst_total_next);
        assert (!prev_valid_reg || in_burst_next);
        assert (!prev_valid_reg || (prev_rate_reg == burst_rate_next));
        if (alloc_pending_reg) begin
          assert (state_reg == S_GRANTS);
          assert (in_burst_next);
          assert (alloc_desc_reg[`ELD_DESC_TYPE_MSB:`ELD_DESC_TYPE_LSB] == `ELD_DESC_ALLOC);
          assert (pending_start == last_end_next);
          assert (pending_end == cursor);
        end else begin
          assert (cursor == last_end_next);
        end
      end
      if (closing) begin
        assert (!grant_full_reg && !alloc_pending_reg);
      end
      if (grant_held) begin
        assert (grant_len_reg != '0);
        assert (grant_overhead_reg == 17'(guard_reg) + 17'(grant_pre_reg) + 17'(grant_delim_reg) + 17'd1);
        assert (grant_cost_old_reg == 18'(grant_len_reg) + grant_report);
        assert (grant_cost_new_reg == 18'(grant_overhead_reg) + grant_cost_old_reg);
      end
      if (state_reg == S_TRIM) begin
        assert (!alloc_pending_reg);
        assert (alloc_count_reg < `ELD_MAX_ALLOCS_FRAME);
        assert (!trim_new_reg || (burst_count_reg < `ELD_MAX_BURSTS_FRAME));
        assert (trim_new_reg == plan_new);
        assert (trim_alloc_start_reg == plan_alloc_start);
        assert (trim_burst_start_reg == plan_burst_start);
        assert (trim_limit_reg == trim_limit);
      end
    end
  end

`else

  // Bursts keep the accepted frame's guard after everything before them
  a_burst_guard :
  assert property (@(posedge clk) disable iff (rst)
      desc_burst |-> burst_start >= last_end_reg + SUM_W'(frame_guard_reg));
  a_burst_limit :
  assert property (@(posedge clk) disable iff (rst)
      desc_burst |-> burst_total_reg < `ELD_MAX_BURSTS_FRAME);

  // Allocations lie in a burst, in order, inside the accepted frame's limits
  a_alloc_in_burst :
  assert property (@(posedge clk) disable iff (rst) desc_alloc |-> in_burst_reg);
  a_alloc_order :
  assert property (@(posedge clk) disable iff (rst) desc_alloc |-> alloc_start >= last_end_reg);
  a_alloc_usable :
  assert property (@(posedge clk) disable iff (rst)
      desc_alloc |-> alloc_end <= SUM_W'(frame_usable_end_reg));
  a_alloc_quiet :
  assert property (@(posedge clk) disable iff (rst)
      desc_alloc |-> alloc_end <= SUM_W'(frame_quiet_start_reg));
  a_alloc_limit :
  assert property (@(posedge clk) disable iff (rst)
      desc_alloc |-> alloc_total_reg < `ELD_MAX_ALLOCS_FRAME);

  // Trailer counts agree with the descriptors written
  a_trailer_allocs :
  assert property (@(posedge clk) disable iff (rst) desc_trailer |-> trailer_allocs == alloc_total_reg);
  a_trailer_bursts :
  assert property (@(posedge clk) disable iff (rst) desc_trailer |-> trailer_bursts == burst_total_reg);
  a_trailer_empty_end :
  assert property (@(posedge clk) disable iff (rst)
      desc_trailer && (alloc_total_reg == '0) |->
      SUM_W'(desc_data[`ELD_TRL_END_MSB:`ELD_TRL_END_LSB]) ==
      last_end_reg);

  // No burst opens inside any part of a window, own or continued
  a_burst_after_window :
  assert property (@(posedge clk) disable iff (rst)
      desc_burst |-> burst_start >= window_part_reg);

  // Frame parameters are the accepted ones
  a_state_range :
  assert property (@(posedge clk) disable iff (rst) state_reg <= S_TRAILER);
  a_usable_end :
  assert property (@(posedge clk) disable iff (rst) usable_end_reg == frame_usable_end_reg);
  a_quiet_start :
  assert property (@(posedge clk) disable iff (rst) quiet_start_reg == frame_quiet_start_reg);
  a_guard :
  assert property (@(posedge clk) disable iff (rst) guard_reg == frame_guard_reg);
  a_usable_before_quiet :
  assert property (@(posedge clk) disable iff (rst) usable_end_reg <= quiet_start_reg);
  a_quiet_in_frame :
  assert property (@(posedge clk) disable iff (rst) quiet_start_reg <= `ELD_FRAME_WORDS);

  // Counts and cursor stay within the frame
  a_alloc_count :
  assert property (@(posedge clk) disable iff (rst) alloc_count_reg <= `ELD_MAX_ALLOCS_FRAME);
  a_burst_count :
  assert property (@(posedge clk) disable iff (rst) burst_count_reg <= `ELD_MAX_BURSTS_FRAME);
  a_cursor_usable :
  assert property (@(posedge clk) disable iff (rst)
      prev_valid_reg |-> cursor_reg <= {1'b0, usable_end_reg});
  a_empty_layout :
  assert property (@(posedge clk) disable iff (rst)
      !prev_valid_reg |-> (alloc_count_reg == 10'd0) && (burst_count_reg == 9'd0) &&
      (cursor_reg == ((win_len_reg > 16'(`ELD_FRAME_WORDS)) ? 17'(`ELD_FRAME_WORDS) : {1'b0, win_len_reg})));

  // Nothing is held outside the grant states
  a_idle_clear :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == S_IDLE |-> !grant_full_reg && !alloc_pending_reg);
  a_early_clear :
  assert property (@(posedge clk) disable iff (rst)
      early |-> !grant_full_reg && !alloc_pending_reg && !prev_valid_reg);
  a_window_after_header :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == S_WINDOW |-> desc_header && (last_end_next == '0));
  a_closing_clear :
  assert property (@(posedge clk) disable iff (rst)
      closing |-> !grant_full_reg && !alloc_pending_reg);

  // Builder counts and cursor follow the descriptors written
  a_layout_allocs :
  assert property (@(posedge clk) disable iff (rst)
      in_layout |-> alloc_count_reg == alloc_total_next + 11'(alloc_pending_reg));
  a_layout_bursts :
  assert property (@(posedge clk) disable iff (rst) in_layout |-> burst_count_reg == burst_total_next);
  a_layout_in_burst :
  assert property (@(posedge clk) disable iff (rst) in_layout && prev_valid_reg |-> in_burst_next);
  a_layout_rate :
  assert property (@(posedge clk) disable iff (rst)
      in_layout && prev_valid_reg |-> prev_rate_reg == burst_rate_next);
  a_pending_state :
  assert property (@(posedge clk) disable iff (rst)
      in_layout && alloc_pending_reg |-> state_reg == S_GRANTS);
  a_pending_in_burst :
  assert property (@(posedge clk) disable iff (rst) in_layout && alloc_pending_reg |-> in_burst_next);
  a_pending_type :
  assert property (@(posedge clk) disable iff (rst)
      in_layout && alloc_pending_reg |->
      alloc_desc_reg[`ELD_DESC_TYPE_MSB:`ELD_DESC_TYPE_LSB] == `ELD_DESC_ALLOC);
  a_pending_start :
  assert property (@(posedge clk) disable iff (rst)
      in_layout && alloc_pending_reg |-> pending_start == last_end_next);
  a_pending_end :
  assert property (@(posedge clk) disable iff (rst)
      in_layout && alloc_pending_reg |-> pending_end == cursor);
  a_cursor_end :
  assert property (@(posedge clk) disable iff (rst)
      in_layout && !alloc_pending_reg |-> cursor == last_end_next);

  // A held grant carries its precomputed costs
  a_grant_len :
  assert property (@(posedge clk) disable iff (rst) grant_held |-> grant_len_reg != '0);
  a_grant_overhead :
  assert property (@(posedge clk) disable iff (rst)
      grant_held |->
      grant_overhead_reg == 17'(guard_reg) + 17'(grant_pre_reg) + 17'(grant_delim_reg) + 17'd1);
  a_grant_cost_old :
  assert property (@(posedge clk) disable iff (rst)
      grant_held |-> grant_cost_old_reg == 18'(grant_len_reg) + grant_report);
  a_grant_cost_new :
  assert property (@(posedge clk) disable iff (rst)
      grant_held |-> grant_cost_new_reg == 18'(grant_overhead_reg) + grant_cost_old_reg);

  // The trim cycle keeps the plan of the grant it trims, and the usable end less its report
  a_trim_limit :
  assert property (@(posedge clk) disable iff (rst) state_reg == S_TRIM |-> trim_limit_reg == trim_limit);
  a_trim_no_pending :
  assert property (@(posedge clk) disable iff (rst) state_reg == S_TRIM |-> !alloc_pending_reg);
  a_trim_alloc_room :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == S_TRIM |-> alloc_count_reg < `ELD_MAX_ALLOCS_FRAME);
  a_trim_burst_room :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == S_TRIM && trim_new_reg |-> burst_count_reg < `ELD_MAX_BURSTS_FRAME);
  a_trim_new :
  assert property (@(posedge clk) disable iff (rst) state_reg == S_TRIM |-> trim_new_reg == plan_new);
  a_trim_alloc_start :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == S_TRIM |-> trim_alloc_start_reg == plan_alloc_start);
  a_trim_burst_start :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == S_TRIM |-> trim_burst_start_reg == plan_burst_start);

  // Count the reachability points for the test log
  int unsigned full_alloc_frames = 0;
  int unsigned full_burst_frames = 0;
  int unsigned trimmed_to_end = 0;

  always_ff @(posedge clk) begin
    if (!rst) begin
      full_alloc_frames <= full_alloc_frames +
          32'(desc_trailer && (trailer_allocs == `ELD_MAX_ALLOCS_FRAME));
      full_burst_frames <= full_burst_frames +
          32'(desc_trailer && (trailer_bursts == `ELD_MAX_BURSTS_FRAME));
      trimmed_to_end <= trimmed_to_end + 32'(desc_alloc && (alloc_end == SUM_W'(frame_usable_end_reg)));
    end
  end

  final begin
    $display("%m: %0d frames at the allocation limit, %0d at the burst limit, %0d allocations ending at the usable end",
             full_alloc_frames, full_burst_frames, trimmed_to_end);
  end

`endif

endmodule

bind eld_map_builder eld_map_layout_checker u_layout_checker (
    .clk                  (clk),
    .rst                  (rst),
    .map_frame_valid      (map_frame_valid),
    .map_frame_ready      (map_frame_ready),
    .map_frame_usable_end (map_frame_usable_end),
    .map_frame_quiet_start(map_frame_quiet_start),
    .map_frame_guard      (map_frame_guard),
    .desc_valid           (desc_valid),
    .desc_data            (desc_data),
    .state_reg            (state_reg),
    .cursor_reg           (cursor_reg),
    .prev_valid_reg       (prev_valid_reg),
    .alloc_count_reg      (alloc_count_reg),
    .burst_count_reg      (burst_count_reg),
    .alloc_pending_reg    (alloc_pending_reg),
    .alloc_desc_reg       (alloc_desc_reg),
    .grant_full_reg       (grant_full_reg),
    .grant_len_reg        (grant_len_reg),
    .grant_pre_reg        (grant_pre_reg),
    .grant_delim_reg      (grant_delim_reg),
    .grant_rate_reg       (grant_rate_reg),
    .prev_rate_reg        (prev_rate_reg),
    .grant_overhead_reg   (grant_overhead_reg),
    .grant_cost_new_reg   (grant_cost_new_reg),
    .grant_cost_old_reg   (grant_cost_old_reg),
    .trim_new_reg         (trim_new_reg),
    .trim_alloc_start_reg (trim_alloc_start_reg),
    .trim_burst_start_reg (trim_burst_start_reg),
    .trim_limit_reg       (trim_limit_reg),
    .win_len_reg          (win_len_reg),
    .usable_end_reg       (usable_end_reg),
    .quiet_start_reg      (quiet_start_reg),
    .guard_reg            (guard_reg),
    .plan_new             (plan_new),
    .plan_alloc_start     (plan_alloc_start),
    .plan_burst_start     (plan_burst_start)
);
