// Ranging and discovery unit testbench

`include "eld_defs.vh"

module tb_rng;

  localparam int NUM_PORTS = 8;
  localparam int ONUS_PER_PORT = 128;
  localparam int ONU_MASK = ONUS_PER_PORT - 1;
  localparam int FIFO_DEPTH = 16;
  localparam int EQD_MAX = 262143;

  // Response shapes
  localparam int DISC_GOOD = 0;
  localparam int DISC_GOOD_UPPER = 1;
  localparam int DISC_BAD = 2;
  localparam int DISC_TRUNC = 3;
  localparam int DISC_LONG = 4;
  localparam int RANGE_GOOD = 5;
  localparam int RANGE_ALIAS = 6;
  localparam int RANGE_WRONG = 7;
  localparam int RANGE_BAD = 8;
  localparam int RANGE_TRUNC = 9;
  localparam int RANGE_LONG = 10;
  localparam int OTHER_KIND = 11;
  localparam int SHAPES = 12;

  // Outcomes
  localparam int OUT_NONE = 0;
  localparam int OUT_DISC = 1;
  localparam int OUT_RANGE = 2;

  // Modes
  localparam int READY_RANDOM = 0;
  localparam int READY_LOW = 1;
  localparam int READY_HIGH = 2;
  localparam int POP_NONE = 0;
  localparam int POP_RANDOM = 1;
  localparam int POP_FAST = 2;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Stimulus
  logic [NUM_PORTS-1:0] lane_disc_valid = '0;
  logic [64*NUM_PORTS-1:0] lane_disc_sn = '0;
  logic [16*NUM_PORTS-1:0] lane_disc_xr = '0;
  logic [32*NUM_PORTS-1:0] lane_disc_frame = '0;
  logic [NUM_PORTS-1:0] lane_range_valid = '0;
  logic [8*NUM_PORTS-1:0] lane_range_onu = '0;
  logic [16*NUM_PORTS-1:0] lane_range_xr = '0;
  logic [NUM_PORTS-1:0] drift_valid = '0;
  logic [NUM_PORTS-1:0] drift_ready;
  logic [11*NUM_PORTS-1:0] drift_onu = '0;
  logic [9*NUM_PORTS-1:0] drift_offset = '0;
  logic [18*NUM_PORTS-1:0] drift_eqd = '0;
  logic [17:0] eqd_target = '0;
  logic rmw_valid;
  logic rmw_ready = 1'b0;
  logic [2:0] rmw_port;
  logic [7:0] rmw_onu;
  logic [17:0] rmw_eqd;
  logic disc_valid;
  logic [63:0] disc_sn;
  logic [2:0] disc_port;
  logic [15:0] disc_position;
  logic [31:0] disc_frame;
  logic disc_pop = 1'b0;
  logic [15:0] disc_dropped;
  logic [32*NUM_PORTS-1:0] drift_written;

  eld_rng #(
      .NUM_PORTS    (NUM_PORTS),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .eqd_target    (eqd_target),
      .s_disc_valid  (lane_disc_valid),
      .s_disc_sn     (lane_disc_sn),
      .s_disc_xr     (lane_disc_xr),
      .s_disc_frame  (lane_disc_frame),
      .s_range_valid (lane_range_valid),
      .s_range_onu   (lane_range_onu),
      .s_range_xr    (lane_range_xr),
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
      .disc_valid    (disc_valid),
      .disc_sn       (disc_sn),
      .disc_port     (disc_port),
      .disc_position (disc_position),
      .disc_frame    (disc_frame),
      .disc_pop      (disc_pop),
      .disc_dropped  (disc_dropped),
      .drift_written (drift_written)
  );

  typedef struct packed {
    bit [31:0] gap;
    bit [1:0]  kind;
    bit [7:0]  onu;
    bit [31:0] frame;
    bit [15:0] delim;
    bit [3:0]  index;
    bit [31:0] data;
    bit [31:0] tag;
    bit        done;
  } word_t;

  typedef struct packed {
    bit [63:0] sn;
    bit [2:0]  port;
    bit [15:0] delim;
    bit [31:0] frame;
  } disc_t;

  typedef struct packed {
    bit [2:0]  port;
    bit [7:0]  onu;
    bit [17:0] eqd;
  } write_t;

  // Words waiting per lane and what each response should give, scored on
  // the word that completes it
  word_t lane_words[NUM_PORTS][$];
  int lane_idle[NUM_PORTS];
  int tag_outcome[int];
  disc_t tag_disc[int];
  write_t tag_write[int];
  int next_tag = 0;

  // Scoreboard
  disc_t disc_expected[NUM_PORTS][$];
  write_t range_expected[NUM_PORTS][$];
  longint range_time[NUM_PORTS][$];
  int range_passed[NUM_PORTS][$];
  // Drift values taken per ONU, the first not yet covered by a write, and
  // the value of the last drift write
  int unsigned drift_values[NUM_PORTS*ONUS_PER_PORT][$];
  int drift_next[NUM_PORTS*ONUS_PER_PORT];
  int drift_table[NUM_PORTS*ONUS_PER_PORT];
  int drift_taken[NUM_PORTS];
  disc_t disc_log[$];
  int write_log[$];
  bit log_writes = 1'b0;
  longint cycle = 0;
  int disc_skipped = 0;
  int errors = 0;

  // Totals for the summary
  int disc_checked = 0;
  int range_checked = 0;
  int drift_checked = 0;
  int shape_count[SHAPES];

  // Modes set by the test sequence
  int ready_mode = READY_RANDOM;
  int pop_mode = POP_FAST;
  bit drift_on = 1'b0;
  int reset_cycles = 5;
  bit reset_seen = 1'b0;
  bit tight_words = 1'b0;
  int eqd_target_values[4] = '{0, 1200, EQD_MAX, 77777};

  // CRC-16/CCITT over the top n bits of msg, MSB first
  function automatic bit [15:0] crc16(input bit [95:0] msg, input int n);
    bit [15:0] crc;
    bit feedback;
    crc = 16'hFFFF;
    for (int i = n - 1; i >= 0; i--) begin
      feedback = crc[15] ^ msg[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic int sat_eqd(input int target, input int delim);
    int round_trip;
    int value;
    round_trip = delim - 17;
    if (round_trip < 0) round_trip = 0;
    value = target - round_trip;
    if (value < 0) value = 0;
    if (value > EQD_MAX) value = EQD_MAX;
    return value;
  endfunction

  function automatic int drift_abs(input int eqd, input int offset);
    int value;
    value = eqd - offset;
    if (value < 0) value = 0;
    if (value > EQD_MAX) value = EQD_MAX;
    return value;
  endfunction

  function automatic bit [15:0] random_delim();
    case ($urandom_range(
        0, 3
    ))
      0: return 16'($urandom_range(0, 40));
      1: return 16'($urandom_range(0, 4000));
      2: return 16'($urandom_range(60000, 65535));
      default: return 16'($urandom);
    endcase
  endfunction

  // Queue one word for a lane
  task automatic queue_word(input int lane, input int gap, input bit [1:0] kind,
                            input bit [7:0] onu, input bit [31:0] frame, input bit [15:0] delim,
                            input int index, input bit [31:0] data, input int tag, input bit done);
    word_t word;
    word.gap   = gap;
    word.kind  = kind;
    word.onu   = onu;
    word.frame = frame;
    word.delim = delim;
    word.index = (index > 15) ? 4'hF : 4'(index);
    word.data  = data;
    word.tag   = tag;
    word.done  = done;
    lane_words[lane].push_back(word);
  endtask

  // Queue a response of the given shape, after gap idle cycles
  task automatic queue_response(input int lane, input int shape, input int gap);
    bit [95:0] words;
    bit [31:0] frame;
    bit [15:0] delim;
    bit [7:0] target;
    bit [7:0] onu;
    bit [1:0] kind;
    int count;
    int tag;
    int flip;
    int step;
    frame = $urandom;
    delim = random_delim();
    target = 8'($urandom);
    tag = next_tag++;
    tag_outcome[tag] = OUT_NONE;
    shape_count[shape]++;
    if (shape <= DISC_LONG) begin
      kind = `ELD_WIN_DISCOVERY;
      words[95:32] = {$urandom, $urandom};
      words[31:16] = (shape == DISC_GOOD_UPPER) ? 16'($urandom_range(1, 65535)) : 16'h0000;
      words[15:0] = crc16(96'(words[95:16]), 80);
      count = 3;
      if (shape == DISC_BAD) begin
        flip = $urandom_range(0, 95);
        words[flip] = !words[flip];
      end else if (shape == DISC_TRUNC) begin
        count = $urandom_range(1, 2);
      end else if (shape == DISC_LONG) begin
        count = $urandom_range(4, 18);
      end
      if (shape == DISC_GOOD || shape == DISC_GOOD_UPPER || shape == DISC_LONG) begin
        tag_outcome[tag] = OUT_DISC;
        tag_disc[tag] = {words[95:32], 3'(lane), delim, frame};
      end
    end else if (shape == OTHER_KIND) begin
      kind = ($urandom_range(0, 1) == 0) ? `ELD_WIN_QUIET : 2'd3;
      words[95:32] = {24'h000000, target, $urandom};
      words[31:16] = 16'h0000;
      words[15:0] = crc16(96'(words[95:16]), 80);
      count = 3;
    end else begin
      kind = `ELD_WIN_RANGING;
      onu  = target;
      if (shape == RANGE_ALIAS) begin
        onu = target ^ 8'(ONUS_PER_PORT);
      end else if (shape == RANGE_WRONG) begin
        onu = target ^ 8'($urandom_range(1, ONU_MASK));
      end
      words[95:64] = {($urandom_range(0, 7) == 0) ? 24'($urandom) : 24'h000000, onu};
      words[63:48] = 16'h0000;
      words[47:32] = crc16(96'(words[95:48]), 48);
      words[31:0] = $urandom;
      count = 2;
      if (shape == RANGE_BAD) begin
        flip = 32 + $urandom_range(0, 63);
        words[flip] = !words[flip];
      end else if (shape == RANGE_TRUNC) begin
        count = 1;
      end else if (shape == RANGE_LONG) begin
        count = $urandom_range(3, 18);
      end
      if (shape == RANGE_GOOD || shape == RANGE_ALIAS || shape == RANGE_LONG) begin
        tag_outcome[tag] = OUT_RANGE;
        tag_write[tag]   = {3'(lane), target & 8'(ONU_MASK), 18'(sat_eqd(eqd_target, delim))};
      end
    end
    for (int i = 0; i < count; i++) begin
      step = (i == 0) ? gap : (!tight_words && ($urandom_range(0, 99) < 30)) ? 1 : 0;
      queue_word(lane, step, kind, target, frame, delim, i, (i < 3) ? words[95-32*i-:32] : $urandom,
                 tag, i == ((kind == `ELD_WIN_RANGING) ? 1 : 2));
    end
  endtask

  function automatic int random_shape();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 22) return DISC_GOOD;
    if (pick < 26) return DISC_GOOD_UPPER;
    if (pick < 34) return DISC_BAD;
    if (pick < 42) return DISC_TRUNC;
    if (pick < 46) return DISC_LONG;
    if (pick < 62) return RANGE_GOOD;
    if (pick < 66) return RANGE_ALIAS;
    if (pick < 74) return RANGE_WRONG;
    if (pick < 82) return RANGE_BAD;
    if (pick < 88) return RANGE_TRUNC;
    if (pick < 94) return RANGE_LONG;
    return OTHER_KIND;
  endfunction

  function automatic bit lanes_idle();
    for (int l = 0; l < NUM_PORTS; l++) begin
      if (lane_words[l].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int disc_pending();
    int total = 0;
    for (int l = 0; l < NUM_PORTS; l++) total += disc_expected[l].size();
    return total;
  endfunction

  // An ONU waits until the table holds its last drift value
  function automatic int drift_waiting(input int port);
    int total = 0;
    for (int s = port * ONUS_PER_PORT; s < (port + 1) * ONUS_PER_PORT; s++) begin
      if (drift_values[s].size() != 0 && drift_table[s] != int'(drift_values[s][$])) total++;
    end
    return total;
  endfunction

  function automatic int writes_pending();
    int total = 0;
    for (int l = 0; l < NUM_PORTS; l++) total += range_expected[l].size() + drift_waiting(l);
    return total;
  endfunction

  // A drift write carries a value taken for its ONU since the value of the
  // previous drift write, never an older one
  function automatic int drift_match(input write_t write);
    int slot;
    slot = int'(write.port) * ONUS_PER_PORT + int'(write.onu);
    if (int'(write.onu) >= ONUS_PER_PORT) return -1;
    for (int i = drift_next[slot]; i < drift_values[slot].size(); i++) begin
      if (drift_values[slot][i] == write.eqd) return i;
    end
    return -1;
  endfunction

  // Match a popped discovery entry; earlier ones of its port were dropped
  task automatic check_pop(input disc_t entry);
    int found;
    int p;
    p = int'(entry.port);
    found = -1;
    for (int i = 0; i < disc_expected[p].size(); i++) begin
      if (disc_expected[p][i] == entry) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      $error("discovery entry not expected: port %0d sn %h position %0d frame %h", p, entry.sn,
             entry.delim, entry.frame);
      errors++;
    end else begin
      disc_skipped += found;
      for (int i = 0; i <= found; i++) void'(disc_expected[p].pop_front());
      disc_checked++;
    end
    disc_log.push_back(entry);
  endtask

  // Match a table write against the ranging and drift scoreboards
  task automatic check_write(input write_t write);
    int p;
    int slot;
    p = int'(write.port);
    if (range_expected[p].size() != 0 && range_expected[p][0] == write) begin
      if (range_passed[p][0] > 1) begin
        $error("port %0d: %0d drift writes went ahead of a waiting ranging write", p,
               range_passed[p][0]);
        errors++;
      end
      void'(range_expected[p].pop_front());
      void'(range_time[p].pop_front());
      void'(range_passed[p].pop_front());
      range_checked++;
      if (log_writes) write_log.push_back(OUT_RANGE);
    end else if (drift_match(write) >= 0) begin
      slot = p * ONUS_PER_PORT + int'(write.onu);
      drift_next[slot] = drift_match(write) + 1;
      drift_table[slot] = int'(write.eqd);
      for (int l = 0; l < NUM_PORTS; l++) begin
        for (int i = 0; i < range_time[l].size(); i++) begin
          if (range_time[l][i] < cycle) range_passed[l][i]++;
        end
      end
      drift_checked++;
      if (log_writes) write_log.push_back(OUT_NONE);
    end else begin
      $error(
          "unexpected write: port %0d onu %0d eqd %0d (%0d ranging and %0d drift writes waiting)",
          p, write.onu, write.eqd, range_expected[p].size(), drift_waiting(p));
      errors++;
    end
  endtask

  task automatic clear_scoreboard();
    for (int l = 0; l < NUM_PORTS; l++) begin
      lane_words[l].delete();
      lane_idle[l] = 0;
      disc_expected[l].delete();
      range_expected[l].delete();
      range_time[l].delete();
      range_passed[l].delete();
      drift_taken[l] = 0;
    end
    for (int s = 0; s < NUM_PORTS * ONUS_PER_PORT; s++) begin
      drift_values[s].delete();
      drift_next[s] = 0;
      drift_table[s] = -1;
    end
    disc_skipped = 0;
  endtask

  // Drive and score on every edge
  always @(posedge clk) begin
    bit hold;
    word_t word;
    cycle++;

    // Score what this edge takes
    if (!rst) begin
      if (rmw_valid && rmw_ready) check_write({rmw_port, rmw_onu, rmw_eqd});
      if (disc_pop && disc_valid) check_pop({disc_sn, disc_port, disc_position, disc_frame});
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (drift_valid[p] && drift_ready[p]) begin
          drift_values[p*ONUS_PER_PORT+int'(drift_onu[p*11+:8])].push_back(
              drift_abs(drift_eqd[p*18+:18], $signed(drift_offset[p*9+:9])));
          drift_taken[p]++;
        end
      end
    end

    // Reset lasts reset_cycles edges and loses everything in flight
    hold = (reset_cycles > 0);
    if (hold) begin
      if (!rst) clear_scoreboard();
      reset_cycles--;
      reset_seen = 1'b1;
    end
    rst <= hold;

    // Lanes: the supervisor lane checks each response and hands over only the
    // good discovery responses and the ranged ONUs, on the word that ends them
    for (int l = 0; l < NUM_PORTS; l++) begin
      lane_disc_valid[l]  <= 1'b0;
      lane_range_valid[l] <= 1'b0;
      if (!hold && lane_words[l].size() != 0) begin
        if (lane_idle[l] < lane_words[l][0].gap) begin
          lane_idle[l]++;
        end else begin
          word = lane_words[l].pop_front();
          lane_idle[l] = 0;
          if (word.done && tag_outcome[word.tag] == OUT_DISC) begin
            lane_disc_valid[l] <= 1'b1;
            lane_disc_sn[64*l+:64] <= tag_disc[word.tag].sn;
            lane_disc_xr[16*l+:16] <= word.delim;
            lane_disc_frame[32*l+:32] <= word.frame;
            disc_expected[l].push_back(tag_disc[word.tag]);
          end
          if (word.done && tag_outcome[word.tag] == OUT_RANGE) begin
            lane_range_valid[l] <= 1'b1;
            lane_range_onu[8*l+:8] <= word.onu;
            lane_range_xr[16*l+:16] <= word.delim;
            range_expected[l].push_back(tag_write[word.tag]);
            range_time[l].push_back(cycle + 1);
            range_passed[l].push_back(0);
          end
        end
      end
    end

    // Drift samples, held until taken
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (hold || (drift_valid[p] && drift_ready[p] && !rst)) drift_valid[p] <= 1'b0;
      if (!hold && drift_on && (!drift_valid[p] || (drift_ready[p] && !rst)) && $urandom_range(
              0, 3
          ) == 0) begin
        drift_valid[p] <= 1'b1;
        drift_onu[p*11+:11] <= {3'(p), 8'($urandom_range(0, ONU_MASK))};
        drift_offset[p*9+:9] <= 9'($urandom_range(0, 511));
        drift_eqd[p*18+:18] <= ($urandom_range(
            0, 3
        ) == 0) ? 18'($urandom_range(
            0, 200
        )) : ($urandom_range(
            0, 3
        ) == 0) ? 18'(EQD_MAX - $urandom_range(
            0, 200
        )) : 18'($urandom);
      end
    end

    // Table and register block
    case (ready_mode)
      READY_LOW: rmw_ready <= 1'b0;
      READY_HIGH: rmw_ready <= 1'b1;
      default: rmw_ready <= ($urandom_range(0, 99) < 60);
    endcase
    disc_pop <= 1'b0;
    if (!hold && !disc_pop && disc_valid &&
        ((pop_mode == POP_FAST) || (pop_mode == POP_RANDOM && $urandom_range(
            0, 99
        ) < 10))) begin
      disc_pop <= 1'b1;
    end
  end

  task automatic wait_quiet(input int extra);
    while (!lanes_idle()) @(posedge clk);
    repeat (extra) @(posedge clk);
  endtask

  task automatic random_traffic(input int responses, input int min_gap, input int max_gap);
    for (int l = 0; l < NUM_PORTS; l++) begin
      for (int r = 0; r < responses; r++) begin
        queue_response(l, random_shape(), $urandom_range(min_gap, max_gap));
      end
    end
  endtask

  task automatic check_dropped(input string phase);
    if (int'(disc_dropped) != disc_skipped + disc_pending()) begin
      $error(
          "%s: %0d discovery responses dropped, scoreboard counts %0d skipped and %0d never popped",
          phase, disc_dropped, disc_skipped, disc_pending());
      errors++;
    end
  endtask

  int base;
  int burst_lane;
  int good_sent;
  disc_t sent[$];

  initial begin
    $display("tb_rng: %0d lanes, %0d ONUs per port", NUM_PORTS, ONUS_PER_PORT);
    foreach (drift_table[s]) drift_table[s] = -1;

    // Check the scoreboard CRC against the published check value
    if (crc16(96'("123456789"), 72) != 16'h29B1) begin
      $fatal(1, "tb_rng: scoreboard CRC gives %h for the check string", crc16(96'("123456789"), 72
             ));
    end

    wait (reset_cycles == 0);
    @(posedge clk);

    // Mixed responses on every lane, popped fast enough that nothing drops
    foreach (eqd_target_values[i]) begin
      eqd_target = 18'(eqd_target_values[i]);
      $display("tb_rng: mixed responses, EQD_TARGET %0d, drift on, random table ready", eqd_target);
      drift_on   = 1'b1;
      ready_mode = READY_RANDOM;
      pop_mode   = POP_FAST;
      random_traffic(120, 18, 80);
      wait_quiet(100);
      if (disc_dropped != 16'd0) begin
        $error("mixed phase: %0d responses dropped with the FIFO popped fast", disc_dropped);
        errors++;
      end
      check_dropped("mixed phase");
    end

    // Reset in mid-traffic, then a response and a sample in the first cycle after it
    $display("tb_rng: reset under traffic");
    eqd_target = 18'd5000;
    random_traffic(40, 18, 60);
    repeat (1500) @(posedge clk);
    reset_cycles = 4;
    wait (rst == 1'b1);
    @(posedge clk);
    @(negedge clk);
    if (rmw_valid || disc_valid || disc_dropped != 16'd0 || drift_written != '0) begin
      $error("reset: outputs not idle (rmw %b, discovery %b, dropped %0d)", rmw_valid, disc_valid,
             disc_dropped);
      errors++;
    end
    queue_response(3, DISC_GOOD, 0);
    queue_response(5, RANGE_GOOD, 0);
    wait (rst == 1'b0);
    random_traffic(20, 18, 60);
    wait_quiet(100);
    check_dropped("reset phase");

    // Fill the FIFO with responses one at a time: the first 16 stay
    $display("tb_rng: FIFO full, responses in turn");
    drift_on   = 1'b0;
    ready_mode = READY_HIGH;
    pop_mode   = POP_FAST;
    wait_quiet(60);
    pop_mode = POP_NONE;
    repeat (4) @(posedge clk);
    base = int'(disc_dropped);
    disc_log.delete();
    sent.delete();
    good_sent = 0;
    while (good_sent < FIFO_DEPTH + 9) begin
      burst_lane = $urandom_range(0, NUM_PORTS - 1);
      if ($urandom_range(0, 3) == 0) begin
        queue_response(burst_lane, DISC_BAD, 0);
      end else begin
        queue_response(burst_lane, DISC_GOOD, 0);
        sent.push_back(tag_disc[next_tag-1]);
        good_sent++;
      end
      wait_quiet(12);
    end
    repeat (10) @(posedge clk);
    if (int'(disc_dropped) - base != good_sent - FIFO_DEPTH) begin
      $error("FIFO full: %0d dropped, expected %0d", int'(disc_dropped) - base,
             good_sent - FIFO_DEPTH);
      errors++;
    end
    pop_mode = POP_FAST;
    wait (!disc_valid);
    repeat (4) @(posedge clk);
    if (disc_log.size() != FIFO_DEPTH) begin
      $error("FIFO full: %0d entries popped, expected %0d", disc_log.size(), FIFO_DEPTH);
      errors++;
    end
    for (int i = 0; i < disc_log.size() && i < FIFO_DEPTH; i++) begin
      if (disc_log[i] != sent[i]) begin
        $error("FIFO full: entry %0d is port %0d sn %h, expected port %0d sn %h", i,
               disc_log[i].port, disc_log[i].sn, sent[i].port, sent[i].sn);
        errors++;
      end
    end
    check_dropped("FIFO full phase");

    // Every lane completes in one cycle with room for four
    $display("tb_rng: FIFO full, every lane at once");
    pop_mode = POP_NONE;
    base = int'(disc_dropped);
    for (int i = 0; i < FIFO_DEPTH - 4; i++) begin
      queue_response(i % NUM_PORTS, DISC_GOOD, 0);
      wait_quiet(12);
    end
    tight_words = 1'b1;
    for (int l = 0; l < NUM_PORTS; l++) queue_response(l, DISC_GOOD, 0);
    tight_words = 1'b0;
    wait_quiet(20);
    if (int'(disc_dropped) - base != NUM_PORTS - 4) begin
      $error("FIFO full at once: %0d dropped, expected %0d", int'(disc_dropped) - base,
             NUM_PORTS - 4);
      errors++;
    end
    pop_mode = POP_FAST;
    wait (!disc_valid);
    repeat (4) @(posedge clk);
    check_dropped("simultaneous phase");

    // Ranging writes go ahead of a full drift queue
    $display("tb_rng: ranging ahead of queued drift writes");
    ready_mode = READY_LOW;
    drift_on   = 1'b1;
    eqd_target = 18'($urandom);
    repeat (200) @(posedge clk);
    drift_on = 1'b0;
    queue_response(1, RANGE_GOOD, 0);
    queue_response(4, RANGE_GOOD, 0);
    queue_response(6, RANGE_ALIAS, 0);
    wait_quiet(40);
    write_log.delete();
    log_writes = 1'b1;
    ready_mode = READY_HIGH;
    repeat (60) @(posedge clk);
    log_writes = 1'b0;
    if (write_log.size() < 8) begin
      $error("priority: only %0d writes after release", write_log.size());
      errors++;
    end else begin
      base = 0;
      for (int i = 0; i < 4; i++) if (write_log[i] == OUT_RANGE) base++;
      if (base != 3 || write_log[1] != OUT_RANGE || write_log[2] != OUT_RANGE || write_log[3] != OUT_RANGE) begin
        $error(
            "priority: writes after release were %0d %0d %0d %0d, expected drift then three ranging",
            write_log[0], write_log[1], write_log[2], write_log[3]);
        errors++;
      end
    end

    // Responses back to back on every lane, closer than a preamble allows
    $display("tb_rng: back-to-back responses, random pops and table ready");
    ready_mode = READY_RANDOM;
    pop_mode   = POP_RANDOM;
    drift_on   = 1'b1;
    for (int l = 0; l < NUM_PORTS; l++) begin
      for (int r = 0; r < 40; r++) begin
        queue_response(l, ($urandom_range(0, 3) == 0) ? DISC_BAD : DISC_GOOD, $urandom_range(0, 2));
      end
    end
    wait_quiet(20);
    pop_mode = POP_FAST;
    random_traffic(20, 18, 40);
    wait_quiet(200);
    check_dropped("back-to-back phase");

    // Drain and close the books; up to every ONU can be waiting
    drift_on   = 1'b0;
    ready_mode = READY_HIGH;
    base = 0;
    while (base < 200) begin
      @(posedge clk);
      base = rmw_valid ? 0 : base + 1;
    end
    if (!lanes_idle()) begin
      $error("lanes still hold words");
      errors++;
    end
    if (writes_pending() != 0) begin
      $error("%0d table writes never seen", writes_pending());
      errors++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (drift_written[p*32+:32] != 32'(drift_taken[p])) begin
        $error("port %0d: drift counter %0d, samples taken %0d", p, drift_written[p*32+:32],
               drift_taken[p]);
        errors++;
      end
    end
    check_dropped("end");
    $display(
        "tb_rng: %0d discovery entries, %0d ranging writes, %0d drift writes checked, %0d dropped since reset",
        disc_checked, range_checked, drift_checked, disc_dropped);
    for (int s = 0; s < SHAPES; s++) begin
      if (shape_count[s] == 0) begin
        $error("response shape %0d never sent", s);
        errors++;
      end
    end
    if (disc_checked < 500 || range_checked < 300 || drift_checked < 1000 || disc_dropped == 0) begin
      $error("too little checked");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_rng: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
