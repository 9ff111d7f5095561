// Report ingest testbench

`include "eld_defs.vh"

module tb_ingest;

  localparam int P = 8;

  // Report kinds the generator builds
  localparam int GOOD = 0;
  localparam int MISSING = 1;
  localparam int FEC = 2;
  localparam int CRC = 3;
  localparam int ALLOC = 4;
  localparam int CLAMP = 5;
  localparam int MISSING_AND_CRC = 6;
  localparam int FEC_AND_CRC = 7;
  localparam int CRC_AND_ALLOC = 8;
  localparam int KINDS = 9;

  typedef struct {
    bit          boundary;
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] frame;
    logic [12:0] galloc;
    bit          missing;
    bit          fec;
    bit          rate;
  } item_t;

  typedef struct {
    bit          boundary;
    logic [31:0] frame;
    bit          need_write;
    logic [9:0]  index;
    bit          slot;
    logic [31:0] data;
    bit          need_event;
    logic [7:0]  ierr;
    logic [63:0] addr;
  } expect_t;

  logic            clk;
  logic            rst;
  logic [   P-1:0] s_rpt_valid;
  logic [   P-1:0] s_rpt_ready;
  logic [32*P-1:0] s_rpt_word0;
  logic [32*P-1:0] s_rpt_word1;
  logic [32*P-1:0] s_rpt_frame;
  logic [13*P-1:0] s_rpt_galloc;
  logic [   P-1:0] s_rpt_missing;
  logic [   P-1:0] s_rpt_fec;
  logic [   P-1:0] s_rpt_rate;
  logic [   P-1:0] s_bnd_valid;
  logic [   P-1:0] s_bnd_ready;
  logic [32*P-1:0] s_bnd_frame;
  logic [22*P-1:0] occ_max;
  logic [22*P-1:0] occ_max25;
  logic            m_wr_valid;
  logic            m_wr_ready;
  logic [     2:0] m_wr_port;
  logic [     9:0] m_wr_index;
  logic            m_wr_slot;
  logic [    31:0] m_wr_data;
  logic            m_ev_valid;
  logic            m_ev_ready;
  logic [     3:0] m_ev_record;
  logic [     1:0] m_ev_sev;
  logic [     7:0] m_ev_ierr;
  logic [    63:0] m_ev_addr;
  logic            m_ev_covered;
  logic [32*P-1:0] reports_written;
  logic [32*P-1:0] reports_discarded;
  logic [32*P-1:0] barrier_frame;
  logic            line_up;
  logic            frame_tick;
  logic [    31:0] frame_number;

  eld_ingest #(
      .NUM_PORTS(P)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .s_rpt_valid      (s_rpt_valid),
      .s_rpt_ready      (s_rpt_ready),
      .s_rpt_word0      (s_rpt_word0),
      .s_rpt_word1      (s_rpt_word1),
      .s_rpt_frame      (s_rpt_frame),
      .s_rpt_galloc     (s_rpt_galloc),
      .s_rpt_missing    (s_rpt_missing),
      .s_rpt_fec        (s_rpt_fec),
      .s_rpt_rate       (s_rpt_rate),
      .s_bnd_valid      (s_bnd_valid),
      .s_bnd_ready      (s_bnd_ready),
      .s_bnd_frame      (s_bnd_frame),
      .occ_max          (occ_max),
      .occ_max25        (occ_max25),
      .line_up          (line_up),
      .frame_tick       (frame_tick),
      .frame_number     (frame_number),
      .m_wr_valid       (m_wr_valid),
      .m_wr_ready       (m_wr_ready),
      .m_wr_port        (m_wr_port),
      .m_wr_index       (m_wr_index),
      .m_wr_slot        (m_wr_slot),
      .m_wr_data        (m_wr_data),
      .m_ev_valid       (m_ev_valid),
      .m_ev_ready       (m_ev_ready),
      .m_ev_record      (m_ev_record),
      .m_ev_sev         (m_ev_sev),
      .m_ev_ierr        (m_ev_ierr),
      .m_ev_addr        (m_ev_addr),
      .m_ev_covered     (m_ev_covered),
      .reports_written  (reports_written),
      .reports_discarded(reports_discarded),
      .barrier_frame    (barrier_frame)
  );

  bind eld_ingest eld_ingest_checker #(
      .NUM_PORTS(NUM_PORTS)
  ) u_checker (
      .clk          (clk),
      .rst          (rst),
      .s_rpt_valid  (s_rpt_valid),
      .s_rpt_ready  (s_rpt_ready),
      .s_bnd_valid  (s_bnd_valid),
      .s_bnd_ready  (s_bnd_ready),
      .m_wr_valid   (m_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_port    (m_wr_port),
      .m_wr_index   (m_wr_index),
      .m_wr_slot    (m_wr_slot),
      .m_wr_data    (m_wr_data),
      .m_ev_valid   (m_ev_valid),
      .m_ev_ready   (m_ev_ready),
      .m_ev_ierr    (m_ev_ierr),
      .m_ev_addr    (m_ev_addr),
      .barrier_frame(barrier_frame),
      .frame_number (frame_number),
      .a_valid      (a_valid_reg),
      .a_boundary   (a_boundary_reg),
      .a_frame      (a_frame_reg)
  );

  // Grant order and fairness on the eight-port instance
  int order_errors;
  int order_grants;
  int order_full_grants;
  int order_wraps;

  tb_ingest_order #(
      .NUM_PORTS(P)
  ) u_order (
      .clk        (clk),
      .rst        (rst),
      .request    (s_rpt_valid | s_bnd_valid),
      .grant      (s_rpt_ready | s_bnd_ready),
      .errors     (order_errors),
      .grants     (order_grants),
      .full_grants(order_full_grants),
      .wraps      (order_wraps)
  );

  // Instances whose port counts are not a power of two or are the small build's
  logic rotation_start;
  logic rotation_done [2];
  int   rotation_errors [2];

  tb_ingest_rotation #(
      .NUM_PORTS(2)
  ) u_rotation_2 (
      .clk   (clk),
      .start (rotation_start),
      .done  (rotation_done[0]),
      .errors(rotation_errors[0])
  );

  tb_ingest_rotation #(
      .NUM_PORTS(3)
  ) u_rotation_3 (
      .clk   (clk),
      .start (rotation_start),
      .done  (rotation_done[1]),
      .errors(rotation_errors[1])
  );

  item_t          inputs        [    P] [$];
  expect_t        expected      [    P] [$];
  int             written       [    P];
  int             discarded     [    P];
  int             kind_count    [KINDS];
  int             errors;
  int             write_percent;
  int             event_percent;
  int             valid_percent;
  logic    [31:0] barrier_seen  [    P];
  int             drain_cycles;
  bit             restarted     [int];
  bit             line_was_down;
  bit             follow_boundaries;
  logic           entry_start;
  logic           entry_start_reg;
  int             restart_written;
  int             restart_discarded;
  int             clamp_count   [    2];

  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  // CRC-16/CCITT written from the polynomial, bit by bit
  function automatic logic [15:0] crc16(input logic [47:0] bits);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int k = 47; k >= 0; k--) begin
      logic feedback;
      feedback = value[15] ^ bits[k];
      value = {value[14:0], 1'b0};
      if (feedback) value = value ^ 16'h1021;
    end
    return value;
  endfunction

  // Give the core's frame number and tick as the frame core does: the tick
  // two cycles after the frame-start entry. While the earlier phases run, the
  // number follows the latest boundary taken instead.
  always @(posedge clk) begin
    if (rst) begin
      entry_start_reg <= 1'b0;
      frame_tick <= 1'b0;
      frame_number <= '1;
    end else begin
      entry_start_reg <= entry_start;
      frame_tick <= entry_start_reg;
      if (entry_start_reg) begin
        frame_number <= frame_number + 32'd1;
      end else if (follow_boundaries) begin
        for (int p = 0; p < P; p++) begin
          if (s_bnd_valid[p] && s_bnd_ready[p] && (s_bnd_frame[32*p+:32] - frame_number) < 32'h8000_0000) begin
            frame_number <= s_bnd_frame[32*p+:32];
          end
        end
      end
    end
  end

  // Start the next frame. A line reset since the last start makes it a
  // restarted frame, unless the entry comes in the cycle that the line falls.
  task automatic start_frame(bit fall_now);
    logic [31:0] frame;
    string note;
    frame = frame_number + 32'd1;
    restarted[int'(frame)] = line_was_down;
    line_was_down = fall_now;
    entry_start = 1'b1;
    if (fall_now) line_up = 1'b0;
    @(negedge clk);
    entry_start = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (frame_number !== frame) begin
      $error("testbench frame number %0d, expected %0d", frame_number, frame);
      errors++;
    end
    note = "";
    if (restarted[int'(frame)]) note = {note, " after a line reset"};
    if (fall_now) note = {note, ", and the line falls with its entry"};
    $display("[%0t] frame %0d starts%s", $time, frame, note);
  endtask

  // Hold the line down, then give the entries one cycle to come back
  task automatic line_reset(int cycles);
    line_up = 1'b0;
    line_was_down = 1'b1;
    repeat (cycles) @(negedge clk);
    line_up = 1'b1;
    @(negedge clk);
  endtask

  function automatic bit is_restarted(logic [31:0] frame);
    return restarted.exists(int'(frame)) && restarted[int'(frame)];
  endfunction

  // Build one report of a kind and its expected outcome, at a given or a
  // random received rate, with a given occupancy when occupancy_set is not
  // negative, which then decides between good and clamped
  function automatic void add_report(int port, int kind, logic [31:0] frame, int rate = -1,
                                     int occupancy_set = -1);
    item_t it;
    expect_t ex;
    logic [23:0] occupancy;
    logic [12:0] galloc;
    logic [21:0] limit;
    int bit_index;
    it.rate = (rate < 0) ? 1'($urandom_range(0, 1)) : 1'(rate);
    limit = it.rate ? occ_max25[22*port+:22] : occ_max[22*port+:22];
    galloc = 13'(port * 1024 + $urandom_range(0, 1023));
    occupancy = (kind == CLAMP) ? 24'(limit) + 24'($urandom_range(1, 1000)) :
        24'($urandom_range(0, int'(limit)));
    if (occupancy_set >= 0) begin
      occupancy = 24'(occupancy_set);
      kind = (occupancy > 24'(limit)) ? CLAMP : GOOD;
      if (kind == CLAMP) clamp_count[it.rate]++;
    end
    it.boundary = 1'b0;
    it.frame = frame;
    it.galloc = galloc;
    it.word0 = {3'b000, galloc, occupancy[23:8]};
    it.word1 = {occupancy[7:0], 8'h00, 16'h0000};

    // Zero fields are covered by the CRC and not otherwise checked
    if (kind == GOOD && $urandom_range(0, 3) == 0) begin
      it.word0[31:29] = 3'($urandom());
      it.word1[23:16] = 8'($urandom());
    end
    it.word1[15:0] = crc16({it.word0, it.word1[31:16]});
    it.missing = (kind == MISSING || kind == MISSING_AND_CRC);
    it.fec = (kind == FEC || kind == FEC_AND_CRC);
    if (kind == CRC || kind == MISSING_AND_CRC || kind == FEC_AND_CRC || kind == CRC_AND_ALLOC) begin
      bit_index = $urandom_range(0, 15);
      it.word1[bit_index] = !it.word1[bit_index];
    end
    if (kind == ALLOC || kind == CRC_AND_ALLOC) begin
      bit_index = 16 + $urandom_range(0, 12);
      it.word0[bit_index] = !it.word0[bit_index];
      if (kind == ALLOC) it.word1[15:0] = crc16({it.word0, it.word1[31:16]});
    end
    inputs[port].push_back(it);
    kind_count[kind]++;

    ex.boundary = 1'b0;
    ex.frame = frame;
    ex.need_write = (kind == GOOD || kind == CLAMP) && !is_restarted(frame);
    ex.index = galloc[9:0];
    ex.slot = frame[0];
    ex.data = {1'b1, frame[7:0], 1'b0, (kind == CLAMP) ? limit : occupancy[21:0]};
    ex.need_event = (kind != GOOD) && !(kind == CLAMP && is_restarted(frame));
    ex.addr = 64'(galloc);
    case (kind)
      MISSING, MISSING_AND_CRC: ex.ierr = `ELD_IERR_RPT_TRUNC;
      FEC, FEC_AND_CRC: ex.ierr = `ELD_IERR_RPT_FEC;
      CRC, CRC_AND_ALLOC: ex.ierr = `ELD_IERR_RPT_CRC;
      ALLOC: ex.ierr = `ELD_IERR_RPT_ALLOC;
      CLAMP: ex.ierr = `ELD_IERR_RPT_CLAMP;
      default: ex.ierr = 8'h00;
    endcase
    // A report that neither writes nor records leaves no trace but the count
    if (ex.need_write || ex.need_event) expected[port].push_back(ex);
    if (ex.need_write) written[port]++;
    else discarded[port]++;
    if (is_restarted(frame)) restart_discarded++;
    else if (ex.need_write) restart_written++;
  endfunction

  function automatic void add_boundary(int port, logic [31:0] frame);
    item_t   it;
    expect_t ex;
    it = '{boundary: 1'b1, frame: frame, default: '0};
    inputs[port].push_back(it);
    ex = '{boundary: 1'b1, frame: frame, default: '0};
    expected[port].push_back(ex);
  endfunction

  // Drive every port from its own list
  always @(posedge clk) begin
    if (rst) begin
      s_rpt_valid <= '0;
      s_bnd_valid <= '0;
    end else begin
      for (int p = 0; p < P; p++) begin
        if ((s_rpt_valid[p] && s_rpt_ready[p]) || (s_bnd_valid[p] && s_bnd_ready[p])) begin
          void'(inputs[p].pop_front());
          s_rpt_valid[p] <= 1'b0;
          s_bnd_valid[p] <= 1'b0;
        end
        if (!(s_rpt_valid[p] || s_bnd_valid[p]) || s_rpt_ready[p] || s_bnd_ready[p]) begin
          if (inputs[p].size() > 0 && $urandom_range(0, 99) < valid_percent) begin
            item_t it;
            it = inputs[p][0];
            s_rpt_valid[p] <= !it.boundary;
            s_bnd_valid[p] <= it.boundary;
            s_rpt_word0[32*p+:32] <= it.word0;
            s_rpt_word1[32*p+:32] <= it.word1;
            s_rpt_frame[32*p+:32] <= it.frame;
            s_rpt_galloc[13*p+:13] <= it.galloc;
            s_rpt_missing[p] <= it.missing;
            s_rpt_fec[p] <= it.fec;
            s_rpt_rate[p] <= it.rate;
            s_bnd_frame[32*p+:32] <= it.frame;
          end else begin
            s_rpt_valid[p] <= 1'b0;
            s_bnd_valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    m_wr_ready <= ($urandom_range(0, 99) < write_percent);
    m_ev_ready <= ($urandom_range(0, 99) < event_percent);
  end

  // Retire a port's head item once both of its outputs are seen
  function automatic void retire(int port);
    if (expected[port].size() > 0 && !expected[port][0].boundary && !expected[port][0].need_write
        && !expected[port][0].need_event) begin
      void'(expected[port].pop_front());
    end
  endfunction

  // The barrier register moves a cycle after its boundary completes, so look at it first
  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < P; p++) begin
        if (barrier_frame[32*p+:32] !== barrier_seen[p]) begin
          if (expected[p].size() == 0 || !expected[p][0].boundary
              || expected[p][0].frame !== barrier_frame[32*p+:32]) begin
            $error("port %0d: barrier moved to %0d with earlier reports not yet written", p,
                   barrier_frame[32*p+:32]);
            errors++;
          end else begin
            void'(expected[p].pop_front());
          end
          barrier_seen[p] = barrier_frame[32*p+:32];
        end
      end
      if (m_wr_valid && m_wr_ready) begin
        int p;
        p = int'(m_wr_port);
        if (expected[p].size() == 0 || expected[p][0].boundary || !expected[p][0].need_write) begin
          $error("port %0d: unexpected write index %0d data %h", p, m_wr_index, m_wr_data);
          errors++;
        end else begin
          if (expected[p][0].index !== m_wr_index || expected[p][0].slot !== m_wr_slot
              || expected[p][0].data !== m_wr_data) begin
            $error("port %0d: write index %0d slot %0d data %h, expected %0d %0d %h", p,
                   m_wr_index, m_wr_slot, m_wr_data, expected[p][0].index, expected[p][0].slot,
                   expected[p][0].data);
            errors++;
          end
          expected[p][0].need_write = 1'b0;
          retire(p);
        end
      end
      if (m_ev_valid && m_ev_ready) begin
        int p;
        p = int'(m_ev_record);
        if (p >= P || m_ev_sev !== `ELD_SEV_CE || m_ev_covered !== 1'b0) begin
          $error("event record %0d severity %0d", m_ev_record, m_ev_sev);
          errors++;
        end else if (expected[p].size() == 0 || expected[p][0].boundary || !expected[p][0].need_event) begin
          $error("port %0d: unexpected event %h addr %h", p, m_ev_ierr, m_ev_addr);
          errors++;
        end else begin
          if (expected[p][0].ierr !== m_ev_ierr || expected[p][0].addr !== m_ev_addr) begin
            $error("port %0d: event %h addr %h, expected %h %h", p, m_ev_ierr, m_ev_addr,
                   expected[p][0].ierr, expected[p][0].addr);
            errors++;
          end
          expected[p][0].need_event = 1'b0;
          retire(p);
        end
      end
    end
  end

  task automatic wait_drain(string name, int limit);
    int cycles;
    cycles = 0;
    forever begin
      bit empty;
      empty = 1'b1;
      for (int p = 0; p < P; p++)
      if (expected[p].size() != 0 || inputs[p].size() != 0) empty = 1'b0;
      if (empty) break;
      @(negedge clk);
      cycles++;
      if (cycles > limit) begin
        $error("%s: not drained after %0d cycles", name, limit);
        errors++;
        break;
      end
    end
    drain_cycles = cycles;
    $display("[%0t] %s drained in %0d cycles, errors %0d", $time, name, cycles, errors);
  endtask

  // Set the two limits of every port apart, then offer occupancies around both
  task automatic limits_by_rate();
    logic [21:0] saved [2][P];
    logic [21:0] limit10 [P] = '{22'd1000, 22'd400, 22'd0, 22'h3FFFFF, 22'h2AAAAA, 22'd16,
                                 22'd77777, 22'd5};
    logic [21:0] limit25 [P] = '{22'd400, 22'd1000, 22'h3FFFFF, 22'd0, 22'h111111, 22'd17,
                                 22'd3, 22'd77776};
    int reports;
    for (int p = 0; p < P; p++) begin
      saved[0][p] = occ_max[22*p+:22];
      saved[1][p] = occ_max25[22*p+:22];
      occ_max[22*p+:22] = limit10[p];
      occ_max25[22*p+:22] = limit25[p];
    end
    clamp_count[0] = 0;
    clamp_count[1] = 0;
    reports = 0;
    @(negedge clk);
    for (int f = 6; f < 8; f++) begin
      for (int p = 0; p < P; p++) begin
        int levels[$];
        levels = '{0, 1, 'h3FFFFF, 'h400000, 'hFFFFFF};
        for (int r = 0; r < 2; r++) begin
          int limit;
          limit = (r == 0) ? int'(limit10[p]) : int'(limit25[p]);
          levels.push_back(limit + 1);
          levels.push_back(limit);
          if (limit > 0) levels.push_back(limit - 1);
        end
        add_boundary(p, 32'(f));
        foreach (levels[i]) begin
          for (int r = 0; r < 2; r++) begin
            add_report(p, GOOD, 32'(f), (f == 6) ? r : 1 - r, levels[i]);
            reports++;
          end
        end
      end
    end
    wait_drain("limits by rate", 5000);
    $display("[%0t] limits by rate: %0d reports, %0d clamped at 10G and %0d at 25G", $time,
             reports, clamp_count[0], clamp_count[1]);
    for (int p = 0; p < P; p++) begin
      occ_max[22*p+:22] = saved[0][p];
      occ_max25[22*p+:22] = saved[1][p];
    end
    @(negedge clk);
  endtask

  initial begin
    int frame;
    int items;
    errors = 0;
    rst = 1'b1;
    rotation_start = 1'b0;
    write_percent = 100;
    event_percent = 100;
    valid_percent = 100;
    line_up = 1'b1;
    line_was_down = 1'b0;
    follow_boundaries = 1'b1;
    entry_start = 1'b0;
    for (int p = 0; p < P; p++) begin
      occ_max[22*p+:22] = (p == 3) ? 22'd5000 : 22'h3FFFFF - 22'(p);
      occ_max25[22*p+:22] = (p == 3) ? 22'd2000 : (p == 5) ? 22'd9000 : 22'h3FFFFF - 22'(16 + p);
      written[p] = 0;
      discarded[p] = 0;
      barrier_seen[p] = 32'hFFFF_FFFF;
    end
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (3) @(negedge clk);

    // Check the testbench CRC against CRC-16/CCITT-FALSE of "123456" (0x2EF4)
    if (crc16(48'h313233343536) !== 16'h2EF4) begin
      $error("testbench CRC gives %h for \"123456\"", crc16(48'h313233343536));
      errors++;
    end

    // Every discard reason, pairs that test the order, and clamping, frame by frame
    $display("[%0t] directed reports", $time);
    for (int f = 0; f < 6; f++) begin
      for (int p = 0; p < P; p++) begin
        add_boundary(p, 32'(f));
        for (int k = 0; k < KINDS; k++) add_report(p, k, 32'(f));
      end
    end
    wait_drain("directed", 5000);

    // Reports just below, at and above each rate's limit, both rates on every port
    $display("[%0t] occupancy limits by received rate", $time);
    limits_by_rate();

    // Random kinds with stalls on both outputs and gaps on the inputs
    $display("[%0t] random reports with stalls", $time);
    write_percent = 70;
    event_percent = 60;
    valid_percent = 50;
    for (int f = 8; f < 40; f++) begin
      for (int p = 0; p < P; p++) begin
        int reports;
        add_boundary(p, 32'(f));
        reports = $urandom_range(0, 12);
        for (int k = 0; k < reports; k++) begin
          add_report(p, ($urandom_range(0, 3) == 0) ? $urandom_range(1, KINDS - 1) : GOOD, 32'(f));
        end
      end
    end
    wait_drain("random", 50000);

    // Full rate: good reports on every port, one write a cycle
    $display("[%0t] full rate", $time);
    write_percent = 100;
    event_percent = 100;
    valid_percent = 100;
    items = 0;
    for (int p = 0; p < P; p++) begin
      add_boundary(p, 32'd40);
      for (int k = 0; k < 100; k++) begin
        add_report(p, GOOD, 32'd40);
        items++;
      end
    end
    wait_drain("full rate", 5000);
    if (drain_cycles > items + P + 20) begin
      $error("full rate: %0d reports took %0d cycles", items, drain_cycles);
      errors++;
    end

    // Line resets: the frame of the first frame start after each is discarded
    $display("[%0t] line resets", $time);
    follow_boundaries = 1'b0;
    restart_written = 0;
    restart_discarded = 0;
    write_percent = 80;
    event_percent = 70;
    valid_percent = 30;
    start_frame(1'b0);
    for (int p = 0; p < P; p++) begin
      if (p % 2 == 0) add_boundary(p, 32'd41);
      for (int k = 0; k < KINDS; k++) add_report(p, k, 32'd41);
    end

    // Reports of frame 41 still queued when the line falls are written. Even
    // ports had their boundary of 41, odd ones a cut marker in its place.
    line_reset(16);
    start_frame(1'b0);
    for (int p = 0; p < P; p++) begin
      if (p % 2 == 1) add_boundary(p, 32'd41);
      add_boundary(p, 32'd42);
      for (int k = 0; k < KINDS; k++) add_report(p, k, 32'd42);
      for (int k = 0; k < 3; k++) add_report(p, GOOD, 32'd42);
    end

    // Frame 43 follows while frame 42's reports still drain
    repeat (20) @(negedge clk);
    start_frame(1'b0);
    for (int p = 0; p < P; p++) begin
      add_boundary(p, 32'd43);
      for (int k = 0; k < KINDS; k++) add_report(p, k, 32'd43);
    end
    wait_drain("frames 41 to 43", 20000);

    // Two resets with no frame start between them start one frame
    line_reset(16);
    repeat (10) @(negedge clk);
    line_reset(30);
    start_frame(1'b0);
    repeat (30) @(negedge clk);
    start_frame(1'b0);
    for (int p = 0; p < P; p++) begin
      add_boundary(p, 32'd44);
      for (int k = 0; k < 4; k++) add_report(p, GOOD, 32'd44);
      add_report(p, CLAMP, 32'd44);
      add_boundary(p, 32'd45);
      for (int k = 0; k < 4; k++) add_report(p, GOOD, 32'd45);
      add_report(p, CLAMP, 32'd45);
    end
    wait_drain("frames 44 and 45", 20000);

    // A frame start whose entry comes as the line falls belongs before the reset
    start_frame(1'b1);
    repeat (16) @(negedge clk);
    line_up = 1'b1;
    @(negedge clk);
    start_frame(1'b0);
    for (int p = 0; p < P; p++) begin
      add_boundary(p, 32'd46);
      for (int k = 0; k < 4; k++) add_report(p, GOOD, 32'd46);
      add_boundary(p, 32'd47);
      for (int k = 0; k < 4; k++) add_report(p, GOOD, 32'd47);
    end
    wait_drain("frames 46 and 47", 20000);

    // The marks are kept by the low four bits of the frame number, so check
    // that frames 16 later are written
    for (int f = 48; f < 64; f++) begin
      start_frame(1'b0);
      for (int p = 0; p < P; p++) begin
        add_boundary(p, 32'(f));
        for (int k = 0; k < 2; k++) add_report(p, GOOD, 32'(f));
        add_report(p, CLAMP, 32'(f));
      end
      wait_drain($sformatf("frame %0d", f), 5000);
    end
    foreach (restarted[f]) begin
      if (restarted[f]) $display("  frame %0d was started by a line reset", f);
    end
    $display("[%0t] line resets: %0d reports of restarted frames discarded, %0d others written",
             $time, restart_discarded, restart_written);
    if (restart_discarded != P * (KINDS + 3 + 5 + 4) || restart_written == 0) begin
      $error("line resets: %0d reports of restarted frames, expected %0d", restart_discarded,
             P * (KINDS + 3 + 5 + 4));
      errors++;
    end

    // Counters, once the last count has landed
    repeat (4) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      if (int'(reports_written[32*p+:32]) != written[p] || int'(reports_discarded[32*p+:32]) != discarded[p]) begin
        $error("port %0d: counters %0d written %0d discarded, expected %0d %0d", p,
               reports_written[32*p+:32], reports_discarded[32*p+:32], written[p], discarded[p]);
        errors++;
      end
      if (barrier_frame[32*p+:32] !== 32'd63) begin
        $error("port %0d: barrier %0d, expected 63", p, barrier_frame[32*p+:32]);
        errors++;
      end
    end
    for (int k = 0; k < KINDS; k++) $display("  kind %0d: %0d reports", k, kind_count[k]);
    $display("[%0t] eight ports: %0d grants, %0d with every port asking, %0d wraps, %0d order errors",
             $time, order_grants, order_full_grants, order_wraps, order_errors);
    errors += order_errors;

    // Run the other port counts over many rounds
    $display("[%0t] rotation over two and three ports", $time);
    rotation_start = 1'b1;
    wait (rotation_done[0] && rotation_done[1]);
    errors += rotation_errors[0] + rotation_errors[1];

    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule
