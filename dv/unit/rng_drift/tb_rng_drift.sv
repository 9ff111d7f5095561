// Drift tracking unit testbench

`include "eld_defs.vh"

module tb_rng_drift;

  localparam int NUM_PORTS = 8;
  localparam int ONUS_PER_PORT = 256;
  localparam int SLOTS = NUM_PORTS * ONUS_PER_PORT;
  localparam int EQD_MAX = 262143;

  // Worst-case arrival: a frame of 38,880 words is 60,000 core cycles, a
  // burst is at least 20 words from the end of the one before, and a port
  // brings at most 256 bursts a frame, so 511 in a row across a boundary.
  localparam int FRAME_WORDS = 38880;
  localparam int FRAME_CYCLES = 60000;
  localparam int BURST_WORDS = 20;
  localparam int CLUSTER_BURSTS = 511;

  // The ONU table takes one read-modify-write every 5 cycles and none while
  // a pass 1 reads it every cycle (1,024 runs a port, pass 2 in between)
  localparam int TABLE_CYCLES = 5;
  localparam int PASS1_CYCLES = 1024;
  localparam int PASS2_CYCLES = 1100;
  localparam int PASS_PORTS = 8;

  // Table ready modes
  localparam int READY_RANDOM = 0;
  localparam int READY_TABLE = 1;

  // Stimulus modes
  localparam int STIM_OFF = 0;
  localparam int STIM_RANDOM = 1;
  localparam int STIM_HAZARD = 2;
  localparam int STIM_SCHEDULE = 3;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  reg  [NUM_PORTS-1:0]      drift_valid = '0;
  wire [NUM_PORTS-1:0]      drift_ready;
  reg  [11*NUM_PORTS-1:0]   drift_onu = '0;
  reg  [9*NUM_PORTS-1:0]    drift_offset = '0;
  reg  [18*NUM_PORTS-1:0]   drift_eqd = '0;
  wire                      rmw_valid;
  reg                       rmw_ready = 1'b0;
  wire [2:0]                rmw_port;
  wire [7:0]                rmw_onu;
  wire [17:0]               rmw_eqd;
  wire [32*NUM_PORTS-1:0]   drift_written;

  eld_rng_drift #(
      .NUM_PORTS    (NUM_PORTS),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .s_drift_valid (drift_valid),
      .s_drift_ready (drift_ready),
      .s_drift_onu   (drift_onu),
      .s_drift_offset(drift_offset),
      .s_drift_eqd   (drift_eqd),
      .m_rmw_valid   (rmw_valid),
      .m_rmw_ready   (rmw_ready),
      .m_rmw_port    (rmw_port),
      .m_rmw_onu     (rmw_onu),
      .m_rmw_eqd     (rmw_eqd),
      .drift_written (drift_written)
  );

  typedef struct {
    longint    at;
    bit [10:0] onu;
    bit [8:0]  offset;
    bit [17:0] eqd;
  } sample_t;

  // Scoreboard: the values taken per ONU slot, the first one not yet
  // covered by a write, and the value the table holds
  int unsigned taken_values[SLOTS][$];
  int next_value[SLOTS];
  int table_value[SLOTS];
  int writes_per_slot[SLOTS];
  int taken[NUM_PORTS];
  int dropped[NUM_PORTS];
  int errors = 0;
  int writes = 0;
  int coalesced = 0;
  longint cycle = 0;

  // Modes and their state
  int ready_mode = READY_RANDOM;
  int stim_mode = STIM_OFF;
  int hazard_onus = 4;
  sample_t schedule[NUM_PORTS][$];
  longint table_free_at = 0;
  longint blocked_from = 0;
  longint blocked_until = 0;
  int backlog = 0;
  int backlog_max = 0;
  int queue_max = 0;

  // Compute the absolute delay the specification gives
  function automatic int unsigned absolute(input int eqd, input int offset);
    int value;
    value = eqd - offset;
    if (value < 0) value = 0;
    if (value > EQD_MAX) value = EQD_MAX;
    return value;
  endfunction

  function automatic bit [17:0] random_eqd();
    return ($urandom_range(0, 3) == 0) ? 18'($urandom_range(0, 200)) :
           ($urandom_range(0, 3) == 0) ? 18'(EQD_MAX - $urandom_range(0, 200)) : 18'($urandom);
  endfunction

  // Score a taken sample
  task automatic take(input int p);
    int slot;
    int offset;
    slot = p * ONUS_PER_PORT + int'(drift_onu[p*11+:8]);
    offset = $signed(drift_offset[p*9+:9]);
    if (next_value[slot] < taken_values[slot].size()) coalesced++;
    taken_values[slot].push_back(absolute(drift_eqd[p*18+:18], offset));
    taken[p]++;
    backlog++;
    if (backlog > backlog_max) backlog_max = backlog;
  endtask

  // A write must carry a value taken for its ONU since the value of the
  // previous write, never an older one
  task automatic check_write();
    int slot;
    int found;
    slot = int'(rmw_port) * ONUS_PER_PORT + int'(rmw_onu);
    if (int'(rmw_port) >= NUM_PORTS || int'(rmw_onu) >= ONUS_PER_PORT) begin
      $error("write to port %0d onu %0d outside the build", rmw_port, rmw_onu);
      errors++;
      return;
    end
    found = -1;
    for (int i = next_value[slot]; i < taken_values[slot].size(); i++) begin
      if (taken_values[slot][i] == rmw_eqd) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      $error("port %0d onu %0d: write of eqd %0d matches no sample taken since the last write",
             rmw_port, rmw_onu, rmw_eqd);
      errors++;
    end else begin
      backlog -= found + 1 - next_value[slot];
      next_value[slot] = found + 1;
    end
    table_value[slot] = rmw_eqd;
    writes_per_slot[slot]++;
    writes++;
  endtask

  // Offer a sample the way a supervisor lane does: one held sample, and a
  // new one that finds it still waiting is dropped
  task automatic offer(input int p, input sample_t sample);
    if (drift_valid[p] && !drift_ready[p]) begin
      dropped[p]++;
    end else begin
      drift_valid[p] <= 1'b1;
      drift_onu[p*11+:11] <= sample.onu;
      drift_offset[p*9+:9] <= sample.offset;
      drift_eqd[p*18+:18] <= sample.eqd;
    end
  endtask

  always @(posedge clk) begin
    sample_t sample;
    int waiting;
    cycle++;
    if (!rst) begin

      // Score what this edge takes
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (drift_valid[p] && drift_ready[p]) begin
          take(p);
          drift_valid[p] <= 1'b0;
        end
      end
      if (rmw_valid && rmw_ready) begin
        check_write();
        table_free_at = cycle + TABLE_CYCLES;
      end
      if (dut.push_valid_reg && !dut.u_queue.s_ready) begin
        $error("the ONU queue refused a push");
        errors++;
      end
      if (int'(dut.u_queue.count) > queue_max) queue_max = int'(dut.u_queue.count);

      // Every queued ONU is marked waiting, and every waiting ONU is queued
      // or about to be
      waiting = $countones(dut.pending_reg);
      if (int'(dut.u_queue.count) + int'(dut.push_valid_reg) != waiting) begin
        $error("%0d ONUs marked waiting, %0d queued and %0d being pushed", waiting,
               dut.u_queue.count, dut.push_valid_reg);
        errors++;
      end
      if (int'(dut.u_queue.count) > backlog) begin
        $error("%0d ONUs queued for %0d samples waiting", dut.u_queue.count, backlog);
        errors++;
      end

      // Drive the lanes
      for (int p = 0; p < NUM_PORTS; p++) begin
        case (stim_mode)
          STIM_RANDOM: begin
            if ((!drift_valid[p] || drift_ready[p]) && $urandom_range(0, 3) == 0) begin
              sample.onu = {3'(p), 8'($urandom_range(0, ONUS_PER_PORT - 1))};
              sample.offset = 9'($urandom_range(0, 511));
              sample.eqd = random_eqd();
              offer(p, sample);
            end
          end
          STIM_HAZARD: begin
            if (!drift_valid[p] || drift_ready[p]) begin
              sample.onu = {3'(p), 8'($urandom_range(0, hazard_onus - 1))};
              sample.offset = 9'($urandom_range(0, 511));
              sample.eqd = 18'($urandom);
              offer(p, sample);
            end
          end
          STIM_SCHEDULE: begin
            if (schedule[p].size() != 0 && schedule[p][0].at <= cycle) begin
              offer(p, schedule[p].pop_front());
            end
          end
          default: ;
        endcase
      end

      // Model the table
      if (ready_mode == READY_TABLE) begin
        rmw_ready <= (cycle + 1 >= table_free_at) && !(cycle + 1 >= blocked_from && cycle + 1 < blocked_until);
      end else begin
        rmw_ready <= ($urandom_range(0, 99) < 60);
      end
    end
  end

  // Wait until every taken sample has reached the table
  task automatic drain(input string phase);
    int idle;
    idle = 0;
    while (idle < 50) begin
      @(posedge clk);
      if (drift_valid != '0 || rmw_valid || dut.u_queue.count != 0 || dut.sample_valid_reg ||
          dut.push_valid_reg || dut.inflight_reg)
        idle = 0;
      else idle++;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (taken_values[s].size() != 0 && table_value[s] != int'(taken_values[s][$])) begin
        $error("%s: port %0d onu %0d holds %0d, last sample %0d", phase, s / ONUS_PER_PORT,
               s % ONUS_PER_PORT, table_value[s], taken_values[s][$]);
        errors++;
      end
      if (writes_per_slot[s] > taken_values[s].size()) begin
        $error("%s: port %0d onu %0d written %0d times for %0d samples", phase, s / ONUS_PER_PORT,
               s % ONUS_PER_PORT, writes_per_slot[s], taken_values[s].size());
        errors++;
      end
      if (dut.pending_reg[s]) begin
        $error("%s: slot %0d still marked waiting", phase, s);
        errors++;
      end

      // A write that matched an earlier equal value covers the rest too
      next_value[s] = taken_values[s].size();
    end
    backlog = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (drift_written[p*32+:32] != taken[p]) begin
        $error("%s: port %0d counter %0d, samples taken %0d", phase, p, drift_written[p*32+:32],
               taken[p]);
        errors++;
      end
    end
  endtask

  // Build the densest legal cluster on every port at once: 255 bursts at
  // the end of a frame and 256 at the start of the next, all ports aligned
  task automatic build_cluster(input longint start);
    sample_t sample;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < CLUSTER_BURSTS; k++) begin
        sample.at = start + (longint'(k) * BURST_WORDS * FRAME_CYCLES + FRAME_WORDS - 1) / FRAME_WORDS;
        sample.onu = {3'(p), 8'((k + 1) % ONUS_PER_PORT)};
        sample.offset = 9'($urandom_range(0, 16)) - 9'd8;
        sample.eqd = 18'($urandom_range(1000, 200000));
        schedule[p].push_back(sample);
      end
    end
  endtask

  initial begin
    longint start;
    longint pass_start;
    int lost;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    $display("tb_rng_drift: random samples on %0d lanes with a slow table", NUM_PORTS);
    stim_mode = STIM_RANDOM;
    repeat (20000) @(posedge clk);
    stim_mode = STIM_OFF;

    // The lanes ask every cycle here, so the queue must still drain meanwhile
    $display("tb_rng_drift: %0d writes while samples came every cycle", writes);
    if (writes < 2000) begin
      $error("random: only %0d writes while samples came", writes);
      errors++;
    end
    drain("random");
    lost = 0;
    for (int p = 0; p < NUM_PORTS; p++) lost += taken[p];
    $display("tb_rng_drift: %0d writes for %0d samples, %0d replaced while waiting", writes, lost,
             coalesced);

    for (int round = 0; round < 3; round++) begin
      hazard_onus = (round == 0) ? 1 : (round == 1) ? 4 : 16;
      $display("tb_rng_drift: back-to-back samples on %0d ONUs a port", hazard_onus);
      stim_mode = STIM_HAZARD;
      repeat (3000) @(posedge clk);
      stim_mode = STIM_OFF;
      drain("back-to-back");
    end

    // The table runs at its full rate with pass-1 reads shutting it out
    $display("tb_rng_drift: worst-case cluster, %0d bursts of %0d words on every port",
             CLUSTER_BURSTS, BURST_WORDS);
    backlog = 0;
    backlog_max = 0;
    queue_max = 0;
    ready_mode = READY_TABLE;
    start = cycle + 10;
    build_cluster(start);
    stim_mode = STIM_SCHEDULE;
    pass_start = start + (longint'(CLUSTER_BURSTS / 2) * BURST_WORDS * FRAME_CYCLES) / FRAME_WORDS;
    for (int port = 0; port < PASS_PORTS; port++) begin
      wait (cycle >= pass_start);
      blocked_from = pass_start;
      blocked_until = pass_start + PASS1_CYCLES;
      pass_start += PASS1_CYCLES + PASS2_CYCLES;
    end
    wait (schedule[NUM_PORTS-1].size() == 0);
    stim_mode = STIM_OFF;
    drain("worst case");
    lost = 0;
    for (int p = 0; p < NUM_PORTS; p++) lost += dropped[p];
    $display("tb_rng_drift: %0d samples waited at most, %0d ONUs queued at most, %0d dropped",
             backlog_max, queue_max, lost);
    if (lost != 0) begin
      $error("worst case: %0d samples dropped", lost);
      errors++;
    end
    if (queue_max > SLOTS) begin
      $error("worst case: %0d ONUs queued, more than %0d", queue_max, SLOTS);
      errors++;
    end
    if (backlog_max < 500) begin
      $error("worst case: only %0d samples waited, the table was not the bottleneck", backlog_max);
      errors++;
    end

    $display("tb_rng_drift: %0d writes checked", writes);
    if (errors != 0 || writes < 1000) $fatal(1, "tb_rng_drift: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
