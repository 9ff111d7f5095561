// Checkers for the DBA engine

`include "eld_defs.vh"

module eld_dba_checker #(
    parameter int NUM_PORTS       = 8,
    parameter int ALLOCS_PER_PORT = 1024,
    parameter int INDEX_W         = $clog2(ALLOCS_PER_PORT),
    parameter int PASS_BOUND      = 48000
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         frame_tick,
    input logic                         pass_start,
    input logic                         pass_running,
    input logic [     `ELD_FRAME_W-1:0] frame_number,
    input logic [                  1:0] map_lead,
    input logic [        NUM_PORTS-1:0] port_active,
    input logic [        NUM_PORTS-1:0] port_stale,
    // Table requests
    input logic                         sla_rd_valid,
    input logic                         sla_rd_ready,
    input logic [      `ELD_PORT_W-1:0] sla_rd_port,
    input logic [     `ELD_ALLOC_W-1:0] sla_rd_index,
    input logic                         rpt_rd_valid,
    input logic                         rpt_rd_ready,
    input logic [      `ELD_PORT_W-1:0] rpt_rd_port,
    input logic [     `ELD_ALLOC_W-1:0] rpt_rd_index,
    input logic                         rpt_rd_slot,
    input logic                         state_rd_valid,
    input logic                         state_rd_ready,
    input logic [      `ELD_PORT_W-1:0] state_rd_port,
    input logic [     `ELD_ALLOC_W-1:0] state_rd_index,
    input logic                         state_wr_valid,
    input logic                         state_wr_ready,
    input logic [      `ELD_PORT_W-1:0] state_wr_port,
    input logic [     `ELD_ALLOC_W-1:0] state_wr_index,
    input logic [`ELD_STATE_DATA_W-1:0] state_wr_data,
    input logic                         onu_rd_valid,
    input logic                         onu_rd_ready,
    input logic [      `ELD_PORT_W-1:0] onu_rd_port,
    input logic [       `ELD_ONU_W-1:0] onu_rd_index,
    input logic                         hint_rd_valid,
    input logic                         hint_rd_ready,
    input logic [      `ELD_PORT_W-1:0] hint_rd_port,
    input logic [     `ELD_ALLOC_W-1:0] hint_rd_index,
    input logic                         hint_rd_slot,
    input logic [                  1:0] hint_write_pending,
    input logic                         hint_pass_enable,
    input logic                         pass_hint_slot,
    input logic                         pass_hint_active,
    // Hint counters
    input logic [                 31:0] hint_used_last,
    input logic [                 31:0] hint_used_total,
    input logic [                 31:0] hint_ignored,
    // Map builder
    input logic                         map_frame_valid,
    input logic                         map_frame_ready,
    input logic [      `ELD_PORT_W-1:0] map_frame_port,
    input logic [     `ELD_FRAME_W-1:0] map_frame_number,
    input logic [       `ELD_POS_W-1:0] map_frame_usable_end,
    input logic [       `ELD_POS_W-1:0] map_frame_window_length,
    input logic [                  1:0] map_frame_window_kind,
    input logic [                  7:0] map_frame_guard,
    input logic                         map_grant_valid,
    input logic                         map_grant_ready,
    input logic [     `ELD_ALLOC_W-1:0] map_grant_alloc,
    input logic [       `ELD_ONU_W-1:0] map_grant_onu,
    input logic [      `ELD_RATE_W-1:0] map_grant_len,
    input logic [                  5:0] map_grant_preamble,
    input logic [                  1:0] map_grant_delim,
    input logic                         map_grant_rate,
    input logic [       `ELD_EQD_W-1:0] map_grant_eqd,
    input logic                         map_grant_last,
    // Error event
    input logic                         ev_valid,
    input logic                         ev_ready,
    input logic [                 63:0] ev_addr,
    // Internal
    input logic [          INDEX_W-1:0] port_rotation,
    input logic [       `ELD_POS_W-1:0] budget,
    input logic                         gap,
    input logic                         stale,
    input logic                         hgap,
    input logic                         pass1_start,
    input logic                         pass1_end
);

  localparam int MAX_ALLOCS = `ELD_MAX_ALLOCS_FRAME;
  localparam int MAX_BURSTS = `ELD_MAX_BURSTS_FRAME;

  logic                      frame_fire;
  logic                      grant_fire;
  logic                      in_frame;
  logic                      first_grant;
  logic   [     INDEX_W-1:0] grant_position;
  logic   [     INDEX_W-1:0] last_position;
  logic   [  `ELD_ONU_W-1:0] last_onu;
  logic                      last_rate;
  logic                      grant_opens;
  int                        grant_report;
  int                        grants;
  int                        bursts;
  int                        cursor;
  int                        grant_bursts;
  int                        grant_cursor;
  int                        window;
  int                        pass_cycles;
  logic                      running_before;
  logic                      accepted;
  longint                    ticks;
  longint                    ticks_now;
  longint                    last_read          [NUM_PORTS][2];
  logic   [   NUM_PORTS-1:0] gap_expected;
  logic   [   NUM_PORTS-1:0] stale_expected;
  logic   [`ELD_FRAME_W-1:0] pass_frame;
  logic   [`ELD_FRAME_W-1:0] tick_map_frame;
  logic   [`ELD_FRAME_W-1:0] pass_map_frame;
  longint                    last_hint_read     [NUM_PORTS][2];
  logic   [   NUM_PORTS-1:0] hgap_expected;
  logic                      hint_enabled;
  logic                      pending_clear_seen;
  logic                      pending_clear_now;
  int                        hint_reads;
  logic                      in_pass1;

  assign frame_fire = map_frame_valid && map_frame_ready;
  assign grant_fire = map_grant_valid && map_grant_ready;
  assign grant_position = INDEX_W'(map_grant_alloc) - port_rotation;
  assign window = ((map_frame_window_kind == `ELD_WIN_DISCOVERY) || (map_frame_window_kind == `ELD_WIN_RANGING))
      ? int'(map_frame_window_length) : 0;

  // Lay the grants out as the map builder does
  assign grant_opens = first_grant || (map_grant_onu != last_onu) || (map_grant_rate != last_rate);
  assign grant_report = map_grant_rate ? `ELD_REPORT_WORDS_25G : `ELD_REPORT_WORDS;
  assign grant_bursts = bursts + (grant_opens ? 1 : 0);
  assign grant_cursor = cursor + (grant_opens
      ? int'(map_frame_guard) + int'(map_grant_preamble) + int'(map_grant_delim) + 1 : 0)
      + grant_report + int'(map_grant_len);

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
      first_grant <= 1'b1;
      grants <= 0;
      bursts <= 0;
      cursor <= 0;
    end else begin
      if (frame_fire) begin
        in_frame <= 1'b1;
        first_grant <= 1'b1;
        grants <= 0;
        bursts <= 0;
        cursor <= 0;
      end else if (grant_fire && map_grant_last) begin
        in_frame <= 1'b0;
      end
      if (grant_fire && (map_grant_len != '0)) begin
        first_grant <= 1'b0;
        last_position <= grant_position;
        last_onu <= map_grant_onu;
        last_rate <= map_grant_rate;
        grants <= grants + 1;
        bursts <= grant_bursts;
        cursor <= grant_cursor;
      end
    end
  end

  // Handshakes hold until taken
  a_sla_rd_hold :
  assert property (@(posedge clk) disable iff (rst)
      sla_rd_valid && !sla_rd_ready |=> sla_rd_valid && $stable(
      sla_rd_index
  ) && $stable(
      sla_rd_port
  ));
  a_rpt_rd_hold :
  assert property (@(posedge clk) disable iff (rst)
      rpt_rd_valid && !rpt_rd_ready |=> rpt_rd_valid && $stable(
      rpt_rd_index
  ) && $stable(
      rpt_rd_port
  ) && $stable(
      rpt_rd_slot
  ));
  a_state_rd_hold :
  assert property (@(posedge clk) disable iff (rst)
      state_rd_valid && !state_rd_ready |=> state_rd_valid && $stable(
      state_rd_index
  ) && $stable(
      state_rd_port
  ));
  a_hint_rd_hold :
  assert property (@(posedge clk) disable iff (rst)
      hint_rd_valid && !hint_rd_ready |=> hint_rd_valid && $stable(
      hint_rd_index
  ) && $stable(
      hint_rd_port
  ) && $stable(
      hint_rd_slot
  ));
  a_onu_rd_hold :
  assert property (@(posedge clk) disable iff (rst)
      onu_rd_valid && !onu_rd_ready |=> onu_rd_valid && $stable(
      onu_rd_index
  ) && $stable(
      onu_rd_port
  ));
  a_state_wr_hold :
  assert property (@(posedge clk) disable iff (rst)
      state_wr_valid && !state_wr_ready |=> state_wr_valid && $stable(
      state_wr_index
  ) && $stable(
      state_wr_port
  ) && $stable(
      state_wr_data
  ));
  a_map_frame_hold :
  assert property (@(posedge clk) disable iff (rst)
      map_frame_valid && !map_frame_ready |=> map_frame_valid && $stable(
      map_frame_port
  ) && $stable(
      map_frame_number
  ) && $stable(
      map_frame_usable_end
  ));
  a_map_grant_hold :
  assert property (@(posedge clk) disable iff (rst)
      map_grant_valid && !map_grant_ready |=> map_grant_valid && $stable(
      map_grant_alloc
  ) && $stable(
      map_grant_len
  ) && $stable(
      map_grant_onu
  ) && $stable(
      map_grant_last
  ) && $stable(
      map_grant_eqd
  ));
  a_ev_hold :
  assert property (@(posedge clk) disable iff (rst) ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_addr
  ));

  // Count frame starts and note the tick of each port's last pass of each
  // parity, as the specification defines the gap
  assign accepted = pass_start && !running_before;
  assign ticks_now = ticks + (frame_tick ? 1 : 0);
  assign tick_map_frame = frame_number + `ELD_FRAME_W'(map_lead) + 1;

  always_ff @(posedge clk) begin
    if (rst) begin
      running_before <= 1'b0;
      ticks <= 0;
      gap_expected <= '0;
      stale_expected <= '0;
      hgap_expected <= '0;
      hint_enabled <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        last_read[p][0] <= 0;
        last_read[p][1] <= 0;
        last_hint_read[p][0] <= 0;
        last_hint_read[p][1] <= 0;
      end
    end else begin
      running_before <= pass_running;
      ticks <= ticks_now;
      if (accepted) begin
        pass_frame <= frame_number;
        pass_map_frame <= tick_map_frame;
        hint_enabled <= hint_pass_enable;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (port_active[p] && !port_stale[p]) begin
            gap_expected[p] <= (ticks_now - last_read[p][!frame_number[0]]) >= 254;
            stale_expected[p] <= (ticks_now - last_read[p][0]) >= 254 && (ticks_now - last_read[p][1]) >= 254;
            last_read[p][!frame_number[0]] <= ticks_now;
            hgap_expected[p] <= (ticks_now - last_hint_read[p][tick_map_frame[0]]) >= 254;
            if (hint_pass_enable) last_hint_read[p][tick_map_frame[0]] <= ticks_now;
          end
        end
      end
    end
  end

  // Read the parity of the previous frame, with the gap of this port's count
  a_rpt_read_parity :
  assert property (@(posedge clk) disable iff (rst) rpt_rd_valid |-> rpt_rd_slot == !pass_frame[0]);
  a_rpt_gap :
  assert property (@(posedge clk) disable iff (rst) rpt_rd_valid |-> gap == gap_expected[rpt_rd_port]);
  c_rpt_gap :
  cover property (@(posedge clk) disable iff (rst) rpt_rd_valid && gap_expected[rpt_rd_port]);

  // Flag the record as stale only when both parities went unread that long
  a_rpt_stale :
  assert property (@(posedge clk) disable iff (rst) rpt_rd_valid |-> stale == stale_expected[rpt_rd_port]);
  c_rpt_gap_not_stale :
  cover property (@(posedge clk) disable iff (rst)
      rpt_rd_valid && gap_expected[rpt_rd_port] && !stale_expected[rpt_rd_port]);

  // Read the hint parity of the map frame, with the hint gap of this port's count
  a_hint_read_parity :
  assert property (@(posedge clk) disable iff (rst) hint_rd_valid |-> hint_rd_slot == pass_map_frame[0]);
  a_hint_gap :
  assert property (@(posedge clk) disable iff (rst) hint_rd_valid |-> hgap == hgap_expected[hint_rd_port]);
  c_hint_gap :
  cover property (@(posedge clk) disable iff (rst) hint_rd_valid && hgap_expected[hint_rd_port]);

  // The hint parity shows from the first cycle of the pass and holds to its end
  a_pass_hint_slot :
  assert property (@(posedge clk) disable iff (rst) pass_running |-> pass_hint_slot == pass_map_frame[0]);
  a_pass_hint_slot_stable :
  assert property (@(posedge clk) disable iff (rst) pass_running && $past(
      pass_running
  ) |-> $stable(
      pass_hint_slot
  ));

  // Only a pass whose tick advances the hint frame reads hints
  a_pass_hint_active :
  assert property (@(posedge clk) disable iff (rst) pass_hint_active == (pass_running && hint_enabled));
  a_hint_read_enabled :
  assert property (@(posedge clk) disable iff (rst) hint_rd_valid |-> hint_enabled);
  c_pass_without_hints :
  cover property (@(posedge clk) disable iff (rst) pass_running && !hint_enabled);

  // No hint read before the admitted hints of its parity are written
  assign pending_clear_now = pending_clear_seen
      || (pass_running && !hint_write_pending[pass_map_frame[0]]);

  always_ff @(posedge clk) begin
    if (rst || accepted) begin
      pending_clear_seen <= 1'b0;
    end else begin
      pending_clear_seen <= pending_clear_now;
    end
  end

  a_hint_interlock :
  assert property (@(posedge clk) disable iff (rst) hint_rd_valid |-> pending_clear_now);
  c_hint_interlock_wait :
  cover property (@(posedge clk) disable iff (rst) pass1_start && !pending_clear_now);

  // One hint read per allocation in rotation order, inside the port's pass 1
  always_ff @(posedge clk) begin
    if (rst || pass1_start) begin
      hint_reads <= 0;
    end else if (hint_rd_valid && hint_rd_ready) begin
      hint_reads <= hint_reads + 1;
    end
    if (rst || pass1_end) begin
      in_pass1 <= 1'b0;
    end else if (pass1_start) begin
      in_pass1 <= 1'b1;
    end
  end

  a_hint_read_in_pass1 :
  assert property (@(posedge clk) disable iff (rst) hint_rd_valid |-> in_pass1);

  a_hint_read_order :
  assert property (@(posedge clk) disable iff (rst)
      hint_rd_valid |-> hint_reads < ALLOCS_PER_PORT
      && INDEX_W'(hint_rd_index) == port_rotation + INDEX_W'(hint_reads));
  a_hint_reads_all :
  assert property (@(posedge clk) disable iff (rst)
      pass1_end |-> hint_reads == (hint_enabled ? ALLOCS_PER_PORT : 0));

  // The counts move when the pass ends
  a_hint_counts_at_end :
  assert property (@(posedge clk) disable iff (rst) !$stable(
      hint_used_last
  ) || !$stable(
      hint_used_total
  ) || !$stable(
      hint_ignored
  ) |-> $fell(
      pass_running
  ));
  a_hint_used_total_step :
  assert property (@(posedge clk) disable iff (rst) !$stable(
      hint_used_total
  ) |-> hint_used_total == $past(
      hint_used_total
  ) + hint_used_last);

  // Table traffic only inside a pass
  a_reads_in_pass :
  assert property (@(posedge clk) disable iff (rst)
      (sla_rd_valid || rpt_rd_valid || state_rd_valid || onu_rd_valid || state_wr_valid
      || hint_rd_valid) |-> pass_running);
  a_ports_agree :
  assert property (@(posedge clk) disable iff (rst)
      sla_rd_port == state_rd_port && sla_rd_port == rpt_rd_port && sla_rd_port == onu_rd_port
      && sla_rd_port == state_wr_port && sla_rd_port == hint_rd_port);
  a_sla_index_range :
  assert property (@(posedge clk) disable iff (rst) sla_rd_valid |-> int'(sla_rd_index) < ALLOCS_PER_PORT);
  a_state_index_range :
  assert property (@(posedge clk) disable iff (rst) state_wr_valid |-> int'(state_wr_index) < ALLOCS_PER_PORT);
  a_rpt_index_range :
  assert property (@(posedge clk) disable iff (rst) rpt_rd_valid |-> int'(rpt_rd_index) < ALLOCS_PER_PORT);
  a_hint_index_range :
  assert property (@(posedge clk) disable iff (rst) hint_rd_valid |-> int'(hint_rd_index) < ALLOCS_PER_PORT);

  // One map frame per port pass, grants only inside it
  a_grant_in_frame :
  assert property (@(posedge clk) disable iff (rst) map_grant_valid |-> in_frame);
  a_frame_between :
  assert property (@(posedge clk) disable iff (rst) map_frame_valid |-> !in_frame);
  a_frame_port_enabled :
  assert property (@(posedge clk) disable iff (rst) map_frame_valid |-> int'(map_frame_port) < NUM_PORTS);

  // Grant stream: ordered, legal sizes, within the budget and slot limits
  a_grant_ordered :
  assert property (@(posedge clk) disable iff (rst)
      grant_fire && (map_grant_len != '0) && !first_grant |-> grant_position > last_position);
  a_grant_nonzero :
  assert property (@(posedge clk) disable iff (rst) map_grant_valid && !map_grant_last |-> map_grant_len != '0);
  a_grant_budget :
  assert property (@(posedge clk) disable iff (rst)
      grant_fire && (map_grant_len != '0) |-> grant_cursor <= int'(budget));
  a_grant_usable_end :
  assert property (@(posedge clk) disable iff (rst)
      grant_fire && (map_grant_len != '0) |-> grant_cursor + window <= int'(map_frame_usable_end));
  a_grant_count :
  assert property (@(posedge clk) disable iff (rst)
      grant_fire && (map_grant_len != '0) |-> grants < MAX_ALLOCS);
  a_burst_count :
  assert property (@(posedge clk) disable iff (rst)
      grant_fire && (map_grant_len != '0) |-> grant_bursts <= MAX_BURSTS);

  // Count the cycles of the running pass
  always_ff @(posedge clk) begin
    if (rst || !pass_running) begin
      pass_cycles <= 0;
    end else begin
      pass_cycles <= pass_cycles + 1;
    end
  end

  // Every pass ends within its bound, whatever the line side does
  a_pass_bound :
  assert property (@(posedge clk) disable iff (rst) pass_cycles < PASS_BOUND);

  // A pass never starts over a running one
  c_overrun :
  cover property (@(posedge clk) disable iff (rst) pass_start && pass_running);

endmodule

// State writes of pass 2: every allocation that the port's pass 1 read is
// written once, in rotation order, with unknown grants when its read was
// uncorrectable and otherwise with the record moved on to the pass's map frame
module eld_dba_state_checker #(
    parameter int ALLOCS_PER_PORT = 1024,
    parameter int INDEX_W         = $clog2(ALLOCS_PER_PORT)
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         pass1_start,
    input logic                         pass2_end,
    input logic [          INDEX_W-1:0] port_rotation,
    input logic                         gap,
    input logic                         stale,
    input logic [     `ELD_FRAME_W-1:0] map_frame,
    input logic [                  1:0] lead,
    // State entries as pass 1 takes them
    input logic                         rec_valid,
    input logic [          INDEX_W-1:0] rec_index,
    input logic [`ELD_STATE_DATA_W-1:0] rec_state,
    input logic                         rec_state_ue,
    // State writes
    input logic                         state_wr_valid,
    input logic                         state_wr_ready,
    input logic [     `ELD_ALLOC_W-1:0] state_wr_index,
    input logic [`ELD_STATE_DATA_W-1:0] state_wr_data,
    // Map grants
    input logic                         map_grant_valid,
    input logic                         map_grant_ready,
    input logic [     `ELD_ALLOC_W-1:0] map_grant_alloc,
    input logic [      `ELD_RATE_W-1:0] map_grant_len,
    input logic                         map_grant_last
);

  localparam int RATE_W = `ELD_RATE_W;
  localparam int OCC_W = `ELD_OCC_W;
  localparam int STAMP_W = `ELD_STAMP_W;
  localparam int AGE_W = `ELD_AGE_W;
  localparam logic [RATE_W-1:0] GRANT_UNKNOWN = '1;

  logic [`ELD_STATE_DATA_W-1:0] read_state    [ALLOCS_PER_PORT];
  logic                         read_ue       [ALLOCS_PER_PORT];
  logic                         read_seen     [ALLOCS_PER_PORT];
  logic [           RATE_W-1:0] written_g0    [ALLOCS_PER_PORT];
  logic                         written       [ALLOCS_PER_PORT];
  logic [           RATE_W-1:0] granted       [ALLOCS_PER_PORT];
  int                           writes;
  logic                         write_fire;
  logic                         grant_fire;
  logic [          INDEX_W-1:0] write_index;
  logic [`ELD_STATE_DATA_W-1:0] prior;
  logic                         prior_ue;
  logic                         prior_seen;
  logic [          STAMP_W-1:0] map_stamp;
  logic [          STAMP_W-1:0] d;
  logic [           RATE_W-1:0] moved_g       [            1:2];
  logic [           RATE_W-1:0] moved_h       [            1:2];
  logic [           RATE_W-1:0] old_g         [            0:2];
  logic [           RATE_W-1:0] old_h         [            0:2];
  logic [`ELD_STATE_DATA_W-1:0] unknown_entry;
  logic                         held          [            0:2];
  logic                         moved_gr3;
  logic                         owed;
  int                           owed_entry;
  logic [            AGE_W-1:0] old_age;
  logic [            AGE_W-1:0] new_age;

  assign map_stamp = map_frame[STAMP_W-1:0];
  assign write_fire = state_wr_valid && state_wr_ready;
  assign grant_fire = map_grant_valid && map_grant_ready && !map_grant_last;
  assign write_index = INDEX_W'(state_wr_index);
  assign prior = read_state[write_index];
  assign prior_ue = read_ue[write_index];
  assign prior_seen = read_seen[write_index];

  // The record that the write should hold in entries 1 and 2
  assign d = map_stamp - prior[`ELD_ST_STAMP_LSB+:STAMP_W];
  assign old_g[0] = prior[`ELD_ST_GRANT0_LSB+:RATE_W];
  assign old_g[1] = prior[`ELD_ST_GRANT1_LSB+:RATE_W];
  assign old_g[2] = prior[`ELD_ST_GRANT2_LSB+:RATE_W];
  assign old_h[0] = prior[`ELD_ST_HINT0_LSB+:RATE_W];
  assign old_h[1] = prior[`ELD_ST_HINT1_LSB+:RATE_W];
  assign old_h[2] = prior[`ELD_ST_HINT2_LSB+:RATE_W];

  always_comb begin
    for (int j = 1; j <= 2; j++) begin
      if (!stale && (d >= 1) && (j >= int'(d))) begin
        moved_g[j] = old_g[j-int'(d)];
        moved_h[j] = old_h[j-int'(d)];
      end else begin
        moved_g[j] = '0;
        moved_h[j] = '0;
      end
    end
  end

  // Whether each entry held a grant, a mark of 65,535 counting as none, the
  // bit gr3 that the write should hold, and whether map F - 1 held a grant
  // (entry LEAD + 2 - d of the record read, or its gr3 for entry 3)
  always_comb begin
    for (int i = 0; i <= 2; i++) held[i] = (old_g[i] != '0) && (old_g[i] != GRANT_UNKNOWN);
    case (d)
      STAMP_W'(1): moved_gr3 = !stale && held[2];
      STAMP_W'(2): moved_gr3 = !stale && held[1];
      STAMP_W'(3): moved_gr3 = !stale && held[0];
      default: moved_gr3 = 1'b0;
    endcase
    owed_entry = int'(lead) + 2 - int'(d);
    if (stale || d == 0 || owed_entry < 0) owed = 1'b0;
    else if (owed_entry <= 2) owed = held[owed_entry];
    else owed = prior[`ELD_ST_GR3];
  end

  assign old_age = prior[`ELD_ST_AGE_LSB+:AGE_W];
  assign new_age = state_wr_data[`ELD_ST_AGE_LSB+:AGE_W];

  // The entry written for an uncorrectable read: zero but for the stamp and
  // grants of unknown size in the record
  always_comb begin
    unknown_entry = '0;
    unknown_entry[`ELD_ST_STAMP_LSB+:STAMP_W] = map_stamp;
    unknown_entry[`ELD_ST_GRANT0_LSB+:RATE_W] = GRANT_UNKNOWN;
    unknown_entry[`ELD_ST_GRANT1_LSB+:RATE_W] = GRANT_UNKNOWN;
    unknown_entry[`ELD_ST_GRANT2_LSB+:RATE_W] = GRANT_UNKNOWN;
  end

  // Note each read, each write and each grant of the port's pass
  always_ff @(posedge clk) begin
    if (rst || pass1_start) begin
      writes <= 0;
      for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
        read_seen[i] <= 1'b0;
        written[i]   <= 1'b0;
        granted[i]   <= '0;
      end
    end else begin
      if (rec_valid) begin
        read_state[rec_index] <= rec_state;
        read_ue[rec_index] <= rec_state_ue;
        read_seen[rec_index] <= 1'b1;
      end
      if (write_fire) begin
        writes <= writes + 1;
        written[write_index] <= 1'b1;
        written_g0[write_index] <= state_wr_data[`ELD_ST_GRANT0_LSB+:RATE_W];
      end
      if (grant_fire) begin
        granted[INDEX_W'(map_grant_alloc)] <= map_grant_len;
      end
    end
  end

  // One write per allocation, in rotation order, each of an entry read
  a_state_write_order :
  assert property (@(posedge clk) disable iff (rst)
      write_fire |-> writes < ALLOCS_PER_PORT && write_index == port_rotation + INDEX_W'(writes));
  a_state_write_read :
  assert property (@(posedge clk) disable iff (rst) state_wr_valid |-> prior_seen);
  a_state_writes_all :
  assert property (@(posedge clk) disable iff (rst) pass2_end |-> writes == ALLOCS_PER_PORT);

  // An uncorrectable entry is written with unknown grants, any other with the
  // record moved on to the map frame, and both with its stamp
  a_state_write_unknown :
  assert property (@(posedge clk) disable iff (rst) state_wr_valid && prior_ue |-> state_wr_data == unknown_entry);
  a_state_write_stamp :
  assert property (@(posedge clk) disable iff (rst)
      state_wr_valid |-> state_wr_data[`ELD_ST_STAMP_LSB+:STAMP_W] == map_stamp);
  a_state_record_moved :
  assert property (@(posedge clk) disable iff (rst)
      state_wr_valid && !prior_ue |->
      state_wr_data[`ELD_ST_GRANT1_LSB+:RATE_W] == moved_g[1]
      && state_wr_data[`ELD_ST_HINT1_LSB+:RATE_W] == moved_h[1]
      && state_wr_data[`ELD_ST_GRANT2_LSB+:RATE_W] == moved_g[2]
      && state_wr_data[`ELD_ST_HINT2_LSB+:RATE_W] == moved_h[2]
      && state_wr_data[`ELD_ST_GR3] == moved_gr3);
  c_state_record_moved_by_two :
  cover property (@(posedge clk) disable iff (rst) state_wr_valid && !prior_ue && !stale && d == 2);
  c_state_record_kept_in_gap :
  cover property (@(posedge clk) disable iff (rst)
      state_wr_valid && !prior_ue && gap && !stale && d == 1 && old_g[0] != '0);
  c_state_record_stale :
  cover property (@(posedge clk) disable iff (rst) state_wr_valid && !prior_ue && stale);
  c_state_gr3_written :
  cover property (@(posedge clk) disable iff (rst) state_wr_valid && !prior_ue && moved_gr3);
  c_state_gr3_mark :
  cover property (@(posedge clk) disable iff (rst)
      state_wr_valid && !prior_ue && !stale && d == 1 && old_g[2] == GRANT_UNKNOWN);

  // The age goes back to 0 on a fresh report, rises by one only for a report
  // that map F - 1 owed, and is otherwise kept
  a_state_age_step :
  assert property (@(posedge clk) disable iff (rst)
      state_wr_valid && !prior_ue |->
      new_age == '0 || new_age == old_age || (owed && old_age != '1 && new_age == old_age + 1'b1));
  c_state_age_lost :
  cover property (@(posedge clk) disable iff (rst)
      state_wr_valid && !prior_ue && owed && old_age != '1 && new_age == old_age + 1'b1);
  c_state_age_kept :
  cover property (@(posedge clk) disable iff (rst)
      state_wr_valid && !prior_ue && !owed && old_age != '0 && new_age == old_age);

  // The sums since the report take in the map frame's grant and hinted words
  a_state_sums_cover_frame :
  assert property (@(posedge clk) disable iff (rst)
      state_wr_valid && !prior_ue |->
      state_wr_data[`ELD_ST_GSINCE_LSB+:OCC_W] >= OCC_W'(state_wr_data[`ELD_ST_GRANT0_LSB+:RATE_W])
      && state_wr_data[`ELD_ST_HSINCE_LSB+:OCC_W] >= OCC_W'(state_wr_data[`ELD_ST_HINT0_LSB+:RATE_W]));

  // The record holds the grant that the map carries for the allocation, and
  // an uncorrectable read leaves the allocation without a grant
  always_ff @(posedge clk) begin
    if (!rst && pass2_end) begin
      for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
        if (written[i] && !read_ue[i]) begin
          a_state_grant_recorded :
          assert (written_g0[i] == granted[i])
          else
            $error(
                "allocation %0d: state records grant %0d, map carries %0d",
                i,
                written_g0[i],
                granted[i]
            );
        end
        if (written[i] && read_ue[i]) begin
          a_state_ue_no_grant :
          assert (granted[i] == '0)
          else $error("allocation %0d: uncorrectable state entry, map carries %0d", i, granted[i]);
        end
      end
    end
  end

endmodule

module eld_dba_pass1_checker #(
    parameter int COST_W          = 10,
    parameter int ALLOCS_PER_PORT = 1024,
    parameter int INDEX_W         = $clog2(ALLOCS_PER_PORT)
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         f_valid_reg,
    input logic                         granted,
    input logic                         is_short,
    input logic                         open_now,
    input logic                         f_rate,
    input logic [       `ELD_POS_W-1:0] grant,
    input logic [       `ELD_POS_W-1:0] budget_reg,
    input logic [       `ELD_POS_W-1:0] budget_next,
    input logic [           COST_W-1:0] f_cost_reg,
    input logic [                  9:0] alloc_count_reg,
    input logic [                  8:0] burst_count_reg,
    input logic                         rec_valid,
    input logic                         scratch_we,
    // Credits from the record to the scratch
    input logic [          INDEX_W-1:0] rec_index,
    input logic [      `ELD_SLA_COOP:0] rec_sla,
    input logic [`ELD_STATE_DATA_W-1:0] rec_state,
    input logic [          INDEX_W-1:0] scratch_addr,
    input logic                         sc_active,
    input logic                         sc_state_ue,
    input logic [    `ELD_CREDIT_W-1:0] sc_fc,
    input logic [    `ELD_CREDIT_W-1:0] sc_ac,
    input logic [       `ELD_AGE_W-1:0] sc_age,
    // Lost-report floor
    input logic [     `ELD_STAMP_W-1:0] prev_stamp,
    input logic [     `ELD_STAMP_W-1:0] map_stamp,
    input logic                         gap,
    input logic                         stale,
    input logic [                  1:0] lead,
    input logic [       `ELD_AGE_W-1:0] age_limit,
    input logic                         rec_sla_ue,
    input logic [ `ELD_SLOT_DATA_W-1:0] rec_slot,
    input logic                         rec_slot_ue,
    input logic                         rec_state_ue,
    input logic                         rec_hint_ue,
    input logic [  `ELD_ONU_DATA_W-1:0] rec_onu,
    input logic                         rec_onu_ue,
    input logic                         rec_in_run,
    input logic                         b_valid_reg,
    input logic [          INDEX_W-1:0] b_index,
    input logic [    `ELD_CREDIT_W-1:0] b_floor_reg
);

  localparam int CREDIT_W = `ELD_CREDIT_W;
  localparam int RATE_W = `ELD_RATE_W;
  // Frames of its rate that a credit holds
  localparam int CREDIT_FRAMES = 4;

  int unsigned records_taken;
  int unsigned scratch_written;

  // Count records in and scratch entries out
  always_ff @(posedge clk) begin
    if (rst) begin
      records_taken   <= 0;
      scratch_written <= 0;
    end else begin
      records_taken   <= records_taken + int'(rec_valid);
      scratch_written <= scratch_written + int'(scratch_we);
    end
  end

  // Every scratch entry comes from a record read, a few stages behind it
  a_scratch_from_record :
  assert property (@(posedge clk) disable iff (rst) scratch_written + int'(scratch_we) <= records_taken);
  a_scratch_follows :
  assert property (@(posedge clk) disable iff (rst) records_taken - scratch_written <= 16);

  logic [`ELD_POS_W+1:0] charged;

  assign charged = (`ELD_POS_W + 2)'(grant) + (open_now
      ? (`ELD_POS_W + 2)'(f_rate ? `ELD_REPORT_WORDS_25G : `ELD_REPORT_WORDS)
      : (`ELD_POS_W + 2)'(f_cost_reg));

  // The budget never goes below zero
  a_budget_covers_grant :
  assert property (@(posedge clk) disable iff (rst) f_valid_reg && granted |-> charged <= (`ELD_POS_W + 2)'(budget_reg));
  a_budget_steps_down :
  assert property (@(posedge clk) disable iff (rst)
      f_valid_reg && granted |-> (`ELD_POS_W + 2)'(budget_next) == (`ELD_POS_W + 2)'(budget_reg) - charged);
  a_budget_held :
  assert property (@(posedge clk) disable iff (rst) f_valid_reg && !granted |-> budget_next == budget_reg);
  a_grant_not_short :
  assert property (@(posedge clk) disable iff (rst) granted && !is_short |-> grant != '0);
  a_slot_limits :
  assert property (@(posedge clk) disable iff (rst)
      alloc_count_reg <= `ELD_MAX_ALLOCS_FRAME && burst_count_reg <= `ELD_MAX_BURSTS_FRAME);

  logic [CREDIT_W-1:0] read_fc     [ALLOCS_PER_PORT];
  logic [CREDIT_W-1:0] read_ac     [ALLOCS_PER_PORT];
  logic [  RATE_W-1:0] read_fixed  [ALLOCS_PER_PORT];
  logic [  RATE_W-1:0] read_assured[ALLOCS_PER_PORT];
  int                  fc_sum;
  int                  fc_cap;
  int                  ac_sum;
  int                  ac_cap;

  // Keep each record's credits and rates until its scratch write, which
  // comes at most 16 records later
  always_ff @(posedge clk) begin
    if (rec_valid) begin
      read_fc[rec_index] <= rec_state[`ELD_ST_FIXED_LSB+:CREDIT_W];
      read_ac[rec_index] <= rec_state[`ELD_ST_ASSURED_LSB+:CREDIT_W];
      read_fixed[rec_index] <= rec_sla[`ELD_SLA_FIXED_LSB+:RATE_W];
      read_assured[rec_index] <= rec_sla[`ELD_SLA_ASSURED_LSB+:RATE_W];
    end
  end

  assign fc_sum = int'(read_fc[scratch_addr]) + int'(read_fixed[scratch_addr]);
  assign fc_cap = CREDIT_FRAMES * int'(read_fixed[scratch_addr]);
  assign ac_sum = int'(read_ac[scratch_addr]) + int'(read_assured[scratch_addr]);
  assign ac_cap = CREDIT_FRAMES * int'(read_assured[scratch_addr]);

  // An active allocation adds its rates to its credits and holds each at four
  // frames of its rate, and any other keeps its credits as read
  a_credit_fixed :
  assert property (@(posedge clk) disable iff (rst)
      scratch_we |-> int'(sc_fc) == (!sc_active ? int'(read_fc[scratch_addr]) : (fc_sum < fc_cap) ? fc_sum : fc_cap));
  a_credit_assured :
  assert property (@(posedge clk) disable iff (rst)
      scratch_we |-> int'(sc_ac) == (!sc_active ? int'(read_ac[scratch_addr]) : (ac_sum < ac_cap) ? ac_sum : ac_cap));
  c_credit_fixed_cap :
  cover property (@(posedge clk) disable iff (rst) scratch_we && sc_active && fc_sum > fc_cap && fc_cap != 0);
  c_credit_assured_cap :
  cover property (@(posedge clk) disable iff (rst) scratch_we && sc_active && ac_sum > ac_cap && ac_cap != 0);

  localparam int STAMP_W = `ELD_STAMP_W;
  localparam int AGE_W = `ELD_AGE_W;
  localparam logic [RATE_W-1:0] GRANT_UNKNOWN = '1;

  logic [STAMP_W-1:0] record_d;
  logic               record_held  [3];
  logic               record_owed;
  logic               record_flight;
  logic               record_fresh;
  logic               record_suppressed;
  logic               record_active;
  logic [  AGE_W-1:0] record_age;
  logic [  AGE_W-1:0] record_age_written;
  logic               record_aged;
  logic               record_lgrant;
  int                 owed_entry;
  logic               floor_due    [ALLOCS_PER_PORT];
  logic               floor_owed   [ALLOCS_PER_PORT];
  logic               floor_flight [ALLOCS_PER_PORT];
  logic               floor_aged   [ALLOCS_PER_PORT];
  logic               floor_rate   [ALLOCS_PER_PORT];

  // Age of each record as read and as pass 2 writes it
  logic [  AGE_W-1:0] age_read      [ALLOCS_PER_PORT];
  logic [  AGE_W-1:0] age_written   [ALLOCS_PER_PORT];
  logic               age_suppressed[ALLOCS_PER_PORT];
  logic               age_owed      [ALLOCS_PER_PORT];

  // Decide from the record read whether the lost-report floor applies: on a
  // lost report, and without a fresh report while the age is above 0 and no
  // grant of maps F to M - 1 is in flight
  assign record_d = map_stamp - rec_state[`ELD_ST_STAMP_LSB+:STAMP_W];
  assign record_held[0] = (rec_state[`ELD_ST_GRANT0_LSB+:RATE_W] != '0)
      && (rec_state[`ELD_ST_GRANT0_LSB+:RATE_W] != GRANT_UNKNOWN);
  assign record_held[1] = (rec_state[`ELD_ST_GRANT1_LSB+:RATE_W] != '0)
      && (rec_state[`ELD_ST_GRANT1_LSB+:RATE_W] != GRANT_UNKNOWN);
  assign record_held[2] = (rec_state[`ELD_ST_GRANT2_LSB+:RATE_W] != '0)
      && (rec_state[`ELD_ST_GRANT2_LSB+:RATE_W] != GRANT_UNKNOWN);
  assign record_fresh = rec_slot[`ELD_SLOT_VALID] && (rec_slot[`ELD_SLOT_STAMP_LSB+:STAMP_W] == prev_stamp) && !gap;
  assign record_suppressed = rec_sla_ue || rec_slot_ue || rec_state_ue || rec_hint_ue || (rec_in_run && rec_onu_ue);
  assign record_active = !record_suppressed && rec_sla[`ELD_SLA_ENABLE] && rec_onu[`ELD_ONU_ACTIVE];

  always_comb begin
    owed_entry = int'(lead) + 2 - int'(record_d);
    record_flight = 1'b0;
    for (int i = 0; i <= 2; i++) begin
      if (!stale && record_d != '0 && int'(record_d) + i <= int'(lead) + 1 && record_held[i]) record_flight = 1'b1;
    end
    if (stale || record_d == '0 || owed_entry < 0) record_owed = 1'b0;
    else if (owed_entry <= 2) record_owed = record_held[owed_entry];
    else record_owed = rec_state[`ELD_ST_GR3];
    if (record_fresh) record_age = '0;
    else if (record_owed && rec_state[`ELD_ST_AGE_LSB+:AGE_W] != '1)
      record_age = rec_state[`ELD_ST_AGE_LSB+:AGE_W] + 1'b1;
    else record_age = rec_state[`ELD_ST_AGE_LSB+:AGE_W];
    record_aged = record_age > age_limit;
    record_lgrant = record_active && !record_fresh && record_age != '0 && (record_owed || !record_flight);
    // A suppressed allocation loses its owed report, and an inactive one keeps its age
    if (record_active) record_age_written = record_age;
    else if (record_suppressed && record_owed && rec_state[`ELD_ST_AGE_LSB+:AGE_W] != '1)
      record_age_written = rec_state[`ELD_ST_AGE_LSB+:AGE_W] + 1'b1;
    else record_age_written = rec_state[`ELD_ST_AGE_LSB+:AGE_W];
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      floor_due[rec_index] <= record_lgrant;
      floor_owed[rec_index] <= record_owed;
      floor_flight[rec_index] <= record_active && !record_fresh && record_age != '0 && record_flight;
      floor_aged[rec_index] <= record_aged;
      floor_rate[rec_index] <= rec_sla[`ELD_SLA_ASSURED_LSB+:RATE_W] != '0;
      age_read[rec_index] <= rec_state[`ELD_ST_AGE_LSB+:AGE_W];
      age_written[rec_index] <= record_age_written;
      age_suppressed[rec_index] <= record_suppressed;
      age_owed[rec_index] <= record_owed;
    end
  end

  // The scratch carries the age that pass 2 writes into a correctable state
  // entry
  a_age_rule :
  assert property (@(posedge clk) disable iff (rst) scratch_we && !sc_state_ue |-> sc_age == age_written[scratch_addr]);
  c_age_suppressed_lost :
  cover property (@(posedge clk) disable iff (rst)
      scratch_we && !sc_state_ue && age_suppressed[scratch_addr] && sc_age != age_read[scratch_addr]);
  c_age_suppressed_kept :
  cover property (@(posedge clk) disable iff (rst)
      scratch_we && !sc_state_ue && age_suppressed[scratch_addr] && !age_owed[scratch_addr]
      && age_read[scratch_addr] != '0);
  c_age_inactive_owed :
  cover property (@(posedge clk) disable iff (rst)
      scratch_we && !sc_state_ue && !sc_active && !age_suppressed[scratch_addr] && age_owed[scratch_addr]
      && age_read[scratch_addr] != '1);

  // A floor is applied exactly when the rule gives one. It is the assured
  // rate times at least one frame, within an assured credit that holds at
  // least that rate, so it is above 0 whenever the rate is.
  a_floor_rule :
  assert property (@(posedge clk) disable iff (rst)
      b_valid_reg |-> (b_floor_reg != '0) == (floor_due[b_index] && floor_rate[b_index]));
  c_floor_lost_aged :
  cover property (@(posedge clk) disable iff (rst)
      b_valid_reg && b_floor_reg != '0 && floor_owed[b_index] && floor_aged[b_index]);
  c_floor_carried :
  cover property (@(posedge clk) disable iff (rst) b_valid_reg && b_floor_reg != '0 && !floor_owed[b_index]);
  c_floor_in_flight :
  cover property (@(posedge clk) disable iff (rst)
      b_valid_reg && !floor_owed[b_index] && floor_flight[b_index] && floor_rate[b_index]);

endmodule

module eld_dba_pass2_checker #(
    parameter int COST_W = 10
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  x_valid_reg,
    input logic                  x_new_reg,
    input logic                  granted,
    input logic                  charged,
    input logic                  x_rate_reg,
    input logic [`ELD_POS_W-1:0] excess_grant,
    input logic [`ELD_POS_W-1:0] budget_reg,
    input logic [`ELD_POS_W-1:0] budget_next,
    input logic [    COST_W-1:0] x_extra_paid_reg,
    input logic [    COST_W-1:0] x_extra_open_reg,
    input logic [           9:0] alloc_count_reg,
    input logic [           8:0] burst_count_reg
);

  logic [`ELD_POS_W+1:0] spent;

  assign spent = (`ELD_POS_W + 2)'(excess_grant) + (charged ? (`ELD_POS_W + 2)'(x_extra_paid_reg)
      : (`ELD_POS_W + 2)'(x_extra_open_reg));

  // The budget never goes below zero
  a_budget_covers_grant :
  assert property (@(posedge clk) disable iff (rst) x_valid_reg && granted |-> spent <= (`ELD_POS_W + 2)'(budget_reg));
  a_budget_steps_down :
  assert property (@(posedge clk) disable iff (rst)
      x_valid_reg && granted |-> (`ELD_POS_W + 2)'(budget_next) == (`ELD_POS_W + 2)'(budget_reg) - spent);
  a_budget_held :
  assert property (@(posedge clk) disable iff (rst) x_valid_reg && !granted |-> budget_next == budget_reg);
  a_grant_nonzero :
  assert property (@(posedge clk) disable iff (rst) granted |-> excess_grant != '0);
  a_paid_extra :
  assert property (@(posedge clk) disable iff (rst)
      x_valid_reg && x_new_reg |->
      int'(x_extra_paid_reg) == (x_rate_reg ? `ELD_REPORT_WORDS_25G : `ELD_REPORT_WORDS));
  a_open_extra :
  assert property (@(posedge clk) disable iff (rst)
      x_valid_reg && x_new_reg |-> int'(x_extra_open_reg) > int'(x_extra_paid_reg));
  a_new_grant_minimum :
  assert property (@(posedge clk) disable iff (rst) granted && x_new_reg |-> excess_grant >= 16);
  a_slot_limits :
  assert property (@(posedge clk) disable iff (rst)
      alloc_count_reg <= `ELD_MAX_ALLOCS_FRAME && burst_count_reg <= `ELD_MAX_BURSTS_FRAME);

endmodule

module eld_dba_read_channel_checker #(
    parameter int DEPTH   = 8,
    parameter int COUNT_W = 4
) (
    input logic               clk,
    input logic               rst,
    input logic               rsp_valid,
    input logic               rsp_room,
    input logic [COUNT_W-1:0] outstanding_reg
);

  // A response always finds room
  a_response_room :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> rsp_room);
  a_outstanding_range :
  assert property (@(posedge clk) disable iff (rst) int'(outstanding_reg) <= DEPTH);

endmodule

module eld_dba_window_checker #(
    parameter int NUM_PORTS = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    map_frame_valid,
    input logic                    map_frame_ready,
    input logic                    map_frame_withhold,
    input logic [ `ELD_PORT_W-1:0] map_frame_port,
    input logic [`ELD_FRAME_W-1:0] map_frame_number,
    input logic [             1:0] map_frame_window_kind,
    input logic [  `ELD_ONU_W-1:0] map_frame_window_onu,
    input logic [  `ELD_POS_W-1:0] map_frame_window_length,
    input logic                    map_frame_window_continued,
    input logic                    map_frame_window_rate
);

  logic                    frame_fire;
  logic                    seen          [NUM_PORTS];
  logic [`ELD_FRAME_W-1:0] last_frame    [NUM_PORTS];
  logic                    rest_due      [NUM_PORTS];
  logic [             1:0] rest_kind     [NUM_PORTS];
  logic [  `ELD_ONU_W-1:0] rest_onu      [NUM_PORTS];
  logic [  `ELD_POS_W-1:0] rest_length   [NUM_PORTS];
  logic                    rest_rate     [NUM_PORTS];
  logic [`ELD_FRAME_W-1:0] ahead;
  logic                    window_placed;
  logic                    rest_expected;

  assign frame_fire = map_frame_valid && map_frame_ready;
  assign ahead = map_frame_number - last_frame[map_frame_port];
  assign window_placed = (map_frame_window_kind == `ELD_WIN_DISCOVERY) || (map_frame_window_kind == `ELD_WIN_RANGING);
  assign rest_expected = seen[map_frame_port] && rest_due[map_frame_port] && (ahead == 32'd1);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        seen[p] <= 1'b0;
        rest_due[p] <= 1'b0;
      end
    end else if (frame_fire) begin
      seen[map_frame_port] <= 1'b1;
      last_frame[map_frame_port] <= map_frame_number;
      rest_due[map_frame_port] <= window_placed && !map_frame_window_continued && !map_frame_withhold
          && (map_frame_window_length > 16'(`ELD_FRAME_WORDS));
      rest_kind[map_frame_port] <= map_frame_window_kind;
      rest_onu[map_frame_port] <= map_frame_window_onu;
      rest_length[map_frame_port] <= map_frame_window_length - 16'(`ELD_FRAME_WORDS);
      rest_rate[map_frame_port] <= map_frame_window_rate;
    end
  end

  // A port's frames are mapped once each, in increasing order
  a_frame_order :
  assert property (@(posedge clk) disable iff (rst)
      frame_fire && seen[map_frame_port] |-> (ahead != '0) && !ahead[`ELD_FRAME_W-1]);

  // The frame right after a long window carries its remainder and nothing else
  a_rest_placed :
  assert property (@(posedge clk) disable iff (rst)
      frame_fire && rest_expected |-> map_frame_window_continued
      && (map_frame_window_kind == rest_kind[map_frame_port])
      && (map_frame_window_onu == rest_onu[map_frame_port])
      && (map_frame_window_length == rest_length[map_frame_port])
      && (map_frame_window_rate == rest_rate[map_frame_port]));
  a_rest_only_after :
  assert property (@(posedge clk) disable iff (rst)
      frame_fire && map_frame_window_continued |-> rest_expected);

  // Without a window the frame carries the quiet window's rate
  a_window_rate_quiet :
  assert property (@(posedge clk) disable iff (rst)
      frame_fire && !window_placed |-> map_frame_window_rate == `ELD_RATE_10G);

  // A window placed in its own frame is long enough for a response. A remainder can be
  // shorter, and a_rest_placed gives its length.
  a_window_length :
  assert property (@(posedge clk) disable iff (rst)
      frame_fire && window_placed && !map_frame_window_continued
      |-> map_frame_window_length >= 16'(`ELD_WIN_MIN_LEN));

  c_rest :
  cover property (@(posedge clk) disable iff (rst) frame_fire && map_frame_window_continued);

endmodule

module eld_dba_ahead_checker #(
    parameter int NUM_PORTS = 8
) (
    input logic                              clk,
    input logic                              rst,
    input logic [          `ELD_FRAME_W-1:0] next_target,
    input logic [`ELD_FRAME_W*NUM_PORTS-1:0] mapped_frame,
    input logic [             NUM_PORTS-1:0] mapped_valid,
    input logic [             NUM_PORTS-1:0] rest_valid,
    input logic [             NUM_PORTS-1:0] hold_ahead,
    input logic [             NUM_PORTS-1:0] stale_ahead
);

  logic [`ELD_FRAME_W-1:0] target_delayed;
  logic [`ELD_FRAME_W*NUM_PORTS-1:0] mapped_delayed;
  logic [`ELD_FRAME_W-1:0] distance[NUM_PORTS];
  logic [NUM_PORTS-1:0] hold_expected;
  logic [NUM_PORTS-1:0] stale_expected;

  // Delay the operands by the subtraction stage
  always_ff @(posedge clk) begin
    target_delayed <= next_target;
    mapped_delayed <= mapped_frame;
  end

  // Take the whole distance in one subtraction
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      distance[p] = target_delayed - mapped_delayed[p*`ELD_FRAME_W+:`ELD_FRAME_W];
      hold_expected[p] = rest_valid[p] && (distance[p] == 32'd1);
      stale_expected[p] = mapped_valid[p] && ((distance[p] == '0) || distance[p][`ELD_FRAME_W-1]);
    end
  end

  // The flags follow the full distance, one cycle after it
  a_hold_ahead :
  assert property (@(posedge clk) disable iff (rst) hold_ahead == $past(hold_expected));
  a_stale_ahead :
  assert property (@(posedge clk) disable iff (rst) stale_ahead == $past(stale_expected));

endmodule
