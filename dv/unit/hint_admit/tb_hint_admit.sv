// Hint admission testbench

`include "eld_defs.vh"

// One build of the admission unit against a model of the specification's
// Hint frame and Admission rules, with the frame core, the DBA's pass and the
// hint table played around it
module tb_hint_admit_bench #(
    parameter int    NUM_PORTS       = 2,
    parameter int    ALLOCS_PER_PORT = 64,
    parameter string NAME            = "small"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int HALF = 32768;

  logic        rst;
  logic        init_done;
  logic        s_axis_hint_tvalid;
  logic        s_axis_hint_tready;
  logic [63:0] s_axis_hint_tdata;
  logic        frame_tick;
  logic [31:0] frame_number;
  logic [ 1:0] map_lead;
  logic        tick_advance;
  logic        pass_running;
  logic        pass_hint_active;
  logic        pass_hint_slot;
  logic [ 1:0] hint_clear_pending;
  logic [15:0] hint_frame;
  logic        hint_wr_valid;
  logic        hint_wr_ready;
  logic [ 2:0] hint_wr_port;
  logic [ 9:0] hint_wr_index;
  logic        hint_wr_slot;
  logic [31:0] hint_wr_data;
  logic [ 1:0] hint_write_pending;
  logic [31:0] count_admitted;
  logic [31:0] count_late;
  logic [31:0] count_range;

  eld_hint_admit #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dut (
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

  function automatic void fail(string what);
    $error("%s: %s", NAME, what);
    errors++;
  endfunction

  function automatic int lead_of(logic [1:0] lead);
    return (lead > 2) ? 2 : int'(lead);
  endfunction

  // ------------------------------------------------------------------
  // Stimulus controls, set by the test thread
  // ------------------------------------------------------------------
  int          cyc;
  bit          source_auto;
  int          gap_percent;
  int          late_percent;
  int          far_percent;
  int          bad_percent;
  bit          auto_ticks;
  int          frame_min;
  int          frame_max;
  int          frame_length;
  int          since_tick;
  bit          dba_on;
  int          pass_min;
  int          pass_max;
  int          hold_percent;
  int          fair_percent;
  int          clear_tail_percent;
  bit          tick_req;
  bit          dir_tick;
  logic [63:0] dir_beats     [$];
  logic [31:0] preset_frame;
  logic [31:0] jump_frames;
  bit          taken_last;

  // ------------------------------------------------------------------
  // Model of the specification: hint frame, decision, counters and the
  // writes that admitted hints owe the table
  // ------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]  port;
    logic [9:0]  index;
    logic        slot;
    logic [31:0] data;
  } write_t;

  logic [15:0] m_hint_frame;
  bit          m_valid;
  logic [63:0] m_beat;
  bit          m_waited;
  bit          m_waited_pass;
  logic [31:0] m_admitted;
  logic [31:0] m_late;
  logic [31:0] m_range;
  int          m_owed         [2];
  write_t      m_writes       [$];
  bit          m_tick_before;
  logic [15:0] m_frame_before;

  // Coverage of the cases the test must reach
  int          cov_admit;
  int          cov_late;
  int          cov_range_distance;
  int          cov_range_port;
  int          cov_range_index;
  int          cov_wait_far;
  int          cov_wait_pass;
  int          cov_pass_release;
  int          cov_late_after_wait;
  int          cov_tick_last;
  int          cov_tick_first;
  int          cov_full;
  int          cov_clear_block;
  int          cov_back_to_back;
  int          cov_reset_held;
  int          cov_wrap;
  int          cov_open_reads;

  function automatic void model_reset();
    m_hint_frame  = 16'd1;
    m_valid       = 0;
    m_waited      = 0;
    m_waited_pass = 0;
    m_admitted    = 0;
    m_late        = 0;
    m_range       = 0;
    m_owed[0]     = 0;
    m_owed[1]     = 0;
    m_writes.delete();
    m_tick_before = 0;
  endfunction

  function automatic bit alloc_bad(logic [63:0] beat, output bit by_port);
    int port = int'(beat[`ELD_HINT_ALLOC_MSB:`ELD_HINT_ALLOC_MSB-2]);
    int index = int'(beat[`ELD_HINT_ALLOC_MSB-3:`ELD_HINT_ALLOC_LSB]);
    by_port = (port >= NUM_PORTS);
    return (port >= NUM_PORTS) || (index >= ALLOCS_PER_PORT);
  endfunction

  // Outcome of the held hint in this cycle: 0 waits, 1 admitted, 2 late, 3 out
  // of range. A hint is not decided while the queue of 4 writes is full.
  function automatic int outcome(bit full, bit reading, bit slot, output bit blocked_by_pass);
    logic [15:0] frame = m_beat[`ELD_HINT_FRAME_MSB:`ELD_HINT_FRAME_LSB];
    logic [15:0] distance = frame - m_hint_frame;
    bit by_port;
    blocked_by_pass = 0;
    if (full) return 0;
    if (int'(distance) >= HALF) return 2;
    if (int'(distance) >= `ELD_HINT_AHEAD || alloc_bad(m_beat, by_port)) return 3;
    if (int'(distance) >= `ELD_HINT_NEXT) return 0;
    if (reading && (slot == frame[0])) begin
      blocked_by_pass = 1;
      return 0;
    end
    return 1;
  endfunction

  // ------------------------------------------------------------------
  // Played surroundings: the frame core steps the frame number at each
  // tick; the DBA's pass starts the cycle after a tick that finds it idle,
  // reads its hint parity once nothing of it is owed and may leave clears
  // open a little past its end; a stored injection in the table holds
  // writes for a few cycles after the write that takes it
  // ------------------------------------------------------------------
  bit dba_open;
  bit dba_hints;
  bit dba_no_ports;
  int pass_left;
  int reads_left;
  int clear_left[2];
  int hold_left;

  // Check and step everything once a cycle, the model first
  always @(posedge clk) begin
    bit blocked;
    int result;
    bit expect_ready;
    write_t seen;
    logic [15:0] frame;
    logic [15:0] target;
    logic [15:0] step;
    bit full;
    bit advance;

    if (rst) begin
      if (s_axis_hint_tready !== 1'b0) fail("tready high in reset");
      if (m_valid || m_owed[0] != 0 || m_owed[1] != 0) cov_reset_held++;
      model_reset();
      taken_last <= 0;
    end else begin
      // Decide the held hint against this cycle's hint frame
      full = (m_owed[0] + m_owed[1] == 4);
      result = m_valid ? outcome(full, pass_hint_active, pass_hint_slot, blocked) : 0;
      target = frame_number[15:0] + 16'd2 + 16'(lead_of(map_lead));
      step = target - m_hint_frame;
      advance = frame_tick && int'(step) >= 1 && int'(step) < HALF;
      expect_ready = init_done && (!m_valid || result != 0);
      frame = m_beat[`ELD_HINT_FRAME_MSB:`ELD_HINT_FRAME_LSB];

      // Compare every output with the model
      if (s_axis_hint_tready !== expect_ready)
        fail($sformatf("cycle %0d: tready %b, expected %b", cyc, s_axis_hint_tready, expect_ready));
      if (tick_advance !== advance)
        fail($sformatf("cycle %0d: tick_advance %b, expected %b", cyc, tick_advance, advance));
      if (hint_frame !== m_hint_frame)
        fail($sformatf("cycle %0d: hint_frame %0d, expected %0d", cyc, hint_frame, m_hint_frame));
      if (count_admitted !== m_admitted || count_late !== m_late || count_range !== m_range)
        fail($sformatf("cycle %0d: counts %0d %0d %0d, expected %0d %0d %0d", cyc, count_admitted,
                       count_late, count_range, m_admitted, m_late, m_range));
      if (hint_write_pending !== {m_owed[1] != 0, m_owed[0] != 0})
        fail($sformatf("cycle %0d: write pending %b, owed %0d %0d", cyc, hint_write_pending, m_owed[1],
                       m_owed[0]));

      // Check each table write against the oldest one owed
      if (hint_wr_valid && hint_wr_ready) begin
        seen = '{hint_wr_port, hint_wr_index, hint_wr_slot, hint_wr_data};
        if (m_writes.size() == 0) begin
          fail($sformatf("cycle %0d: table write with none owed", cyc));
        end else begin
          if (seen !== m_writes[0])
            fail($sformatf("cycle %0d: table write %h, expected %h", cyc, seen, m_writes[0]));
          m_owed[m_writes[0].slot]--;
          void'(m_writes.pop_front());
        end
      end
      if ((hint_clear_pending[0] && m_owed[0] != 0) || (hint_clear_pending[1] && m_owed[1] != 0))
        cov_clear_block++;

      // Apply the decision
      if (m_valid) begin
        case (result)
          0: begin
            if (full) cov_full++;
            else if (blocked) cov_wait_pass++;
            else cov_wait_far++;
            m_waited = 1;
            m_waited_pass |= blocked;
          end
          1: begin
            m_admitted++;
            cov_admit++;
            m_writes.push_back('{m_beat[`ELD_HINT_ALLOC_MSB:`ELD_HINT_ALLOC_MSB-2],
                                 m_beat[`ELD_HINT_ALLOC_MSB-3:`ELD_HINT_ALLOC_LSB], frame[0],
                                 {1'b1, 7'd0, frame[7:0], m_beat[15:0]}});
            m_owed[frame[0]]++;
            if (m_waited_pass) cov_pass_release++;
            // Admitted in a tick cycle although the tick moves the frame past it
            if (advance && int'(16'(frame - target)) >= HALF) cov_tick_last++;
          end
          2: begin
            m_late++;
            cov_late++;
            if (m_waited) cov_late_after_wait++;
            if (m_tick_before && frame == m_frame_before) cov_tick_first++;
          end
          default: begin
            bit by_port;
            m_range++;
            if (!alloc_bad(m_beat, by_port)) cov_range_distance++;
            else if (by_port) cov_range_port++;
            else cov_range_index++;
          end
        endcase
        if (result != 0) m_valid = 0;
      end

      // Take a beat
      taken_last <= s_axis_hint_tvalid && expect_ready;
      if (s_axis_hint_tvalid && expect_ready) begin
        if (taken_last) cov_back_to_back++;
        m_valid = 1;
        m_beat = s_axis_hint_tdata;
        m_waited = 0;
        m_waited_pass = 0;
      end

      // Move the hint frame at a tick
      m_tick_before = frame_tick;
      m_frame_before = m_hint_frame;
      if (advance) begin
        if (target < m_hint_frame) cov_wrap++;
        m_hint_frame = target;
      end
    end

    // Frame core
    if (rst) begin
      frame_tick   <= 1'b0;
      frame_number <= preset_frame;
    end else begin
      frame_tick <= tick_req;
      if (tick_req) frame_number <= frame_number + 32'd1;
      else if (jump_frames != 0) frame_number <= frame_number + jump_frames;
    end

    // DBA pass
    if (rst) begin
      pass_running <= 1'b0;
      pass_hint_active <= 1'b0;
      pass_hint_slot <= 1'b0;
      dba_open = 0;
      pass_left = 0;
      reads_left = 0;
      clear_left[0] = 0;
      clear_left[1] = 0;
      hint_clear_pending <= 2'b00;
    end else begin
      // No write of the parity that the pass reads or whose clears are open
      if (hint_wr_valid && hint_wr_ready) begin
        if (pass_hint_active && dba_open && hint_wr_slot == pass_hint_slot)
          fail($sformatf("cycle %0d: write to parity %0d while the pass reads it", cyc, hint_wr_slot));
        if (hint_clear_pending[hint_wr_slot])
          fail($sformatf("cycle %0d: write to parity %0d with clears open", cyc, hint_wr_slot));
      end

      for (int p = 0; p < 2; p++) begin
        if (clear_left[p] > 0) clear_left[p]--;
      end
      if (pass_running) begin
        if (dba_hints && !dba_open && !dba_no_ports && !hint_write_pending[pass_hint_slot]) begin
          // Every hint admitted before this cycle for this parity is in the table
          if (m_owed[pass_hint_slot] != 0) fail($sformatf("cycle %0d: pass reads with hints owed", cyc));
          dba_open = 1;
          cov_open_reads++;
        end else if (dba_open && reads_left > 0) begin
          reads_left--;
          clear_left[pass_hint_slot] = $urandom_range(1, 4);
        end
        if (pass_left > 0) pass_left--;
        if (pass_left == 0 && (dba_open || dba_no_ports || !dba_hints) && reads_left == 0) begin
          pass_running <= 1'b0;
          pass_hint_active <= 1'b0;
          // Leave a clear open past the pass end now and then
          if (dba_open && $urandom_range(99) < clear_tail_percent) begin
            clear_left[pass_hint_slot] = $urandom_range(1, 3);
          end
        end
      end else if (frame_tick && dba_on && init_done) begin
        // Only a pass whose tick advances the hint frame uses the hint table
        dba_hints = tick_advance;
        pass_running <= 1'b1;
        pass_hint_active <= tick_advance;
        pass_hint_slot <= 1'((frame_number + 32'd1 + 32'(lead_of(map_lead))) & 32'd1);
        dba_open = 0;
        dba_no_ports = ($urandom_range(9) == 0);
        pass_left = $urandom_range(pass_min, pass_max);
        reads_left = (dba_no_ports || !dba_hints) ? 0 : $urandom_range(0, 6);
      end
      hint_clear_pending <= {clear_left[1] > 0, clear_left[0] > 0};
    end

    // Hint table: a host or scrubber access takes a single cycle now and then,
    // and a stored injection holds writes for up to 4 cycles after the write
    // that takes it
    if (rst) begin
      hold_left = 0;
    end else if (hold_left > 0) begin
      hold_left--;
    end else if (hint_wr_valid && hint_wr_ready && $urandom_range(99) < hold_percent) begin
      hold_left = $urandom_range(1, 4);
    end else if ($urandom_range(99) < fair_percent) begin
      hold_left = 1;
    end
    hint_wr_ready <= !rst && hold_left == 0;

    cyc++;
  end

  // ------------------------------------------------------------------
  // Drivers, one step per cycle at the falling edge
  // ------------------------------------------------------------------
  function automatic logic [63:0] random_beat();
    logic [63:0] beat = {$urandom(), $urandom()};
    int pick = $urandom_range(99);
    int offset;
    if (pick < late_percent) offset = -$urandom_range(1, 4);
    else if (pick < late_percent + far_percent)
      offset = ($urandom_range(4) != 0) ? $urandom_range(2, 3) : $urandom_range(4, 24);
    else if (pick < late_percent + far_percent + 2) offset = $urandom_range(HALF - 3, HALF + 3);
    else offset = $urandom_range(0, 1);
    beat[`ELD_HINT_FRAME_MSB:`ELD_HINT_FRAME_LSB] = m_hint_frame + 16'(offset);
    if ($urandom_range(99) >= bad_percent) begin
      beat[`ELD_HINT_ALLOC_MSB:`ELD_HINT_ALLOC_MSB-2] = 3'($urandom_range(NUM_PORTS - 1));
      beat[`ELD_HINT_ALLOC_MSB-3:`ELD_HINT_ALLOC_LSB] = 10'($urandom_range(ALLOCS_PER_PORT - 1));
    end
    return beat;
  endfunction

  task automatic step();
    @(negedge clk);
    if (!(s_axis_hint_tvalid && !taken_last)) begin
      s_axis_hint_tvalid = 1'b0;
      if (dir_beats.size() != 0) begin
        s_axis_hint_tvalid = 1'b1;
        s_axis_hint_tdata  = dir_beats.pop_front();
      end else if (source_auto && $urandom_range(99) >= gap_percent) begin
        s_axis_hint_tvalid = 1'b1;
        s_axis_hint_tdata  = random_beat();
      end
    end
    tick_req = dir_tick;
    dir_tick = 0;
    if (auto_ticks) begin
      since_tick++;
      if (since_tick >= frame_length) begin
        tick_req = 1;
        since_tick = 0;
        frame_length = $urandom_range(frame_min, frame_max);
      end
    end
    jump_frames = 0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    int guard = 0;
    while ((s_axis_hint_tvalid || m_valid || m_writes.size() != 0 || pass_running) && guard < 2000) begin
      // Tick now and then, so that a hint for a later frame is reached
      if (guard % 20 == 19) dir_tick = 1;
      step();
      guard++;
    end
    if (guard == 2000) fail("hints never drained");
  endtask

  function automatic logic [63:0] beat_for(logic [15:0] frame, int port, int index);
    logic [63:0] beat = {$urandom(), $urandom()};
    beat[`ELD_HINT_FRAME_MSB:`ELD_HINT_FRAME_LSB] = frame;
    beat[`ELD_HINT_ALLOC_MSB:`ELD_HINT_ALLOC_MSB-2] = 3'(port);
    beat[`ELD_HINT_ALLOC_MSB-3:`ELD_HINT_ALLOC_LSB] = 10'(index);
    return beat;
  endfunction

  task automatic core_reset(int cycles, int init_cycles);
    step();
    rst = 1;
    init_done = 0;
    run(cycles);
    rst = 0;
    run(init_cycles);
    init_done = 1;
  endtask

  // Present a hint for the current hint frame in the cycle before a tick and
  // one in the tick's cycle, with the stream idle before
  task automatic around_tick(bit back_to_back);
    logic [15:0] frame;
    drain();
    run(3);
    frame = hint_frame;
    if (back_to_back) begin
      dir_beats.push_back(beat_for(frame, 0, 1));
      step();
    end
    dir_beats.push_back(beat_for(frame, 0, 2));
    dir_tick = 1;
    step();
    dir_beats.push_back(beat_for(frame, 0, 3));
    step();
    if (back_to_back) dir_beats.push_back(beat_for(frame, 0, 4));
    run(4);
  endtask

  initial begin
    done = 0;
    errors = 0;
    cyc = 0;
    rst = 1;
    init_done = 0;
    s_axis_hint_tvalid = 0;
    s_axis_hint_tdata = '0;
    map_lead = 2'd0;
    source_auto = 0;
    gap_percent = 0;
    late_percent = 10;
    far_percent = 15;
    bad_percent = 8;
    auto_ticks = 0;
    frame_min = 40;
    frame_max = 300;
    frame_length = 100;
    since_tick = 0;
    dba_on = 0;
    pass_min = 10;
    pass_max = 120;
    hold_percent = 0;
    fair_percent = 0;
    clear_tail_percent = 0;
    tick_req = 0;
    dir_tick = 0;
    preset_frame = 32'hFFFF_FFFF;
    jump_frames = 0;
    taken_last = 0;
    model_reset();

    $display("%s: reset and table initialization with a beat offered", NAME);
    run(4);
    rst = 0;
    dir_beats.push_back(beat_for(16'd1, 0, 0));
    run(30);
    init_done = 1;
    drain();

    // Without ticks a hint for a later frame would wait for good
    $display("%s: back-to-back hints without ticks or passes", NAME);
    source_auto = 1;
    gap_percent = 0;
    far_percent = 0;
    run(600);
    $display("%s: hints with random gaps", NAME);
    gap_percent = 50;
    run(600);

    $display("%s: back-to-back hints meeting held writes", NAME);
    gap_percent = 0;
    late_percent = 0;
    hold_percent = 30;
    fair_percent = 10;
    run(400);
    late_percent = 10;
    far_percent = 15;
    hold_percent = 0;
    fair_percent = 0;

    $display("%s: ticks without passes, with lead changes", NAME);
    auto_ticks = 1;
    frame_min = 5;
    frame_max = 40;
    for (int n = 0; n < 40; n++) begin
      if ($urandom_range(3) == 0) map_lead = 2'($urandom);
      gap_percent = $urandom_range(0, 80);
      run($urandom_range(20, 120));
    end

    $display("%s: passes, held writes and open clears", NAME);
    dba_on = 1;
    hold_percent = 3;
    fair_percent = 3;
    clear_tail_percent = 30;
    frame_min = 30;
    frame_max = 250;
    for (int n = 0; n < 150; n++) begin
      if ($urandom_range(7) == 0) map_lead = 2'($urandom);
      gap_percent = $urandom_range(0, 70);
      far_percent = $urandom_range(0, 30);
      run($urandom_range(50, 300));
    end

    $display("%s: the cycle before a tick and the tick's own cycle", NAME);
    source_auto = 0;
    auto_ticks = 0;
    dba_on = 0;
    hold_percent = 0;
    fair_percent = 0;
    for (int n = 0; n < 24; n++) begin
      map_lead = 2'(n % 3);
      around_tick(n % 2 == 1);
    end

    $display("%s: a raised lead passes waiting hints", NAME);
    for (int n = 0; n < 12; n++) begin
      map_lead = 2'd0;
      dir_tick = 1;
      run(3);
      dir_beats.push_back(beat_for(hint_frame + 16'd2, 1, 5));
      run(5);
      // A lead of 1 brings the hint frame onto the hint, 2 and 3 move it past
      map_lead = (n % 4 == 0) ? 2'd1 : 2'(2 + n % 2);
      dir_tick = 1;
      run(6);
      drain();
    end

    $display("%s: waits released by the end of a pass", NAME);
    dba_on = 1;
    pass_min = 20;
    pass_max = 60;
    for (int n = 0; n < 12; n++) begin
      map_lead = 2'(n % 3);
      dir_tick = 1;
      run(3);
      // The pass reads the parity of frame_number + 1 + lead, which is H + 1 at a steady lead
      dir_beats.push_back(beat_for(hint_frame + 16'd1, 0, 6));
      dir_beats.push_back(beat_for(hint_frame, 0, 7));
      run(80);
      drain();
    end

    $display("%s: core resets in the middle of the stream", NAME);
    source_auto = 1;
    auto_ticks = 1;
    hold_percent = 3;
    fair_percent = 3;
    frame_min = 30;
    frame_max = 150;
    for (int n = 0; n < 10; n++) begin
      gap_percent = $urandom_range(0, 50);
      run($urandom_range(40, 400));
      core_reset($urandom_range(1, 5), $urandom_range(0, 30));
    end
    run(500);

    $display("%s: hint frames across the 16-bit wrap", NAME);
    preset_frame = 32'h0000_7FF0;
    core_reset(2, 5);
    preset_frame = 32'hFFFF_FFFF;
    frame_min = 10;
    frame_max = 40;
    run(200);
    // Move the frame number outside a tick, as if many frames had passed
    for (int n = 0; n < 3; n++) begin
      step();
      jump_frames = 32'h0000_5FFF;
      run(150);
    end
    run(1500);

    source_auto = 0;
    auto_ticks = 0;
    dba_on = 0;
    drain();
    run(20);

    $display("%s: %0d admitted, %0d late, %0d out of range (%0d distance, %0d port, %0d index)", NAME,
             cov_admit, cov_late, cov_range_distance + cov_range_port + cov_range_index,
             cov_range_distance, cov_range_port, cov_range_index);
    $display("%s: waits %0d far, %0d pass, %0d full; %0d released by a pass end, %0d late after a wait",
             NAME, cov_wait_far, cov_wait_pass, cov_full, cov_pass_release, cov_late_after_wait);
    $display("%s: %0d admitted in a tick's cycle, %0d late in the cycle after, %0d back to back", NAME,
             cov_tick_last, cov_tick_first, cov_back_to_back);
    $display("%s: %0d resets with a hint held or owed, %0d wraps, %0d reads opened, %0d cycles of blocked clears",
             NAME, cov_reset_held, cov_wrap, cov_open_reads, cov_clear_block);
    // A full build has no allocation field beyond its range
    if (cov_admit < 1000 || cov_late < 100 || cov_range_distance < 20 ||
        (NUM_PORTS < 8 && cov_range_port < 10) || (ALLOCS_PER_PORT < 1024 && cov_range_index < 10) ||
        cov_wait_far < 100 || cov_wait_pass < 50 || cov_full < 10 ||
        cov_pass_release < 10 || cov_late_after_wait < 10 || cov_tick_last < 10 || cov_tick_first < 10 ||
        cov_back_to_back < 500 || cov_reset_held < 3 || cov_wrap < 1 || cov_open_reads < 50 ||
        cov_clear_block < 5)
      fail("stimulus too thin");
    done = 1;
  end

endmodule

module tb_hint_admit;

  logic clk;
  logic small_done;
  logic full_done;
  int   small_errors;
  int   full_errors;

  initial clk = 1'b0;
  always #1 clk = !clk;

  tb_hint_admit_bench #(
      .NUM_PORTS      (2),
      .ALLOCS_PER_PORT(64),
      .NAME           ("small build")
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .errors(small_errors)
  );

  tb_hint_admit_bench #(
      .NUM_PORTS      (8),
      .ALLOCS_PER_PORT(1024),
      .NAME           ("full build")
  ) u_full (
      .clk   (clk),
      .done  (full_done),
      .errors(full_errors)
  );

  `include "eld_hint_binds.svh"

  // The benches clear their done flags at time 0, before the first edge
  initial begin
    repeat (2) @(posedge clk);
    wait (small_done === 1'b1 && full_done === 1'b1);
    $display("%0d errors", small_errors + full_errors);
    if (small_errors + full_errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
