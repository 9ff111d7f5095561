// DBA engine

`include "eld_defs.vh"

module eld_dba #(
    parameter NUM_PORTS       = 8,
    parameter ONUS_PER_PORT   = 256,
    parameter ALLOCS_PER_PORT = 1024
) (
    input  wire                              clk,
    input  wire                              rst,
    // Pass control
    input  wire                              frame_tick,
    input  wire                              pass_start,
    input  wire [          `ELD_FRAME_W-1:0] frame_number,
    input  wire [                       1:0] map_lead,
    input  wire [             NUM_PORTS-1:0] port_active,
    input  wire [  `ELD_POS_W*NUM_PORTS-1:0] port_capacity,
    input  wire [           8*NUM_PORTS-1:0] port_guard,
    input  wire [ `ELD_RATE_W*NUM_PORTS-1:0] port_min_grant,
    input  wire [  `ELD_AGE_W*NUM_PORTS-1:0] port_age_limit,
    input  wire [            `ELD_POS_W-1:0] quiet_words,
    input  wire [           2*NUM_PORTS-1:0] window_kind,
    input  wire [  `ELD_ONU_W*NUM_PORTS-1:0] window_onu,
    input  wire [  `ELD_POS_W*NUM_PORTS-1:0] window_length,
    input  wire [             NUM_PORTS-1:0] window_rate,
    input  wire [`ELD_FRAME_W*NUM_PORTS-1:0] barrier_frame,
    // SLA table read
    output wire                              sla_rd_valid,
    input  wire                              sla_rd_ready,
    output wire [           `ELD_PORT_W-1:0] sla_rd_port,
    output wire [          `ELD_ALLOC_W-1:0] sla_rd_index,
    input  wire                              sla_rsp_valid,
    input  wire [       `ELD_SLA_DATA_W-1:0] sla_rsp_data,
    input  wire                              sla_rsp_ue,
    // Report table read
    output wire                              rpt_rd_valid,
    input  wire                              rpt_rd_ready,
    output wire [           `ELD_PORT_W-1:0] rpt_rd_port,
    output wire [          `ELD_ALLOC_W-1:0] rpt_rd_index,
    output wire                              rpt_rd_slot,
    input  wire                              rpt_rsp_valid,
    input  wire [      `ELD_SLOT_DATA_W-1:0] rpt_rsp_data,
    input  wire                              rpt_rsp_ue,
    // State table read
    output wire                              state_rd_valid,
    input  wire                              state_rd_ready,
    output wire [           `ELD_PORT_W-1:0] state_rd_port,
    output wire [          `ELD_ALLOC_W-1:0] state_rd_index,
    input  wire                              state_rsp_valid,
    input  wire [     `ELD_STATE_DATA_W-1:0] state_rsp_data,
    input  wire                              state_rsp_ue,
    // State table write
    output wire                              state_wr_valid,
    input  wire                              state_wr_ready,
    output wire [           `ELD_PORT_W-1:0] state_wr_port,
    output wire [          `ELD_ALLOC_W-1:0] state_wr_index,
    output wire [     `ELD_STATE_DATA_W-1:0] state_wr_data,
    // ONU table read
    output wire                              onu_rd_valid,
    input  wire                              onu_rd_ready,
    output wire [           `ELD_PORT_W-1:0] onu_rd_port,
    output wire [            `ELD_ONU_W-1:0] onu_rd_index,
    input  wire                              onu_rsp_valid,
    input  wire [       `ELD_ONU_DATA_W-1:0] onu_rsp_data,
    input  wire                              onu_rsp_ue,
    // Hint table read
    output wire                              hint_rd_valid,
    input  wire                              hint_rd_ready,
    output wire [           `ELD_PORT_W-1:0] hint_rd_port,
    output wire [          `ELD_ALLOC_W-1:0] hint_rd_index,
    output wire                              hint_rd_slot,
    input  wire                              hint_rsp_valid,
    input  wire [        `ELD_HSLOT_VALID:0] hint_rsp_data,
    input  wire                              hint_rsp_ue,
    input  wire [                       1:0] hint_write_pending,
    input  wire                              hint_pass_enable,
    output wire                              pass_hint_slot,
    output wire                              pass_hint_active,
    // Map builder
    output wire                              map_frame_valid,
    input  wire                              map_frame_ready,
    output wire [           `ELD_PORT_W-1:0] map_frame_port,
    output wire [          `ELD_FRAME_W-1:0] map_frame_number,
    output wire [                       1:0] map_frame_lead,
    output wire [                       1:0] map_frame_window_kind,
    output wire [            `ELD_ONU_W-1:0] map_frame_window_onu,
    output wire [            `ELD_POS_W-1:0] map_frame_window_length,
    output wire                              map_frame_window_continued,
    output wire                              map_frame_window_rate,
    output wire [            `ELD_POS_W-1:0] map_frame_usable_end,
    output wire [            `ELD_POS_W-1:0] map_frame_quiet_start,
    output wire [            `ELD_POS_W-1:0] map_frame_quiet_length,
    output wire [                       7:0] map_frame_guard,
    input  wire                              map_frame_withhold,
    output wire                              map_grant_valid,
    input  wire                              map_grant_ready,
    output wire [          `ELD_ALLOC_W-1:0] map_grant_alloc,
    output wire [            `ELD_ONU_W-1:0] map_grant_onu,
    output wire [           `ELD_RATE_W-1:0] map_grant_len,
    output wire [                       5:0] map_grant_preamble,
    output wire [                       1:0] map_grant_delim,
    output wire                              map_grant_rate,
    output wire [            `ELD_EQD_W-1:0] map_grant_eqd,
    output wire                              map_grant_last,
    // Status
    output wire                              pass_running,
    output wire [             NUM_PORTS-1:0] port_hold,
    output wire [             NUM_PORTS-1:0] port_stale,
    output wire [                      31:0] pass_cycles_last,
    output wire [                      31:0] pass_cycles_max,
    output wire [                      31:0] pass_count,
    output wire [                      15:0] overrun_count,
    output wire [`ELD_ALLOC_W*NUM_PORTS-1:0] rotation,
    output wire [                      31:0] hint_used_last,
    output wire [                      31:0] hint_used_total,
    output wire [                      31:0] hint_ignored,
    // Error event
    output wire                              ev_valid,
    input  wire                              ev_ready,
    output wire [                       3:0] ev_record,
    output wire [                       1:0] ev_sev,
    output wire [                       7:0] ev_ierr,
    output wire [                      63:0] ev_addr,
    output wire                              ev_covered
);

  localparam INDEX_W = $clog2(ALLOCS_PER_PORT);
  localparam WEIGHT_SUM_W = `ELD_WEIGHT_W + INDEX_W + 1;
  localparam DEMAND_SUM_W = `ELD_RATE_W + INDEX_W + 1;
  localparam POS_W = `ELD_POS_W;
  localparam RATE_W = `ELD_RATE_W;
  localparam FRAME_W = `ELD_FRAME_W;
  localparam FRAME_LOW_W = FRAME_W / 2;
  localparam FRAME_HIGH_W = FRAME_W - FRAME_LOW_W;
  localparam PORT_COUNT_W = `ELD_PORT_W + 1;
  localparam integer NUM_PORTS_VALUE = NUM_PORTS;
  localparam [PORT_COUNT_W-1:0] PORT_COUNT = NUM_PORTS_VALUE[PORT_COUNT_W-1:0];
  localparam [POS_W-1:0] FRAME_WORDS = `ELD_FRAME_WORDS;
  localparam [POS_W-1:0] WINDOW_MIN = `ELD_WIN_MIN_LEN;
  localparam [FRAME_W-1:0] ONE_FRAME = 1;
  localparam [FRAME_W-1:0] TWO_FRAMES = 2;
  localparam [RATE_W-1:0] MIN_GRANT_FLOOR = `ELD_MIN_GRANT_FLOOR;
  localparam UNREAD_W = 8;
  localparam [UNREAD_W-1:0] GAP_FRAMES = 8'd254;
  localparam [UNREAD_W-1:0] GAP_FRAMES_BEFORE = 8'd253;
  localparam USED_W = $clog2(NUM_PORTS * ALLOCS_PER_PORT + 1);
  // Scratch entry: the grant and map fields, and the whole state entry
  // but for the grant, with the record moved on to the map frame
  localparam SCRATCH_W = 4 + INDEX_W + 3 * RATE_W + `ELD_WEIGHT_W + `ELD_ONU_W + 6 + 2 +
  `ELD_EQD_W
  + 2 * `ELD_CREDIT_W + 3 * `ELD_OCC_W + `ELD_AGE_W + `ELD_SINCE_W + 5 * RATE_W + 1;

  localparam STATE_IDLE = 4'd0;
  localparam STATE_SELECT = 4'd1;
  localparam STATE_PREPARE = 4'd2;
  localparam STATE_BARRIER = 4'd3;
  localparam STATE_PASS1 = 4'd4;
  localparam STATE_SHARE = 4'd5;
  localparam STATE_FRAME = 4'd6;
  localparam STATE_PASS2 = 4'd7;
  localparam STATE_FINISH = 4'd8;

  // Control
  reg  [                     3:0] state_reg;
  reg  [        PORT_COUNT_W-1:0] port_reg;
  reg                             withheld_reg;
  wire [         `ELD_PORT_W-1:0] port;
  // Only bit 0 of the shifted enables is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           NUM_PORTS-1:0] active_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                            port_enabled;
  wire                            pass1_start;
  wire                            pass2_start;
  wire                            share_start;
  wire                            overrun;
  wire                            pass_accept;
  reg                             busy_at_tick_reg;

  // Configuration taken at the tick
  reg  [             FRAME_W-1:0] frame_reg;
  reg  [             FRAME_W-1:0] map_frame_number_reg;
  reg  [                     1:0] lead_reg;
  reg  [               POS_W-1:0] quiet_reg;
  reg  [               POS_W-1:0] quiet_start_reg;
  reg  [           NUM_PORTS-1:0] active_reg;
  reg  [     POS_W*NUM_PORTS-1:0] capacity_reg;
  reg  [         8*NUM_PORTS-1:0] guard_all_reg;
  reg  [    RATE_W*NUM_PORTS-1:0] min_grant_all_reg;
  reg  [`ELD_AGE_W*NUM_PORTS-1:0] age_limit_all_reg;
  reg  [         2*NUM_PORTS-1:0] window_kind_all_reg;
  reg  [`ELD_ONU_W*NUM_PORTS-1:0] window_onu_all_reg;
  reg  [     POS_W*NUM_PORTS-1:0] window_length_all_reg;
  reg  [           NUM_PORTS-1:0] window_rate_all_reg;

  // Configuration of the port in its pass
  reg  [               POS_W-1:0] usable_end_reg;
  reg  [               POS_W-1:0] window_words_reg;
  reg  [               POS_W-1:0] budget_reg;
  reg  [                     7:0] guard_reg;
  reg  [              RATE_W-1:0] min_grant_reg;
  reg  [          `ELD_AGE_W-1:0] age_limit_reg;
  reg  [                     1:0] window_kind_reg;
  reg  [          `ELD_ONU_W-1:0] window_onu_reg;
  reg  [               POS_W-1:0] window_length_reg;
  reg                             window_continued_reg;
  reg                             window_rate_reg;
  reg  [               POS_W-1:0] window_rest_reg;
  reg  [             INDEX_W-1:0] port_rotation_reg;
  wire [               POS_W-1:0] select_capacity;
  wire [              RATE_W-1:0] select_min_grant;
  wire [                     1:0] select_window_kind;
  wire [               POS_W-1:0] select_window_length;
  wire                            select_window_own;
  wire                            select_hold;
  // Only bit 0 of the shifted rates is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           NUM_PORTS-1:0] window_rate_shifted;
  wire [           NUM_PORTS-1:0] rest_rate_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only bit 0 of the shifted flags is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           NUM_PORTS-1:0] hold_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             FRAME_W-1:0] select_barrier;
  wire [             FRAME_W-1:0] barrier_ahead;
  reg                             barrier_reached_reg;

  // Frames mapped per port and the remainders they carry into the next frame
  reg  [           NUM_PORTS-1:0] mapped_valid_reg;
  reg  [   FRAME_W*NUM_PORTS-1:0] mapped_frame_reg;
  reg  [           NUM_PORTS-1:0] rest_valid_reg;
  reg  [         2*NUM_PORTS-1:0] rest_kind_reg;
  reg  [`ELD_ONU_W*NUM_PORTS-1:0] rest_onu_reg;
  reg  [     POS_W*NUM_PORTS-1:0] rest_length_reg;
  reg  [           NUM_PORTS-1:0] rest_rate_reg;
  reg  [             FRAME_W-1:0] next_target_reg;
  reg  [           NUM_PORTS-1:0] hold_ahead_reg;
  reg  [           NUM_PORTS-1:0] stale_ahead_reg;
  reg  [           NUM_PORTS-1:0] hold_reg;
  reg  [           NUM_PORTS-1:0] stale_reg;

  // Frames since each port last read each slot parity
  reg  [UNREAD_W*2*NUM_PORTS-1:0] unread_reg;
  wire [           NUM_PORTS-1:0] sweep;
  wire [           NUM_PORTS-1:0] gap_found;
  reg  [           NUM_PORTS-1:0] gap_all_reg;
  wire [           NUM_PORTS-1:0] record_stale_found;
  reg  [           NUM_PORTS-1:0] record_stale_all_reg;
  // Only bit 0 of the shifted flags is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           NUM_PORTS-1:0] gap_shifted;
  wire [           NUM_PORTS-1:0] record_stale_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                             gap_reg;
  reg                             record_stale_reg;

  // Hint reads of the pass
  reg                             hint_enable_reg;
  wire                            tick_hint_slot;
  wire                            hint_open;
  wire [           NUM_PORTS-1:0] hgap_all;
  // Only bit 0 of the shifted flags is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           NUM_PORTS-1:0] hgap_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                             hgap_reg;
  wire                            p1_hint_used;
  wire                            p1_hint_ignored;

  // Status
  reg  [   INDEX_W*NUM_PORTS-1:0] rotation_reg;
  reg  [                    31:0] cycles_reg;
  reg  [                    31:0] cycles_last_reg;
  reg  [                    31:0] cycles_max_reg;
  reg  [                    31:0] pass_count_reg;
  reg  [                    15:0] overrun_count_reg;
  reg                             ev_valid_reg;
  reg  [             FRAME_W-1:0] ev_frame_reg;

  // Fetch to pass 1
  wire                            rec_valid;
  wire [             INDEX_W-1:0] rec_index;
  wire [         `ELD_SLA_COOP:0] rec_sla;
  wire                            rec_sla_ue;
  wire [    `ELD_SLOT_DATA_W-1:0] rec_slot;
  wire                            rec_slot_ue;
  wire [   `ELD_STATE_DATA_W-1:0] rec_state;
  wire                            rec_state_ue;
  wire [      `ELD_HSLOT_VALID:0] rec_hint;
  wire                            rec_hint_ue;
  wire [     `ELD_ONU_DATA_W-1:0] rec_onu;
  wire                            rec_onu_ue;
  wire                            rec_run_start;
  wire                            rec_in_run;

  // Pass 1 results
  wire                            p1_scratch_we;
  wire [             INDEX_W-1:0] p1_scratch_addr;
  wire                            p1_active;
  wire                            p1_state_ue;
  wire                            p1_run_start;
  wire [             INDEX_W-1:0] p1_run;
  wire [              RATE_W-1:0] p1_pg;
  wire [              RATE_W-1:0] p1_na_demand;
  wire [              RATE_W-1:0] p1_be_demand;
  wire [       `ELD_WEIGHT_W-1:0] p1_weight;
  wire [          `ELD_ONU_W-1:0] p1_onu;
  wire [                     5:0] p1_preamble;
  wire [                     1:0] p1_delim;
  wire                            p1_rate;
  wire [          `ELD_EQD_W-1:0] p1_eqd;
  wire [       `ELD_CREDIT_W-1:0] p1_fc;
  wire [       `ELD_CREDIT_W-1:0] p1_ac;
  wire [          `ELD_OCC_W-1:0] p1_occ;
  wire [          `ELD_AGE_W-1:0] p1_age;
  wire [          `ELD_OCC_W-1:0] p1_gs;
  wire [          `ELD_OCC_W-1:0] p1_hsince;
  wire [        `ELD_SINCE_W-1:0] p1_since;
  wire [              RATE_W-1:0] p1_hw;
  wire [              RATE_W-1:0] p1_g1;
  wire [              RATE_W-1:0] p1_h1;
  wire [              RATE_W-1:0] p1_g2;
  wire [              RATE_W-1:0] p1_h2;
  wire                            p1_gr3;
  wire                            p1_reserved_we;
  wire [             INDEX_W-1:0] p1_reserved_addr;
  wire                            p1_reserved_data;
  wire                            p1_done;
  wire [               POS_W-1:0] p1_budget_left;
  wire [                     9:0] p1_alloc_count;
  wire [                     8:0] p1_burst_count;
  wire [        WEIGHT_SUM_W-1:0] p1_weight_na;
  wire [        WEIGHT_SUM_W-1:0] p1_weight_be;
  wire [        DEMAND_SUM_W-1:0] p1_demand_na;
  wire [        DEMAND_SUM_W-1:0] p1_demand_be;
  wire                            p1_short_found;
  wire [             INDEX_W-1:0] p1_short_run;

  // Shares
  wire                            share_done;
  wire                            na_all;
  wire                            be_all;
  wire [               POS_W-1:0] share_na;
  wire [               POS_W-1:0] share_be;

  // Scratch and reserved flags
  wire                            p2_scratch_re;
  wire [             INDEX_W-1:0] p2_scratch_addr;
  wire [           SCRATCH_W-1:0] scratch_wdata;
  wire [           SCRATCH_W-1:0] scratch_rdata;
  wire                            p2_active;
  wire                            p2_state_ue;
  wire                            p2_run_start;
  wire [             INDEX_W-1:0] p2_run;
  wire [              RATE_W-1:0] p2_pg;
  wire [              RATE_W-1:0] p2_na_demand;
  wire [              RATE_W-1:0] p2_be_demand;
  wire [       `ELD_WEIGHT_W-1:0] p2_weight;
  wire [          `ELD_ONU_W-1:0] p2_onu;
  wire [                     5:0] p2_preamble;
  wire [                     1:0] p2_delim;
  wire                            p2_rate;
  wire [          `ELD_EQD_W-1:0] p2_eqd;
  wire [       `ELD_CREDIT_W-1:0] p2_fc;
  wire [       `ELD_CREDIT_W-1:0] p2_ac;
  wire [          `ELD_OCC_W-1:0] p2_occ;
  wire [          `ELD_AGE_W-1:0] p2_age;
  wire [          `ELD_OCC_W-1:0] p2_gs;
  wire [          `ELD_OCC_W-1:0] p2_hsince;
  wire [        `ELD_SINCE_W-1:0] p2_since;
  wire [              RATE_W-1:0] p2_hw;
  wire [              RATE_W-1:0] p2_g1;
  wire [              RATE_W-1:0] p2_h1;
  wire [              RATE_W-1:0] p2_g2;
  wire [              RATE_W-1:0] p2_h2;
  wire                            p2_gr3;
  wire                            p2_reserved_re;
  wire [             INDEX_W-1:0] p2_reserved_addr;
  wire                            p2_reserved_data;

  // Pass 2 results
  wire                            p2_done;
  wire                            p2_refused_found;
  wire [             INDEX_W-1:0] p2_refused_run;

  assign port = port_reg[`ELD_PORT_W-1:0];

  // Judge a tick by the state in the cycle before it, when the frame core took
  // the window requests, so that a pass ending in between still counts as busy
  always @(posedge clk) begin
    if (rst) begin
      busy_at_tick_reg <= 1'b0;
    end else begin
      busy_at_tick_reg <= (state_reg != STATE_IDLE);
    end
  end

  assign pass_accept = pass_start && !busy_at_tick_reg;
  assign overrun = pass_start && busy_at_tick_reg;
  assign active_shifted = (active_reg & ~stale_reg) >> port;
  assign port_enabled = active_shifted[0];

  // Compare the frame of the next pass with the frame each port mapped last.
  // The frame core reads the flags at the tick and the pass keeps them, so a
  // request is taken exactly when the pass places it. The inputs settle a
  // whole frame before the tick, which leaves room for three stages.
  always @(posedge clk) begin
    next_target_reg <= frame_number + {{(FRAME_W - 2) {1'b0}}, map_lead} + TWO_FRAMES;
  end

  // Subtract the two halves of each distance side by side and register the low
  // half's borrow instead of rippling it on. The flags are then decided from the
  // three parts, so the flags still trail the inputs by three stages.
  genvar ahead_port;
  generate
    for (ahead_port = 0; ahead_port < NUM_PORTS; ahead_port = ahead_port + 1) begin : g_ahead
      wire [FRAME_W-1:0] mapped = mapped_frame_reg[ahead_port*FRAME_W+:FRAME_W];
      reg [FRAME_LOW_W-1:0] distance_low_reg;
      reg borrow_reg;
      reg [FRAME_HIGH_W-1:0] distance_high_reg;
      wire high_clear;
      wire distance_zero;
      wire distance_one;
      wire distance_negative;

      // Subtract the halves
      always @(posedge clk) begin
        {borrow_reg, distance_low_reg} <= {1'b0, next_target_reg[FRAME_LOW_W-1:0]} - {1'b0, mapped[FRAME_LOW_W-1:0]};
        distance_high_reg <= next_target_reg[FRAME_W-1:FRAME_LOW_W] - mapped[FRAME_W-1:FRAME_LOW_W];
      end

      // The full high half is zero when the partial one equals the borrow, and
      // its sign flips when the borrow runs through every bit below the sign.
      assign high_clear = (distance_high_reg == {{(FRAME_HIGH_W - 1) {1'b0}}, borrow_reg});
      assign distance_zero = high_clear && (distance_low_reg == {FRAME_LOW_W{1'b0}});
      assign distance_one = high_clear && (distance_low_reg == ONE_FRAME[FRAME_LOW_W-1:0]);
      assign distance_negative = distance_high_reg[FRAME_HIGH_W-1]
          ^ (borrow_reg && (distance_high_reg[FRAME_HIGH_W-2:0] == {(FRAME_HIGH_W - 1) {1'b0}}));

      always @(posedge clk) begin
        if (rst) begin
          hold_ahead_reg[ahead_port]  <= 1'b0;
          stale_ahead_reg[ahead_port] <= 1'b0;
        end else begin
          hold_ahead_reg[ahead_port] <= rest_valid_reg[ahead_port] && distance_one;
          stale_ahead_reg[ahead_port] <= mapped_valid_reg[ahead_port] && (distance_zero || distance_negative);
        end
      end
    end
  endgenerate

  assign port_hold  = hold_ahead_reg;
  assign port_stale = stale_ahead_reg;

  // Take the configuration at the tick
  always @(posedge clk) begin
    if (rst) begin
      hold_reg  <= {NUM_PORTS{1'b0}};
      stale_reg <= {NUM_PORTS{1'b0}};
    end else if (pass_accept) begin
      hold_reg  <= hold_ahead_reg;
      stale_reg <= stale_ahead_reg;
    end
  end

  // Count the frames since each port's last pass of each slot parity. A pass
  // that finds its parity unread for 254 frames may see a stamp from 256 frames
  // before, so it takes no report as fresh. With both parities unread for 254
  // frames the port has run no pass in that time, and a stamp in its state
  // records may have wrapped. The count restarts at the tick, for every port
  // that the pass will visit.
  assign sweep = port_active & ~stale_ahead_reg;

  genvar unread_port;
  generate
    for (unread_port = 0; unread_port < NUM_PORTS; unread_port = unread_port + 1) begin : g_unread
      wire [UNREAD_W-1:0] count_even = unread_reg[(2*unread_port)*UNREAD_W+:UNREAD_W];
      wire [UNREAD_W-1:0] count_odd = unread_reg[(2*unread_port+1)*UNREAD_W+:UNREAD_W];
      wire full_even;
      wire full_odd;
      wire read_odd;
      wire swept_even;
      wire swept_odd;

      // Compare each count with the tick counted, and take the parity that
      // pass F reads, (F - 1) mod 2
      assign full_even = (count_even == GAP_FRAMES) || (frame_tick && (count_even == GAP_FRAMES_BEFORE));
      assign full_odd = (count_odd == GAP_FRAMES) || (frame_tick && (count_odd == GAP_FRAMES_BEFORE));
      assign read_odd = !frame_number[0];
      assign gap_found[unread_port] = read_odd ? full_odd : full_even;
      assign record_stale_found[unread_port] = full_even && full_odd;
      assign swept_even = pass_accept && sweep[unread_port] && !read_odd;
      assign swept_odd = pass_accept && sweep[unread_port] && read_odd;

      always @(posedge clk) begin
        if (rst) begin
          unread_reg[(2*unread_port)*UNREAD_W+:UNREAD_W]   <= {UNREAD_W{1'b0}};
          unread_reg[(2*unread_port+1)*UNREAD_W+:UNREAD_W] <= {UNREAD_W{1'b0}};
        end else begin
          if (swept_even) begin
            unread_reg[(2*unread_port)*UNREAD_W+:UNREAD_W] <= {UNREAD_W{1'b0}};
          end else if (frame_tick && (count_even != GAP_FRAMES)) begin
            unread_reg[(2*unread_port)*UNREAD_W+:UNREAD_W] <= count_even + 1'b1;
          end
          if (swept_odd) begin
            unread_reg[(2*unread_port+1)*UNREAD_W+:UNREAD_W] <= {UNREAD_W{1'b0}};
          end else if (frame_tick && (count_odd != GAP_FRAMES)) begin
            unread_reg[(2*unread_port+1)*UNREAD_W+:UNREAD_W] <= count_odd + 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      gap_all_reg <= {NUM_PORTS{1'b0}};
      record_stale_all_reg <= {NUM_PORTS{1'b0}};
    end else if (pass_accept) begin
      gap_all_reg <= gap_found;
      record_stale_all_reg <= record_stale_found;
    end
  end

  assign gap_shifted = gap_all_reg >> port;
  assign record_stale_shifted = record_stale_all_reg >> port;

  // Pass F reads the hint slots of its map frame's parity, (F + 1 + LEAD) mod 2,
  // when its tick advances the hint frame. The pass of a tick that leaves the
  // hint frame alone reads no hint slot.
  assign tick_hint_slot = frame_number[0] ^ map_lead[0] ^ 1'b1;
  assign hgap_shifted = hgap_all >> port;

  always @(posedge clk) begin
    if (rst) begin
      hint_enable_reg <= 1'b0;
    end else if (pass_accept) begin
      hint_enable_reg <= hint_pass_enable;
    end
  end

  eld_dba_hint #(
      .NUM_PORTS(NUM_PORTS),
      .USED_W   (USED_W)
  ) u_hint (
      .clk               (clk),
      .rst               (rst),
      .frame_tick        (frame_tick),
      .tick_slot         (tick_hint_slot),
      .pass_accept       (pass_accept),
      .tick_enable       (hint_pass_enable),
      .sweep             (sweep),
      .pass_running      (pass_hint_active),
      .pass_end          (state_reg == STATE_FINISH),
      .pass_slot         (map_frame_number_reg[0]),
      .hint_write_pending(hint_write_pending),
      .hint_used         (p1_hint_used),
      .hint_ignored      (p1_hint_ignored),
      .hint_open         (hint_open),
      .hgap_all          (hgap_all),
      .hint_used_last    (hint_used_last),
      .hint_used_total   (hint_used_total),
      .hint_ignored_count(hint_ignored)
  );

  always @(posedge clk) begin
    if (pass_accept) begin
      frame_reg <= frame_number;
      map_frame_number_reg <= frame_number + {{(FRAME_W - 2) {1'b0}}, map_lead} + 1'b1;
      lead_reg <= map_lead;
      quiet_reg <= quiet_words;
      quiet_start_reg <= FRAME_WORDS - quiet_words;
      active_reg <= port_active;
      capacity_reg <= port_capacity;
      guard_all_reg <= port_guard;
      min_grant_all_reg <= port_min_grant;
      age_limit_all_reg <= port_age_limit;
      window_kind_all_reg <= window_kind;
      window_onu_all_reg <= window_onu;
      window_length_all_reg <= window_length;
      window_rate_all_reg <= window_rate;
    end
  end

  // Select the port's settings
  assign select_capacity = capacity_reg[port*POS_W+:POS_W];
  assign select_min_grant = min_grant_all_reg[port*RATE_W+:RATE_W];
  assign select_window_kind = window_kind_all_reg[port*2+:2];
  assign select_window_length = window_length_all_reg[port*POS_W+:POS_W];
  assign hold_shifted = hold_reg >> port;
  assign select_hold = hold_shifted[0];
  assign window_rate_shifted = window_rate_all_reg >> port;
  assign rest_rate_shifted = rest_rate_reg >> port;
  assign select_window_own = ((select_window_kind == `ELD_WIN_DISCOVERY) || (select_window_kind == `ELD_WIN_RANGING))
      && (select_window_length >= WINDOW_MIN);
  assign select_barrier = barrier_frame[port*FRAME_W+:FRAME_W];

  always @(posedge clk) begin
    if (state_reg == STATE_SELECT) begin
      usable_end_reg <= (select_capacity < quiet_start_reg) ? select_capacity : quiet_start_reg;
      guard_reg <= guard_all_reg[port*8+:8];
      min_grant_reg <= (select_min_grant < MIN_GRANT_FLOOR) ? MIN_GRANT_FLOOR : select_min_grant;
      age_limit_reg <= age_limit_all_reg[port*`ELD_AGE_W+:`ELD_AGE_W];
      gap_reg <= gap_shifted[0];
      record_stale_reg <= record_stale_shifted[0];
      hgap_reg <= hgap_shifted[0];
      port_rotation_reg <= rotation_reg[port*INDEX_W+:INDEX_W];

      // Place the remainder carried from the frame before, the port's own window, or none
      if (select_hold) begin
        window_words_reg <= rest_length_reg[port*POS_W+:POS_W];
        window_kind_reg <= rest_kind_reg[port*2+:2];
        window_onu_reg <= rest_onu_reg[port*`ELD_ONU_W+:`ELD_ONU_W];
        window_length_reg <= rest_length_reg[port*POS_W+:POS_W];
        window_continued_reg <= 1'b1;
        window_rate_reg <= rest_rate_shifted[0];
      end else if (select_window_own) begin
        window_words_reg <= select_window_length;
        window_kind_reg <= select_window_kind;
        window_onu_reg <= window_onu_all_reg[port*`ELD_ONU_W+:`ELD_ONU_W];
        window_length_reg <= select_window_length;
        window_continued_reg <= 1'b0;
        window_rate_reg <= window_rate_shifted[0];
      end else begin
        window_words_reg <= {POS_W{1'b0}};
        window_kind_reg <= `ELD_WIN_QUIET;
        window_onu_reg <= {`ELD_ONU_W{1'b0}};
        window_length_reg <= {POS_W{1'b0}};
        window_continued_reg <= 1'b0;
        window_rate_reg <= `ELD_RATE_10G;
      end
    end
    if (state_reg == STATE_PREPARE) begin
      budget_reg <= (usable_end_reg > window_words_reg) ? usable_end_reg - window_words_reg : {POS_W{1'b0}};
      window_rest_reg <= window_length_reg - FRAME_WORDS;
    end
  end

  // Record the mapped frame, and a remainder when an own window outlasts it
  // and its map is sent
  genvar mapped_port;
  generate
    for (mapped_port = 0; mapped_port < NUM_PORTS; mapped_port = mapped_port + 1) begin : g_mapped
      localparam [`ELD_PORT_W-1:0] PORT_ID = mapped_port;

      always @(posedge clk) begin
        if (rst) begin
          mapped_valid_reg[mapped_port] <= 1'b0;
          rest_valid_reg[mapped_port]   <= 1'b0;
        end else if ((state_reg == STATE_FRAME) && map_frame_ready && (port == PORT_ID)) begin
          mapped_valid_reg[mapped_port] <= 1'b1;
          rest_valid_reg[mapped_port] <= (window_kind_reg != `ELD_WIN_QUIET) && !window_continued_reg
              && (window_length_reg > FRAME_WORDS) && !map_frame_withhold;
        end
      end

      always @(posedge clk) begin
        if ((state_reg == STATE_FRAME) && map_frame_ready && (port == PORT_ID)) begin
          rest_rate_reg[mapped_port] <= window_rate_reg;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if ((state_reg == STATE_FRAME) && map_frame_ready) begin
      mapped_frame_reg[port*FRAME_W+:FRAME_W] <= map_frame_number_reg;
      rest_kind_reg[port*2+:2] <= window_kind_reg;
      rest_onu_reg[port*`ELD_ONU_W+:`ELD_ONU_W] <= window_onu_reg;
      rest_length_reg[port*POS_W+:POS_W] <= window_rest_reg;
    end
  end

  // Step through the enabled ports
  // Start at the port's boundary of the pass's frame or of any later one, since
  // a boundary that a line reset cut away never comes. The comparison is
  // registered, and the port is settled from the prepare cycle on.
  assign barrier_ahead = select_barrier - frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      barrier_reached_reg <= 1'b0;
    end else begin
      barrier_reached_reg <= !barrier_ahead[FRAME_W-1];
    end
  end

  assign pass1_start = (state_reg == STATE_BARRIER) && barrier_reached_reg;
  assign share_start = (state_reg == STATE_PASS1) && p1_done;
  assign pass2_start = (state_reg == STATE_FRAME) && map_frame_ready;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
      port_reg <= {PORT_COUNT_W{1'b0}};
      withheld_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (pass_accept) begin
            port_reg  <= {PORT_COUNT_W{1'b0}};
            state_reg <= STATE_SELECT;
          end
        end
        STATE_SELECT: begin
          if (port_reg == PORT_COUNT) begin
            state_reg <= STATE_FINISH;
          end else if (!port_enabled) begin
            port_reg <= port_reg + 1'b1;
          end else begin
            state_reg <= STATE_PREPARE;
          end
        end
        STATE_PREPARE: begin
          state_reg <= STATE_BARRIER;
        end
        STATE_BARRIER: begin
          if (pass1_start) begin
            state_reg <= STATE_PASS1;
          end
        end
        STATE_PASS1: begin
          if (share_start) begin
            state_reg <= STATE_SHARE;
          end
        end
        STATE_SHARE: begin
          if (share_done) begin
            state_reg <= STATE_FRAME;
          end
        end
        STATE_FRAME: begin
          if (map_frame_ready) begin
            withheld_reg <= map_frame_withhold;
            state_reg <= STATE_PASS2;
          end
        end
        STATE_PASS2: begin
          if (p2_done) begin
            port_reg  <= port_reg + 1'b1;
            state_reg <= STATE_SELECT;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Move the rotation point after pass 2
  always @(posedge clk) begin
    if (rst) begin
      rotation_reg <= {(INDEX_W * NUM_PORTS) {1'b0}};
    end else if ((state_reg == STATE_PASS2) && p2_done) begin
      if (p1_short_found) begin
        rotation_reg[port*INDEX_W+:INDEX_W] <= p1_short_run;
      end else if (p2_refused_found) begin
        rotation_reg[port*INDEX_W+:INDEX_W] <= p2_refused_run;
      end
    end
  end

  // Count passes, cycles and overruns
  always @(posedge clk) begin
    if (rst) begin
      cycles_reg <= 32'd0;
      cycles_last_reg <= 32'd0;
      cycles_max_reg <= 32'd0;
      pass_count_reg <= 32'd0;
      overrun_count_reg <= 16'd0;
    end else begin
      if (state_reg == STATE_IDLE) begin
        cycles_reg <= 32'd1;
      end else begin
        cycles_reg <= cycles_reg + 32'd1;
      end
      if (pass_accept) begin
        pass_count_reg <= pass_count_reg + 32'd1;
      end
      if (overrun) begin
        overrun_count_reg <= overrun_count_reg + 16'd1;
      end
      if (state_reg == STATE_FINISH) begin
        cycles_last_reg <= cycles_reg;
        if (cycles_reg > cycles_max_reg) begin
          cycles_max_reg <= cycles_reg;
        end
      end
    end
  end

  // Report an overrun, keeping one event while the record unit is busy
  always @(posedge clk) begin
    if (rst) begin
      ev_valid_reg <= 1'b0;
    end else if (overrun && (!ev_valid_reg || ev_ready)) begin
      ev_valid_reg <= 1'b1;
    end else if (ev_ready) begin
      ev_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (overrun && (!ev_valid_reg || ev_ready)) begin
      ev_frame_reg <= frame_number;
    end
  end

  eld_dba_fetch #(
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .INDEX_W        (INDEX_W)
  ) u_fetch (
      .clk            (clk),
      .rst            (rst),
      .start          (pass1_start),
      .rotation       (port_rotation_reg),
      .hint_enable    (hint_enable_reg),
      .hint_open      (hint_open),
      .sla_rd_valid   (sla_rd_valid),
      .sla_rd_ready   (sla_rd_ready),
      .sla_rd_index   (sla_rd_index),
      .sla_rsp_valid  (sla_rsp_valid),
      .sla_rsp_data   (sla_rsp_data),
      .sla_rsp_ue     (sla_rsp_ue),
      .rpt_rd_valid   (rpt_rd_valid),
      .rpt_rd_ready   (rpt_rd_ready),
      .rpt_rd_index   (rpt_rd_index),
      .rpt_rsp_valid  (rpt_rsp_valid),
      .rpt_rsp_data   (rpt_rsp_data),
      .rpt_rsp_ue     (rpt_rsp_ue),
      .state_rd_valid (state_rd_valid),
      .state_rd_ready (state_rd_ready),
      .state_rd_index (state_rd_index),
      .state_rsp_valid(state_rsp_valid),
      .state_rsp_data (state_rsp_data),
      .state_rsp_ue   (state_rsp_ue),
      .onu_rd_valid   (onu_rd_valid),
      .onu_rd_ready   (onu_rd_ready),
      .onu_rd_index   (onu_rd_index),
      .onu_rsp_valid  (onu_rsp_valid),
      .onu_rsp_data   (onu_rsp_data),
      .onu_rsp_ue     (onu_rsp_ue),
      .hint_rd_valid  (hint_rd_valid),
      .hint_rd_ready  (hint_rd_ready),
      .hint_rd_index  (hint_rd_index),
      .hint_rsp_valid (hint_rsp_valid),
      .hint_rsp_data  (hint_rsp_data),
      .hint_rsp_ue    (hint_rsp_ue),
      .rec_valid      (rec_valid),
      .rec_index      (rec_index),
      .rec_sla        (rec_sla),
      .rec_sla_ue     (rec_sla_ue),
      .rec_slot       (rec_slot),
      .rec_slot_ue    (rec_slot_ue),
      .rec_state      (rec_state),
      .rec_state_ue   (rec_state_ue),
      .rec_hint       (rec_hint),
      .rec_hint_ue    (rec_hint_ue),
      .rec_onu        (rec_onu),
      .rec_onu_ue     (rec_onu_ue),
      .rec_run_start  (rec_run_start),
      .rec_in_run     (rec_in_run)
  );

  eld_dba_pass1 #(
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .INDEX_W        (INDEX_W),
      .WEIGHT_SUM_W   (WEIGHT_SUM_W),
      .DEMAND_SUM_W   (DEMAND_SUM_W)
  ) u_pass1 (
      .clk            (clk),
      .rst            (rst),
      .start          (pass1_start),
      .prev_stamp     (frame_reg[`ELD_STAMP_W-1:0] - 1'b1),
      .gap            (gap_reg),
      .stale          (record_stale_reg),
      .map_stamp      (map_frame_number_reg[`ELD_STAMP_W-1:0]),
      .lead           (lead_reg),
      .hgap           (hgap_reg),
      .age_limit      (age_limit_reg),
      .min_grant      (min_grant_reg),
      .guard          (guard_reg),
      .budget         (budget_reg),
      .rec_valid      (rec_valid),
      .rec_index      (rec_index),
      .rec_sla        (rec_sla),
      .rec_sla_ue     (rec_sla_ue),
      .rec_slot       (rec_slot),
      .rec_slot_ue    (rec_slot_ue),
      .rec_state      (rec_state),
      .rec_state_ue   (rec_state_ue),
      .rec_hint       (rec_hint),
      .rec_hint_ue    (rec_hint_ue),
      .rec_onu        (rec_onu),
      .rec_onu_ue     (rec_onu_ue),
      .rec_run_start  (rec_run_start),
      .rec_in_run     (rec_in_run),
      .scratch_we     (p1_scratch_we),
      .scratch_addr   (p1_scratch_addr),
      .sc_active      (p1_active),
      .sc_state_ue    (p1_state_ue),
      .sc_run_start   (p1_run_start),
      .sc_run         (p1_run),
      .sc_pg          (p1_pg),
      .sc_na_demand   (p1_na_demand),
      .sc_be_demand   (p1_be_demand),
      .sc_weight      (p1_weight),
      .sc_onu         (p1_onu),
      .sc_preamble    (p1_preamble),
      .sc_delim       (p1_delim),
      .sc_rate        (p1_rate),
      .sc_eqd         (p1_eqd),
      .sc_fc          (p1_fc),
      .sc_ac          (p1_ac),
      .sc_occ         (p1_occ),
      .sc_age         (p1_age),
      .sc_gs          (p1_gs),
      .sc_hsince      (p1_hsince),
      .sc_since       (p1_since),
      .sc_hw          (p1_hw),
      .sc_g1          (p1_g1),
      .sc_h1          (p1_h1),
      .sc_g2          (p1_g2),
      .sc_h2          (p1_h2),
      .sc_gr3         (p1_gr3),
      .reserved_we    (p1_reserved_we),
      .reserved_addr  (p1_reserved_addr),
      .reserved_data  (p1_reserved_data),
      .hint_used      (p1_hint_used),
      .hint_ignored   (p1_hint_ignored),
      .done           (p1_done),
      .budget_left    (p1_budget_left),
      .alloc_count    (p1_alloc_count),
      .burst_count    (p1_burst_count),
      .weight_na      (p1_weight_na),
      .weight_be      (p1_weight_be),
      .demand_na      (p1_demand_na),
      .demand_be      (p1_demand_be),
      .short_found    (p1_short_found),
      .short_run_index(p1_short_run)
  );

  eld_dba_share #(
      .WEIGHT_SUM_W(WEIGHT_SUM_W),
      .DEMAND_SUM_W(DEMAND_SUM_W)
  ) u_share (
      .clk        (clk),
      .rst        (rst),
      .start      (share_start),
      .budget_left(p1_budget_left),
      .weight_na  (p1_weight_na),
      .weight_be  (p1_weight_be),
      .demand_na  (p1_demand_na),
      .demand_be  (p1_demand_be),
      .done       (share_done),
      .na_all     (na_all),
      .be_all     (be_all),
      .share_na   (share_na),
      .share_be   (share_be)
  );

  // Scratch between the passes
  assign scratch_wdata = {
    p1_active,
    p1_state_ue,
    p1_run_start,
    p1_run,
    p1_pg,
    p1_na_demand,
    p1_be_demand,
    p1_weight,
    p1_onu,
    p1_preamble,
    p1_delim,
    p1_rate,
    p1_eqd,
    p1_fc,
    p1_ac,
    p1_occ,
    p1_age,
    p1_gs,
    p1_hsince,
    p1_since,
    p1_hw,
    p1_g1,
    p1_h1,
    p1_g2,
    p1_h2,
    p1_gr3
  };

  assign {
    p2_active,
    p2_state_ue,
    p2_run_start,
    p2_run,
    p2_pg,
    p2_na_demand,
    p2_be_demand,
    p2_weight,
    p2_onu,
    p2_preamble,
    p2_delim,
    p2_rate,
    p2_eqd,
    p2_fc,
    p2_ac,
    p2_occ,
    p2_age,
    p2_gs,
    p2_hsince,
    p2_since,
    p2_hw,
    p2_g1,
    p2_h1,
    p2_g2,
    p2_h2,
    p2_gr3
  } = scratch_rdata;

  eld_ram_1rw #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(SCRATCH_W)
  ) u_scratch (
      .clk  (clk),
      .en   (p1_scratch_we || p2_scratch_re),
      .we   (p1_scratch_we),
      .addr (p1_scratch_we ? p1_scratch_addr : p2_scratch_addr),
      .wdata(scratch_wdata),
      .rdata(scratch_rdata)
  );

  eld_ram_1r1w #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(1)
  ) u_reserved (
      .clk    (clk),
      .wr_en  (p1_reserved_we),
      .wr_addr(p1_reserved_addr),
      .wr_data(p1_reserved_data),
      .rd_en  (p2_reserved_re),
      .rd_addr(p2_reserved_addr),
      .rd_data(p2_reserved_data)
  );

  eld_dba_pass2 #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .INDEX_W        (INDEX_W)
  ) u_pass2 (
      .clk              (clk),
      .rst              (rst),
      .start            (pass2_start),
      .withheld         (withheld_reg),
      .map_stamp        (map_frame_number_reg[`ELD_STAMP_W-1:0]),
      .rotation         (port_rotation_reg),
      .min_grant        (min_grant_reg),
      .guard            (guard_reg),
      .budget           (p1_budget_left),
      .alloc_count      (p1_alloc_count),
      .burst_count      (p1_burst_count),
      .na_all           (na_all),
      .be_all           (be_all),
      .share_na         (share_na),
      .share_be         (share_be),
      .scratch_re       (p2_scratch_re),
      .scratch_addr     (p2_scratch_addr),
      .sc_active        (p2_active),
      .sc_state_ue      (p2_state_ue),
      .sc_run_start     (p2_run_start),
      .sc_run           (p2_run),
      .sc_pg            (p2_pg),
      .sc_na_demand     (p2_na_demand),
      .sc_be_demand     (p2_be_demand),
      .sc_weight        (p2_weight),
      .sc_onu           (p2_onu),
      .sc_preamble      (p2_preamble),
      .sc_delim         (p2_delim),
      .sc_rate          (p2_rate),
      .sc_eqd           (p2_eqd),
      .sc_fc            (p2_fc),
      .sc_ac            (p2_ac),
      .sc_occ           (p2_occ),
      .sc_age           (p2_age),
      .sc_gs            (p2_gs),
      .sc_hsince        (p2_hsince),
      .sc_since         (p2_since),
      .sc_hw            (p2_hw),
      .sc_g1            (p2_g1),
      .sc_h1            (p2_h1),
      .sc_g2            (p2_g2),
      .sc_h2            (p2_h2),
      .sc_gr3           (p2_gr3),
      .reserved_re      (p2_reserved_re),
      .reserved_addr    (p2_reserved_addr),
      .reserved_data    (p2_reserved_data),
      .grant_valid      (map_grant_valid),
      .grant_ready      (map_grant_ready),
      .grant_alloc      (map_grant_alloc),
      .grant_onu        (map_grant_onu),
      .grant_len        (map_grant_len),
      .grant_preamble   (map_grant_preamble),
      .grant_delim      (map_grant_delim),
      .grant_rate       (map_grant_rate),
      .grant_eqd        (map_grant_eqd),
      .grant_last       (map_grant_last),
      .state_wr_valid   (state_wr_valid),
      .state_wr_ready   (state_wr_ready),
      .state_wr_index   (state_wr_index),
      .state_wr_data    (state_wr_data),
      .done             (p2_done),
      .refused_found    (p2_refused_found),
      .refused_run_index(p2_refused_run)
  );

  // Table ports of the current port
  assign sla_rd_port = port;
  assign rpt_rd_port = port;
  assign rpt_rd_slot = !frame_reg[0];
  assign state_rd_port = port;
  assign state_wr_port = port;
  assign onu_rd_port = port;
  assign hint_rd_port = port;
  assign hint_rd_slot = map_frame_number_reg[0];
  assign pass_hint_slot = map_frame_number_reg[0];
  assign pass_hint_active = pass_running && hint_enable_reg;

  // Map frame start
  assign map_frame_valid = (state_reg == STATE_FRAME);
  assign map_frame_port = port;
  assign map_frame_number = map_frame_number_reg;
  assign map_frame_lead = lead_reg;
  assign map_frame_window_kind = window_kind_reg;
  assign map_frame_window_onu = window_onu_reg;
  assign map_frame_window_length = window_length_reg;
  assign map_frame_window_continued = window_continued_reg;
  assign map_frame_window_rate = window_rate_reg;
  assign map_frame_usable_end = usable_end_reg;
  assign map_frame_quiet_start = quiet_start_reg;
  assign map_frame_quiet_length = quiet_reg;
  assign map_frame_guard = guard_reg;

  // Status and error event
  assign pass_running = (state_reg != STATE_IDLE);
  assign pass_cycles_last = cycles_last_reg;
  assign pass_cycles_max = cycles_max_reg;
  assign pass_count = pass_count_reg;
  assign overrun_count = overrun_count_reg;

  genvar port_index;
  generate
    for (port_index = 0; port_index < NUM_PORTS; port_index = port_index + 1) begin : g_rotation
      assign rotation[port_index*`ELD_ALLOC_W+:`ELD_ALLOC_W] = {
        {(`ELD_ALLOC_W - INDEX_W) {1'b0}}, rotation_reg[port_index*INDEX_W+:INDEX_W]
      };
    end
  endgenerate

  assign ev_valid = ev_valid_reg;
  assign ev_record = 4'd0;
  assign ev_sev = `ELD_SEV_UE;
  assign ev_ierr = `ELD_IERR_PASS_OVERRUN;
  assign ev_addr = {{(64 - FRAME_W) {1'b0}}, ev_frame_reg};
  assign ev_covered = 1'b0;

endmodule
