// Map builder unit testbench


`include "eld_defs.vh"

module tb_map;

  localparam NUM_PORTS = 2;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1.0415 clk = ~clk;

  // DBA side
  reg                        frame_valid = 1'b0;
  wire                       frame_ready;
  reg  [2:0]                 frame_port = 3'd0;
  reg  [31:0]                frame_number = 32'd0;
  reg  [1:0]                 frame_lead = 2'd0;
  reg  [1:0]                 frame_win_kind = 2'd0;
  reg  [7:0]                 frame_win_onu = 8'd0;
  reg  [15:0]                frame_win_len = 16'd0;
  reg                        frame_win_cont = 1'b0;
  bit                        next_cont = 1'b0;
  reg                        frame_win_rate = 1'b0;
  bit                        next_win_rate = 1'b0;
  reg  [15:0]                frame_usable_end = 16'd0;
  reg  [15:0]                frame_quiet_start = 16'd0;
  reg  [15:0]                frame_quiet_len = 16'd0;
  reg  [7:0]                 frame_guard = 8'd0;
  wire                       frame_withhold;
  reg                        grant_valid = 1'b0;
  wire                       grant_ready;
  reg  [9:0]                 grant_alloc = 10'd0;
  reg  [7:0]                 grant_onu = 8'd0;
  reg  [15:0]                grant_len = 16'd0;
  reg  [5:0]                 grant_pre = 6'd0;
  reg  [1:0]                 grant_delim = 2'd0;
  reg                        grant_rate = 1'b0;
  reg  [17:0]                grant_eqd = 18'd0;
  reg                        grant_last = 1'b0;

  // Stream side
  wire [NUM_PORTS-1:0]       map_tvalid;
  reg  [NUM_PORTS-1:0]       map_tready = '0;
  wire [NUM_PORTS*64-1:0]    map_tdata;
  wire [NUM_PORTS-1:0]       map_tlast;
  wire [NUM_PORTS-1:0]       tl_valid;
  reg  [NUM_PORTS-1:0]       tl_ready = '0;
  wire [NUM_PORTS*`ELD_TL_W-1:0] tl_data;
  wire [NUM_PORTS*32-1:0]    maps_sent;
  wire [NUM_PORTS*32-1:0]    maps_withheld;
  wire                       ev_valid;
  wire [3:0]                 ev_record;
  wire [1:0]                 ev_sev;
  wire [7:0]                 ev_ierr;
  wire [63:0]                ev_addr;
  wire                       ev_covered;

  eld_map #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .map_frame_valid      (frame_valid),
      .map_frame_ready      (frame_ready),
      .map_frame_port       (frame_port),
      .map_frame_number     (frame_number),
      .map_frame_lead       (frame_lead),
      .map_frame_win_kind   (frame_win_kind),
      .map_frame_win_onu    (frame_win_onu),
      .map_frame_win_len    (frame_win_len),
      .map_frame_win_continued(frame_win_cont),
      .map_frame_win_rate   (frame_win_rate),
      .map_frame_usable_end (frame_usable_end),
      .map_frame_quiet_start(frame_quiet_start),
      .map_frame_quiet_len  (frame_quiet_len),
      .map_frame_guard      (frame_guard),
      .map_frame_withhold   (frame_withhold),
      .map_grant_valid      (grant_valid),
      .map_grant_ready      (grant_ready),
      .map_grant_alloc      (grant_alloc),
      .map_grant_onu        (grant_onu),
      .map_grant_len        (grant_len),
      .map_grant_pre        (grant_pre),
      .map_grant_delim      (grant_delim),
      .map_grant_rate       (grant_rate),
      .map_grant_eqd        (grant_eqd),
      .map_grant_last       (grant_last),
      .m_axis_map_tvalid    (map_tvalid),
      .m_axis_map_tready    (map_tready),
      .m_axis_map_tdata     (map_tdata),
      .m_axis_map_tlast     (map_tlast),
      .tl_valid             (tl_valid),
      .tl_ready             (tl_ready),
      .tl_data              (tl_data),
      .tl_skip              ({NUM_PORTS{1'b0}}),
      .maps_sent            (maps_sent),
      .maps_withheld        (maps_withheld),
      .ev_valid             (ev_valid),
      .ev_ready             (1'b1),
      .ev_record            (ev_record),
      .ev_sev               (ev_sev),
      .ev_ierr              (ev_ierr),
      .ev_addr              (ev_addr),
      .ev_covered           (ev_covered)
  );

  typedef struct {
    int alloc;
    int onu;
    int len;
    int pre;
    int delim;
    int eqd;
    bit rate;
  } grant_t;

  `include "eld_tl_entry.svh"

  // Expected descriptors per port, for the map and the timeline
  longint unsigned exp_map[NUM_PORTS][$];
  longint unsigned exp_tl[NUM_PORTS][$];
  int exp_trim_events = 0;
  int exp_withheld_events = 0;
  int seen_trim_events = 0;
  int seen_withheld_events = 0;
  int errors = 0;
  int map_ready_pct[NUM_PORTS];

  // Rate of each ONU for the generated grants, and the cases reached
  bit onu_rate[256];
  int cov_bursts_25g = 0;
  int cov_rate_split = 0;
  int cov_rate_merge = 0;
  int cov_trim_25g = 0;
  int cov_window_25g = 0;
  int rate_flip_percent = 0;

  // Compute the map the specification gives for a frame
  task automatic expect_frame(input int port, input int frame, input int kind, input int onu_w, input int wlen,
                              input int usable, input int qstart, input int qlen, input int guard,
                              input bit withheld, input grant_t grants[$]);
    longint unsigned d[$];
    int cursor;
    int prev_onu;
    bit prev_valid;
    int nalloc;
    int nburst;
    bit prev_rate;
    bit win_rate;
    win_rate = (kind == 1 || kind == 2) ? next_win_rate : 1'b0;
    if (win_rate) cov_window_25g++;
    d.push_back({4'h1, port[2:0], withheld, 2'd0, 22'd0, frame[31:0]});
    // The layout starts after the window's part in this frame
    if (kind == 1 || kind == 2) d.push_back({4'h2, kind[1:0], onu_w[7:0], next_cont, win_rate, 16'd0, 16'd0, wlen[15:0]});
    cursor = (kind == 1 || kind == 2) ? ((wlen > 38880) ? 38880 : wlen) : 0;
    prev_valid = 0;
    prev_onu = 0;
    prev_rate = 0;
    nalloc = 0;
    nburst = 0;
    if (!withheld) begin
      foreach (grants[i]) begin
        grant_t g = grants[i];
        // A burst opens at a new ONU or a new rate, and k report words lead each allocation
        bit newb = !prev_valid || (g.onu != prev_onu) || (g.rate != prev_rate);
        int k = g.rate ? 1 : 2;
        int ovh = guard + g.pre + g.delim + 1;
        int astart = cursor + (newb ? ovh : 0);
        int len = g.len;
        if (g.len == 0) continue;
        if (nalloc == 512 || (newb && nburst == 256)) begin
          exp_trim_events++;
          continue;
        end
        if (astart + k + len > usable) begin
          exp_trim_events++;
          if (astart + k > usable || usable - astart - k < 16) continue;
          len = usable - astart - k;
          if (g.rate) cov_trim_25g++;
        end
        if (prev_valid && g.onu == prev_onu) begin
          if (g.rate != prev_rate) cov_rate_split++;
          else cov_rate_merge++;
        end
        if (newb) begin
          d.push_back({4'h3, g.onu[7:0], 16'(cursor + guard), g.pre[5:0], g.delim[1:0], g.rate, 9'd0,
                       g.eqd[17:0]});
          nburst++;
          if (g.rate) cov_bursts_25g++;
        end
        d.push_back({4'h4, 2'd0, g.alloc[9:0], 16'(astart), 16'd0, 16'(len)});
        nalloc++;
        cursor = astart + k + len;
        prev_onu = g.onu;
        prev_rate = g.rate;
        prev_valid = 1;
      end
    end
    d.push_back({4'h2, 2'd0, 8'd0, 2'd0, qstart[15:0], 16'd0, qlen[15:0]});
    d.push_back({4'hF, 2'd0, 10'(nalloc), 7'd0, 9'(nburst), 16'd0, 16'(cursor)});
    foreach (d[i]) begin
      if (!withheld) exp_map[port].push_back(d[i]);
      exp_tl[port].push_back(d[i]);
    end
    if (withheld) exp_withheld_events++;
  endtask

  // Drive one frame through the DBA interface
  task automatic drive_frame(input int port, input int frame, input int kind, input int onu_w, input int wlen,
                             input int usable, input int qstart, input int qlen, input int guard,
                             input grant_t grants[$], output bit withheld);
    @(posedge clk);
    frame_valid <= 1'b1;
    frame_port <= port[2:0];
    frame_number <= frame;
    frame_win_kind <= kind[1:0];
    frame_win_onu <= onu_w[7:0];
    frame_win_len <= wlen[15:0];
    frame_win_cont <= next_cont;
    frame_win_rate <= next_win_rate;
    frame_usable_end <= usable[15:0];
    frame_quiet_start <= qstart[15:0];
    frame_quiet_len <= qlen[15:0];
    frame_guard <= guard[7:0];
    do @(posedge clk); while (!frame_ready);
    withheld = frame_withhold;
    frame_valid <= 1'b0;
    expect_frame(port, frame, kind, onu_w, wlen, usable, qstart, qlen, guard, withheld, grants);
    foreach (grants[i]) begin
      grant_valid <= 1'b1;
      grant_alloc <= grants[i].alloc[9:0];
      grant_onu <= grants[i].onu[7:0];
      grant_len <= grants[i].len[15:0];
      grant_pre <= grants[i].pre[5:0];
      grant_delim <= grants[i].delim[1:0];
      grant_rate <= grants[i].rate;
      grant_eqd <= grants[i].eqd[17:0];
      grant_last <= (i == grants.size() - 1);
      do @(posedge clk); while (!grant_ready);
      while ($urandom_range(0, 3) == 0) begin
        grant_valid <= 1'b0;
        @(posedge clk);
      end
    end
    if (grants.size() == 0) begin
      grant_valid <= 1'b1;
      grant_len <= 16'd0;
      grant_last <= 1'b1;
      do @(posedge clk); while (!grant_ready);
    end
    grant_valid <= 1'b0;
    grant_last <= 1'b0;
  endtask

  task automatic run_frame(input int port, input int frame, input int kind, input int onu_w, input int wlen,
                           input int usable, input int qstart, input int qlen, input int guard,
                           input grant_t grants[$]);
    bit withheld;
    drive_frame(port, frame, kind, onu_w, wlen, usable, qstart, qlen, guard, grants, withheld);
  endtask

  // Check the streams against the expected descriptors
  always @(posedge clk) begin
    longint unsigned got;
    longint unsigned want;
    if (!rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (map_tvalid[p] && map_tready[p]) begin
          got = map_tdata[p*64+:64];
          if (exp_map[p].size() == 0) begin
            $error("port %0d map: unexpected descriptor %016h", p, got);
            errors++;
          end else begin
            want = exp_map[p].pop_front();
            if (got !== want) begin
              $error("port %0d map: got %016h expected %016h", p, got, want);
              errors++;
            end
            if (map_tlast[p] !== (want[63:60] == 4'hF)) begin
              $error("port %0d map: tlast %0b on %016h", p, map_tlast[p], got);
              errors++;
            end
          end
        end
        if (tl_valid[p] && tl_ready[p]) begin
          got = 64'(tl_data[p*`ELD_TL_W+:`ELD_TL_W]);
          if (exp_tl[p].size() == 0) begin
            $error("port %0d timeline: unexpected entry %013h", p, got);
            errors++;
          end else begin
            want = exp_tl[p].pop_front();
            if (got !== 64'(tl_entry(want))) begin
              $error("port %0d timeline: got %013h expected %013h (descriptor %016h)", p, got,
                     tl_entry(want), want);
              errors++;
            end
          end
        end
      end
      if (ev_valid) begin
        if (ev_ierr == `ELD_IERR_MAP_TRIMMED) seen_trim_events++;
        else if (ev_ierr == `ELD_IERR_MAP_WITHHELD) seen_withheld_events++;
        else begin
          $error("unexpected event code %02h", ev_ierr);
          errors++;
        end
        if (ev_sev != `ELD_SEV_UE || ev_covered) begin
          $error("event severity %0d covered %0b", ev_sev, ev_covered);
          errors++;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        map_tready[p] <= ($urandom_range(0, 99) < map_ready_pct[p]);
        tl_ready[p] <= ($urandom_range(0, 99) < 70);
      end
    end
  end

  // Make a run of grants with ONUs in runs
  function automatic void make_grants(ref grant_t grants[$], input int count, input int len_lo,
                                      input int len_hi, input int run_max);
    int onu = $urandom_range(0, 31);
    int left = $urandom_range(1, run_max);
    for (int i = 0; i < count; i++) begin
      grant_t g;
      if (left == 0) begin
        onu = (onu + $urandom_range(1, 5)) % 256;
        left = $urandom_range(1, run_max);
      end
      left--;
      g.alloc = i;
      g.onu = onu;
      g.len = $urandom_range(len_lo, len_hi);
      g.pre = 8 + (onu % 9);
      g.delim = onu % 4;
      g.eqd = onu * 77;
      g.rate = onu_rate[onu] ^ ($urandom_range(0, 99) < rate_flip_percent);
      grants.push_back(g);
    end
  endfunction

  task automatic wait_drained();
    int timeout = 0;
    while ((exp_map[0].size() + exp_map[1].size() + exp_tl[0].size() + exp_tl[1].size()) != 0) begin
      @(posedge clk);
      timeout++;
      if (timeout > 200000) begin
        $fatal(1, "watchdog: streams did not drain (%0d %0d %0d %0d left)", exp_map[0].size(),
               exp_map[1].size(), exp_tl[0].size(), exp_tl[1].size());
      end
    end
    repeat (20) @(posedge clk);
  endtask

  initial begin
    grant_t grants[$];
    int frame = 100;
    map_ready_pct[0] = 80;
    map_ready_pct[1] = 80;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (5) @(posedge clk);

    $display("tb_map: ordinary frames with merged bursts");
    for (int n = 0; n < 20; n++) begin
      grants.delete();
      make_grants(grants, $urandom_range(0, 60), 16, 600, 4);
      run_frame(n % 2, frame++, (n % 5 == 0) ? 1 + (n % 2) : 0, n, 200, 38784, 38784, 96, 16, grants);
    end
    wait_drained();

    $display("tb_map: grants past the usable end are trimmed or dropped");
    for (int n = 0; n < 10; n++) begin
      grants.delete();
      make_grants(grants, 40, 500, 2000, 3);
      run_frame(n % 2, frame++, 0, 0, 0, 20000 + n * 37, 38784, 96, 8 + n, grants);
    end
    wait_drained();

    $display("tb_map: allocation and burst limits");
    grants.delete();
    make_grants(grants, 530, 16, 20, 1);
    run_frame(0, frame++, 0, 0, 0, 38784, 38784, 96, 4, grants);
    grants.delete();
    make_grants(grants, 530, 16, 20, 3);
    run_frame(1, frame++, 0, 0, 0, 38784, 38784, 96, 4, grants);
    wait_drained();

    $display("tb_map: windows past the frame and their continued parts");
    for (int n = 0; n < 12; n++) begin
      grants.delete();
      make_grants(grants, $urandom_range(0, 30), 16, 300, 3);
      if (n % 2 == 0) begin
        next_cont = 1'b0;
        run_frame(n % 4 / 2, frame++, 1 + (n % 3 == 0), n, 38881 + $urandom_range(0, 26654), 38784, 38784, 96,
                  16, grants);
      end else begin
        next_cont = 1'b1;
        run_frame(n % 4 / 2, frame++, 1 + (n % 3 == 0), n, $urandom_range(1, 26655), 38784, 38784, 96, 16,
                  grants);
      end
    end
    next_cont = 1'b0;
    grants.delete();
    make_grants(grants, 10, 16, 100, 3);
    run_frame(0, frame++, 2, 7, 38880, 38784, 38784, 96, 16, grants);
    wait_drained();

    $display("tb_map: withheld maps while the framer stalls");
    map_ready_pct[1] = 0;
    for (int n = 0; n < 4; n++) begin
      grants.delete();
      make_grants(grants, 200, 16, 40, 2);
      next_cont = (n == 3);
      run_frame(1, frame++, (n >= 2) ? 2 : 0, 9, (n == 2) ? 50000 : 11120, 38784, 38784, 96, 16, grants);
    end
    next_cont = 1'b0;
    repeat (2000) @(posedge clk);
    map_ready_pct[1] = 80;
    wait_drained();

    $display("tb_map: mixed-rate frames with 10G and 25G ONUs");
    foreach (onu_rate[o]) onu_rate[o] = $urandom_range(0, 1);
    for (int n = 0; n < 20; n++) begin
      grants.delete();
      make_grants(grants, $urandom_range(0, 60), 16, 600, 4);
      next_win_rate = $urandom_range(0, 1);
      run_frame(n % 2, frame++, (n % 4 == 0) ? 1 + (n % 3 == 0) : 0, n, $urandom_range(21, 3000), 38784,
                38784, 96, $urandom_range(0, 40), grants);
    end
    wait_drained();

    $display("tb_map: 25G ONUs only, with grants past the usable end");
    foreach (onu_rate[o]) onu_rate[o] = 1'b1;
    for (int n = 0; n < 10; n++) begin
      grants.delete();
      make_grants(grants, 40, 16, 2000, 3);
      run_frame(n % 2, frame++, 0, 0, 0, 20000 + n * 41, 38784, 96, 8 + n, grants);
    end
    wait_drained();

    // Runs of one ONU that read different rates open a burst each, and merge
    // only at equal rates. The trim keeps 16 words after the report at each rate.
    $display("tb_map: runs of one ONU at different rates");
    foreach (onu_rate[o]) onu_rate[o] = $urandom_range(0, 1);
    grants.delete();
    for (int i = 0; i < 8; i++) begin
      grant_t g;
      g.alloc = 10 + i;
      g.onu = (i < 6) ? 5 : 6;
      g.len = 100 + i;
      g.pre = 12;
      g.delim = 1;
      g.eqd = 3000 + g.onu;
      // Rates 0 0 1 1 0 1 at ONU 5, then 1 1 at ONU 6
      g.rate = (i == 2) || (i == 3) || (i >= 5);
      grants.push_back(g);
    end
    run_frame(0, frame++, 0, 0, 0, 38784, 38784, 96, 16, grants);
    rate_flip_percent = 30;
    for (int n = 0; n < 16; n++) begin
      grants.delete();
      make_grants(grants, $urandom_range(1, 80), 16, 900, 5);
      next_win_rate = $urandom_range(0, 1);
      run_frame(n % 2, frame++, (n % 3 == 0) ? 2 : 0, n, 2000, 12000 + n * 997, 38784, 96, 16 + n, grants);
    end
    rate_flip_percent = 0;
    next_win_rate = 1'b0;
    wait_drained();

    $display("tb_map: continued windows at 25G");
    for (int n = 0; n < 4; n++) begin
      grants.delete();
      make_grants(grants, $urandom_range(0, 20), 16, 300, 3);
      next_win_rate = 1'b1;
      next_cont = (n % 2 == 1);
      run_frame(0, frame++, 1 + (n / 2), 4, (n % 2 == 0) ? 45000 : 6120, 38784, 38784, 96, 16, grants);
    end
    next_cont = 1'b0;
    next_win_rate = 1'b0;
    wait_drained();

    if (cov_bursts_25g == 0 || cov_rate_split == 0 || cov_rate_merge == 0 || cov_trim_25g == 0
        || cov_window_25g == 0) begin
      $error("dual-rate cases not reached: 25G bursts %0d, rate splits %0d, merges %0d, 25G trims %0d, 25G windows %0d",
             cov_bursts_25g, cov_rate_split, cov_rate_merge, cov_trim_25g, cov_window_25g);
      errors++;
    end
    $display("tb_map: %0d 25G bursts, %0d rate splits, %0d merges, %0d 25G trims, %0d 25G windows",
             cov_bursts_25g, cov_rate_split, cov_rate_merge, cov_trim_25g, cov_window_25g);

    if (exp_trim_events != seen_trim_events) begin
      $error("trim events: expected %0d seen %0d", exp_trim_events, seen_trim_events);
      errors++;
    end
    if (exp_withheld_events != seen_withheld_events || exp_withheld_events == 0) begin
      $error("withheld events: expected %0d seen %0d", exp_withheld_events, seen_withheld_events);
      errors++;
    end
    if (maps_withheld[32+:32] != exp_withheld_events) begin
      $error("withheld counter %0d expected %0d", maps_withheld[32+:32], exp_withheld_events);
      errors++;
    end
    $display("tb_map: %0d trim events, %0d withheld maps", seen_trim_events, seen_withheld_events);
    if (errors != 0) $fatal(1, "tb_map: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
