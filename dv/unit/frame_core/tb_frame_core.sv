// Core frame timing testbench

`include "eld_defs.vh"

module tb_frame_core;

  localparam int P = `ELD_MAX_PORTS;

  // An entry's frame-start flag becomes the tick this many cycles later
  localparam int TICK_LATENCY = 2;

  logic                         clk;
  logic                         rst;
  logic                         line_valid;
  logic [`ELD_LINE_ENTRY_W-1:0] line_entry;
  logic                         init_done;
  logic                         dba_enable;
  logic [                P-1:0] commit_pending;
  logic [                P-1:0] copy_busy;
  logic [                P-1:0] commit_taken;
  logic [                P-1:0] port_enable;
  logic [              2*P-1:0] window_kind;
  logic [              8*P-1:0] window_onu;
  logic [             16*P-1:0] window_length;
  logic [                P-1:0] window_taken;
  logic                         pass_busy;
  logic [                P-1:0] port_hold;
  logic [                P-1:0] port_stale;
  logic                         tick;
  logic                         pass_start;
  logic [                 31:0] frame_number;
  logic [                P-1:0] commit_apply;
  logic [             32*P-1:0] commit_frame;
  logic [                P-1:0] port_active;
  logic [              2*P-1:0] frame_window_kind;
  logic [              8*P-1:0] frame_window_onu;
  logic [             16*P-1:0] frame_window_length;

  eld_frame_core u_dut (
      .clk                (clk),
      .rst                (rst),
      .line_valid         (line_valid),
      .line_entry         (line_entry),
      .init_done          (init_done),
      .dba_enable         (dba_enable),
      .commit_pending     (commit_pending),
      .copy_busy          (copy_busy),
      .commit_taken       (commit_taken),
      .port_enable        (port_enable),
      .pass_busy          (pass_busy),
      .port_hold          (port_hold),
      .port_stale         (port_stale),
      .window_kind        (window_kind),
      .window_onu         (window_onu),
      .window_length      (window_length),
      .window_taken       (window_taken),
      .tick               (tick),
      .pass_start         (pass_start),
      .frame_number       (frame_number),
      .commit_apply       (commit_apply),
      .commit_frame       (commit_frame),
      .port_active        (port_active),
      .frame_window_kind  (frame_window_kind),
      .frame_window_onu   (frame_window_onu),
      .frame_window_length(frame_window_length)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int errors;
  int ticks_seen;
  int commits_applied;
  int commits_deferred;
  int windows_taken;

  function automatic void fail(string what);
    $error("%s", what);
    errors++;
  endfunction

  // ------------------------------------------------------------------
  // Register-side requests as the register block keeps them
  // ------------------------------------------------------------------
  logic [P-1:0] request_commit;
  logic [P-1:0] window_written;

  always @(posedge clk) begin
    if (rst) begin
      commit_pending <= '0;
    end else begin
      commit_pending <= (commit_pending & ~commit_taken) | request_commit;
      for (int p = 0; p < P; p++) begin
        if (window_taken[p] && !window_written[p]) window_kind[2*p+:2] <= 2'd0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Model: the Core frame tick section, with the tick TICK_LATENCY
  // cycles after the entry that carries the frame-start flag
  // ------------------------------------------------------------------
  int           entry_cycles  [$];
  int           cycle;
  logic [ 31:0] m_frame;
  logic [P-1:0] m_active;
  logic [ 31:0] m_commit_frame[P];
  logic [  1:0] m_kind        [P];
  logic [  7:0] m_onu         [P];
  logic [ 15:0] m_length      [P];
  logic         m_tick;
  logic         m_pass;
  logic [P-1:0] m_apply;

  function automatic void model_reset();
    m_frame  = 32'hFFFF_FFFF;
    m_active = '0;
    for (int p = 0; p < P; p++) begin
      m_commit_frame[p] = 0;
      m_kind[p] = 0;
      m_onu[p] = 0;
      m_length[p] = 0;
    end
    m_tick  = 0;
    m_pass  = 0;
    m_apply = 0;
    entry_cycles.delete();
  endfunction

  always @(posedge clk) begin
    logic take;
    logic [P-1:0] expect_commit;
    logic [P-1:0] expect_window;
    cycle++;
    if (rst) begin
      model_reset();
    end else begin
      // Compare the registered outputs
      if (tick !== m_tick) fail($sformatf("tick %b, expected %b", tick, m_tick));
      if (pass_start !== m_pass) fail($sformatf("pass_start %b, expected %b", pass_start, m_pass));
      if (frame_number !== m_frame) fail($sformatf("frame %h, expected %h", frame_number, m_frame));
      if (commit_apply !== m_apply)
        fail($sformatf("commit_apply %b, expected %b", commit_apply, m_apply));
      if (port_active !== m_active)
        fail($sformatf("port_active %b, expected %b", port_active, m_active));
      for (int p = 0; p < P; p++) begin
        if (commit_frame[32*p+:32] !== m_commit_frame[p])
          fail($sformatf(
               "port %0d commit frame %h, expected %h", p, commit_frame[32*p+:32], m_commit_frame[p]
               ));
        if ({frame_window_kind[2*p+:2], frame_window_onu[8*p+:8], frame_window_length[16*p+:16]}
            !== {m_kind[p], m_onu[p], m_length[p]})
          fail($sformatf("port %0d window latched wrong", p));
      end

      // The tick of an entry offered TICK_LATENCY cycles ago is decided in this cycle
      take = 0;
      expect_commit = 0;
      expect_window = 0;
      m_tick = 0;
      m_pass = 0;
      m_apply = 0;
      if (entry_cycles.size() != 0 && entry_cycles[0] == cycle - (TICK_LATENCY - 1)) begin
        void'(entry_cycles.pop_front());
        take = dba_enable && init_done;
        m_tick = 1;
        m_frame = m_frame + 1;
        m_active = port_enable;
        if (take) begin
          m_pass = 1;
          for (int p = 0; p < P; p++) begin
            // A commit waits while the copy-back or the pass is busy
            if (commit_pending[p] && !copy_busy[p] && !pass_busy) begin
              expect_commit[p]  = 1;
              m_commit_frame[p] = m_frame;
            end
            if (commit_pending[p] && (copy_busy[p] || pass_busy)) commits_deferred++;
            // A request waits while the pass is busy, the port is off, carries a
            // remainder or is skipped
            if (window_kind[2*p+:2] != 0 && !pass_busy && port_enable[p] && !port_hold[p] && !port_stale[p])
              expect_window[p] = 1;
            m_kind[p] = expect_window[p] ? window_kind[2*p+:2] : 2'd0;
            m_onu[p] = window_onu[8*p+:8];
            m_length[p] = window_length[16*p+:16];
          end
        end
        m_apply = expect_commit;
      end
      if (commit_taken !== expect_commit)
        fail($sformatf("commit_taken %b, expected %b", commit_taken, expect_commit));
      if (window_taken !== expect_window)
        fail($sformatf("window_taken %b, expected %b", window_taken, expect_window));
      commits_applied += $countones(expect_commit);
      windows_taken += $countones(expect_window);
      if (m_tick) ticks_seen++;

      // Remember this cycle's frame start
      if (line_valid && line_entry[`ELD_LINE_FRAME_START]) entry_cycles.push_back(cycle);
    end
  end

  // Frame number moves exactly at ticks
  a_frame_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> frame_number == $past(
      frame_number
  ) + 32'(tick));
  a_pass_needs_tick :
  assert property (@(posedge clk) disable iff (rst) pass_start |-> tick);
  a_apply_needs_pass :
  assert property (@(posedge clk) disable iff (rst) commit_apply != 0 |-> pass_start);
  a_no_busy_apply :
  assert property (@(posedge clk) disable iff (rst) (commit_taken & copy_busy) == 0);

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------
  int frame_length;
  int since_start;
  int valid_percent;

  // Line entries at about the line rate, a frame start every frame_length entries
  task automatic run_entries(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      request_commit = 0;
      window_written = 0;
      line_valid = ($urandom_range(99) < valid_percent);
      line_entry = {$urandom(), $urandom()};
      line_entry[`ELD_LINE_FRAME_START] = 1'b0;
      if (line_valid) begin
        since_start++;
        if (since_start >= frame_length) begin
          since_start = 0;
          line_entry[`ELD_LINE_FRAME_START] = 1'b1;
        end
      end
    end
    @(negedge clk);
    line_valid = 0;
  endtask

  task automatic set_window(int p, logic [1:0] kind);
    @(negedge clk);
    window_written[p] = 1;
    window_kind[2*p+:2] = kind;
    window_onu[8*p+:8] = 8'($urandom);
    window_length[16*p+:16] = 16'($urandom);
  endtask

  task automatic request_commits(logic [P-1:0] ports);
    @(negedge clk);
    request_commit = ports;
    @(negedge clk);
    request_commit = 0;
  endtask

  initial begin
    int start_ticks;
    errors = 0;
    cycle = 0;
    ticks_seen = 0;
    commits_applied = 0;
    commits_deferred = 0;
    windows_taken = 0;
    frame_length = 40;
    since_start = 30;
    valid_percent = 65;
    rst = 1;
    line_valid = 0;
    line_entry = '0;
    init_done = 0;
    dba_enable = 0;
    copy_busy = 0;
    port_enable = 0;
    window_kind = 0;
    window_onu = 0;
    window_length = 0;
    request_commit = 0;
    window_written = 0;
    pass_busy = 0;
    port_hold = 0;
    port_stale = 0;
    model_reset();
    repeat (3) @(negedge clk);
    if (frame_number !== 32'hFFFF_FFFF) fail("frame number in reset");
    rst = 0;

    $display("ticks while the DBA is off or tables initialize");
    port_enable = 8'hA5;
    request_commits(8'h0F);
    set_window(3, 2'd1);
    run_entries(200);
    dba_enable = 1;
    run_entries(150);
    dba_enable = 0;
    init_done  = 1;
    run_entries(150);
    if (commit_pending !== 8'h0F) fail("commit taken without a pass");
    if (window_kind[7:6] !== 2'd1) fail("window taken without a pass");
    $display("  %0d ticks, frame %0d", ticks_seen, frame_number);

    $display("commits and copy-back deferral");
    dba_enable = 1;
    copy_busy  = 8'h05;
    run_entries(100);
    if (commit_pending !== 8'h05) fail("busy ports were not deferred");
    copy_busy = 8'h01;
    run_entries(100);
    copy_busy = 8'h00;
    run_entries(100);
    if (commit_pending !== 8'h00) fail("deferred commits never applied");

    $display("window latching");
    for (int p = 0; p < P; p++) set_window(p, 2'(p % 3));
    port_enable = 8'h3C;
    run_entries(100);
    set_window(5, 2'd2);
    run_entries(100);

    $display("random requests, enables and busy copy-backs");
    for (int n = 0; n < 600; n++) begin
      frame_length  = $urandom_range(1, 30);
      valid_percent = $urandom_range(40, 100);
      if ($urandom_range(3) == 0) request_commits(8'($urandom));
      if ($urandom_range(1) == 0) set_window($urandom_range(P - 1), 2'($urandom_range(3)));
      if ($urandom_range(4) == 0) copy_busy = 8'($urandom);
      if ($urandom_range(4) == 0) port_enable = 8'($urandom);
      if ($urandom_range(5) == 0) pass_busy = ($urandom_range(7) == 0);
      if ($urandom_range(5) == 0) port_hold = 8'($urandom) & 8'($urandom) & 8'($urandom);
      if ($urandom_range(5) == 0) port_stale = 8'($urandom) & 8'($urandom) & 8'($urandom);
      if ($urandom_range(9) == 0) dba_enable = !dba_enable;
      if ($urandom_range(19) == 0) init_done = !init_done;
      run_entries($urandom_range(1, 60));
    end

    $display("frame starts on back-to-back entries");
    frame_length  = 1;
    valid_percent = 100;
    run_entries(20);

    $display("reset under traffic and a frame start in the first cycle after it");
    frame_length = 10;
    fork
      run_entries(40);
      begin
        repeat (17) @(negedge clk);
        rst = 1;
      end
    join
    @(negedge clk);
    rst = 0;
    start_ticks = ticks_seen;
    line_valid = 1;
    line_entry = '0;
    line_entry[`ELD_LINE_FRAME_START] = 1'b1;
    @(negedge clk);
    line_valid = 0;
    repeat (4) @(negedge clk);
    if (ticks_seen != start_ticks + 1 || frame_number !== 32'd0) begin
      fail("frame start in the first cycle after reset did not give frame 0");
    end

    $display("%0d ticks, %0d commits applied, %0d deferrals, %0d windows taken, %0d errors",
             ticks_seen, commits_applied, commits_deferred, windows_taken, errors);
    if (ticks_seen < 200 || commits_applied < 20 || commits_deferred < 5 || windows_taken < 20)
      fail("stimulus too thin");
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
