// Register block testbench

`include "eld_defs.vh"

module tb_regs #(
    parameter int NUM_PORTS       = 6,
    parameter int ONUS_PER_PORT   = 64,
    parameter int ALLOCS_PER_PORT = 256
);

  localparam int P = `ELD_MAX_PORTS;

  localparam logic [1:0] OKAY = `ELD_RESP_OKAY;
  localparam logic [1:0] SLVERR = `ELD_RESP_SLVERR;
  localparam logic [1:0] DECERR = `ELD_RESP_DECERR;

  // Global register offsets
  localparam logic [19:0] A_ID = 20'h00000;
  localparam logic [19:0] A_CTRL = 20'h00008;
  localparam logic [19:0] A_STATUS = 20'h00010;
  localparam logic [19:0] A_FRAME = 20'h00018;
  localparam logic [19:0] A_PASS_CYCLES = 20'h00020;
  localparam logic [19:0] A_SUP_CFG = 20'h00028;
  localparam logic [19:0] A_QUIET = 20'h00030;
  localparam logic [19:0] A_COMMIT = 20'h00038;
  localparam logic [19:0] A_SCRUB = 20'h00040;
  localparam logic [19:0] A_IRQ = 20'h00048;
  localparam logic [19:0] A_DISC_SN = 20'h00050;
  localparam logic [19:0] A_DBA_STATS = 20'h00058;
  localparam logic [19:0] A_DISC_INFO = 20'h00060;
  localparam logic [19:0] A_EQD_TARGET = 20'h00068;
  localparam logic [19:0] A_HINTS = 20'h00070;
  localparam logic [19:0] A_HINT_DISCARDS = 20'h00078;
  localparam logic [19:0] A_HINT_USE = 20'h00080;
  localparam logic [19:0] A_ERRGSR = 20'h01E00;
  localparam logic [19:0] A_ERRDEVID = 20'h01FC8;

  logic            clk;
  logic            rst;

  // AXI4-Lite
  logic            awvalid;
  logic            awready;
  logic [    19:0] awaddr;
  logic [     2:0] awprot;
  logic            wvalid;
  logic            wready;
  logic [    63:0] wdata;
  logic [     7:0] wstrb;
  logic            bvalid;
  logic            bready;
  logic [     1:0] bresp;
  logic            arvalid;
  logic            arready;
  logic [    19:0] araddr;
  logic [     2:0] arprot;
  logic            rvalid;
  logic            rready;
  logic [    63:0] rdata;
  logic [     1:0] rresp;

  // Configuration outputs
  logic            dba_enable;
  logic [     1:0] map_lead;
  logic [     3:0] sup_tolerance;
  logic [     7:0] sup_margin;
  logic [     7:0] sup_release;
  logic [    11:0] sup_filter;
  logic [     1:0] sup_rogue_count;
  logic [    15:0] quiet_words;
  logic            scrub_enable;
  logic [    15:0] scrub_interval;
  logic [    17:0] eqd_target;
  logic [   P-1:0] port_enable;
  logic [16*P-1:0] port_capacity;
  logic [ 8*P-1:0] port_guard;
  logic [16*P-1:0] port_min_grant;
  logic [ 4*P-1:0] port_age_limit;
  logic [12*P-1:0] port_offset;
  logic [22*P-1:0] port_occ_max;
  logic [22*P-1:0] port_occ_max25;
  logic [ 2*P-1:0] port_window_kind;
  logic [ 8*P-1:0] port_window_onu;
  logic [16*P-1:0] port_window_length;
  logic [   P-1:0] port_window_rate;
  logic [   P-1:0] commit_pending;
  logic [   P-1:0] commit_taken;
  logic [   P-1:0] window_taken;

  // Status inputs
  logic            init_done;
  logic            line_up;
  logic            pass_running;
  logic [    31:0] frame_number;
  logic [    31:0] pass_cycles_last;
  logic [    31:0] pass_cycles_max;
  logic [    31:0] dba_passes;
  logic [    15:0] dba_overruns;
  logic [    15:0] disc_dropped;
  logic            irq_fhi;
  logic            irq_eri;
  logic            irq_cri;
  logic            disc_valid;
  logic [    63:0] disc_sn;
  logic [     2:0] disc_port;
  logic [    15:0] disc_position;
  logic [    31:0] disc_frame;
  logic            disc_pop;
  logic [32*P-1:0] commit_frame;
  logic [   P-1:0] commit_bank;
  logic [   P-1:0] copy_busy;
  logic [10*P-1:0] rotation;
  logic [32*P-1:0] burst_count;
  logic [32*P-1:0] reports_written;
  logic [32*P-1:0] reports_discarded;
  logic [32*P-1:0] drift_written;
  logic [32*P-1:0] maps_sent;
  logic [32*P-1:0] maps_withheld;
  logic [32*P-1:0] packets_sent;
  logic [32*P-1:0] packets_closed;
  logic [32*P-1:0] ranging_ranged;
  logic [32*P-1:0] ranging_failed;
  logic [32*P-1:0] lost_events;
  logic [    31:0] count_admitted;
  logic [    31:0] count_late;
  logic [    31:0] count_range;
  logic [    31:0] hint_ignored;
  logic [    31:0] hint_used_last;
  logic [    31:0] hint_used_total;

  // Table and record ports
  logic            host_req_valid;
  logic            host_req_ready;
  logic            host_req_write;
  logic [     2:0] host_req_table;
  logic            host_req_active;
  logic [     2:0] host_req_port;
  logic [     9:0] host_req_index;
  logic            host_req_word;
  logic            host_req_high;
  logic [    63:0] host_req_wdata;
  logic [     7:0] host_req_wstrb;
  logic            host_rsp_valid;
  logic [    63:0] host_rsp_rdata;
  logic [     1:0] host_rsp_resp;
  logic            rec_req_valid;
  logic            rec_req_write;
  logic [     3:0] rec_req_record;
  logic [     2:0] rec_req_offset;
  logic [    63:0] rec_req_wdata;
  logic [     7:0] rec_req_wstrb;
  logic            rec_rsp_valid;
  logic [    63:0] rec_rsp_rdata;
  logic [    12:0] errgsr;

  eld_regs #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (awprot),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (arprot),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .dba_enable        (dba_enable),
      .map_lead          (map_lead),
      .sup_tolerance     (sup_tolerance),
      .sup_margin        (sup_margin),
      .sup_release       (sup_release),
      .sup_filter        (sup_filter),
      .sup_rogue_count   (sup_rogue_count),
      .quiet_words       (quiet_words),
      .scrub_enable      (scrub_enable),
      .scrub_interval    (scrub_interval),
      .eqd_target        (eqd_target),
      .port_enable       (port_enable),
      .port_capacity     (port_capacity),
      .port_guard        (port_guard),
      .port_min_grant    (port_min_grant),
      .port_age_limit    (port_age_limit),
      .port_offset       (port_offset),
      .port_occ_max      (port_occ_max),
      .port_occ_max25    (port_occ_max25),
      .port_window_kind  (port_window_kind),
      .port_window_onu   (port_window_onu),
      .port_window_length(port_window_length),
      .port_window_rate  (port_window_rate),
      .commit_pending    (commit_pending),
      .commit_taken      (commit_taken),
      .window_taken      (window_taken),
      .init_done         (init_done),
      .line_up           (line_up),
      .pass_running      (pass_running),
      .frame_number      (frame_number),
      .pass_cycles_last  (pass_cycles_last),
      .pass_cycles_max   (pass_cycles_max),
      .dba_passes        (dba_passes),
      .dba_overruns      (dba_overruns),
      .disc_dropped      (disc_dropped),
      .irq_fhi           (irq_fhi),
      .irq_eri           (irq_eri),
      .irq_cri           (irq_cri),
      .disc_valid        (disc_valid),
      .disc_sn           (disc_sn),
      .disc_port         (disc_port),
      .disc_position     (disc_position),
      .disc_frame        (disc_frame),
      .disc_pop          (disc_pop),
      .commit_frame      (commit_frame),
      .commit_bank       (commit_bank),
      .copy_busy         (copy_busy),
      .rotation          (rotation),
      .burst_count       (burst_count),
      .reports_written   (reports_written),
      .reports_discarded (reports_discarded),
      .drift_written     (drift_written),
      .maps_sent         (maps_sent),
      .maps_withheld     (maps_withheld),
      .packets_sent      (packets_sent),
      .packets_closed    (packets_closed),
      .ranging_ranged    (ranging_ranged),
      .ranging_failed    (ranging_failed),
      .lost_events       (lost_events),
      .count_admitted    (count_admitted),
      .count_late        (count_late),
      .count_range       (count_range),
      .hint_ignored      (hint_ignored),
      .hint_used_last    (hint_used_last),
      .hint_used_total   (hint_used_total),
      .host_req_valid    (host_req_valid),
      .host_req_ready    (host_req_ready),
      .host_req_write    (host_req_write),
      .host_req_table    (host_req_table),
      .host_req_active   (host_req_active),
      .host_req_port     (host_req_port),
      .host_req_index    (host_req_index),
      .host_req_word     (host_req_word),
      .host_req_high     (host_req_high),
      .host_req_wdata    (host_req_wdata),
      .host_req_wstrb    (host_req_wstrb),
      .host_rsp_valid    (host_rsp_valid),
      .host_rsp_rdata    (host_rsp_rdata),
      .host_rsp_resp     (host_rsp_resp),
      .rec_req_valid     (rec_req_valid),
      .rec_req_write     (rec_req_write),
      .rec_req_record    (rec_req_record),
      .rec_req_offset    (rec_req_offset),
      .rec_req_wdata     (rec_req_wdata),
      .rec_req_wstrb     (rec_req_wstrb),
      .rec_rsp_valid     (rec_rsp_valid),
      .rec_rsp_rdata     (rec_rsp_rdata),
      .errgsr            (errgsr)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int errors;
  int accesses;

  function automatic void fail(string what);
    $error("%s", what);
    errors++;
  endfunction

  // ------------------------------------------------------------------
  // Register model from the specification's Register map
  // ------------------------------------------------------------------
  logic [ 2:0] g_ctrl;
  logic [33:0] g_sup;
  logic [15:0] g_quiet;
  logic [ 7:0] g_commit;
  logic [31:0] g_scrub;
  logic [17:0] g_eqd;
  logic        p_ctrl   [P];
  logic [15:0] p_cap    [P];
  logic [27:0] p_burst  [P];
  logic [11:0] p_offset [P];
  logic [21:0] p_occ    [P];
  logic [21:0] p_occ25  [P];
  logic [31:0] p_window [P];

  function automatic void model_reset();
    g_ctrl = 0;
    g_sup = {2'd2, 12'd32, 8'd4, 8'd8, 4'd2};
    g_quiet = 96;
    g_commit = 0;
    g_scrub = 32'h0100_0000;
    g_eqd = 0;
    for (int p = 0; p < P; p++) begin
      p_ctrl[p] = 0;
      p_cap[p] = 38880;
      p_burst[p] = {4'd4, 16'd16, 8'd16};
      p_offset[p] = 0;
      p_occ[p] = 22'h3F_FFFF;
      p_occ25[p] = 22'h3F_FFFF;
      p_window[p] = 0;
    end
  endfunction

  function automatic logic [63:0] merge(logic [63:0] old, logic [63:0] data, logic [7:0] strb);
    logic [63:0] d;
    for (int b = 0; b < 8; b++) d[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return d;
  endfunction

  function automatic int log2(int value);
    int n;
    n = 0;
    while ((1 << n) < value) n++;
    return n;
  endfunction

  // Expected response of an access, ignoring the table and record paths
  typedef enum {
    KIND_GLOBAL,
    KIND_PORT,
    KIND_RECORD,
    KIND_ERRGSR,
    KIND_ERRDEVID,
    KIND_TABLE,
    KIND_DECERR
  } access_kind_e;

  function automatic access_kind_e kind_of(logic [19:0] addr);
    int a;
    a = int'({addr[19:3], 3'b000});
    if (a < 'h88) return KIND_GLOBAL;
    if (a >= 'h400 && a < 'h800) begin
      if ((a - 'h400) / 'h80 < NUM_PORTS) return KIND_PORT;
      return KIND_DECERR;
    end
    if (a >= 'h1000 && a < 'h1000 + 13 * 'h40) return KIND_RECORD;
    if (a == 'h1E00) return KIND_ERRGSR;
    if (a == 'h1FC8) return KIND_ERRDEVID;
    if ((a >= 'h20000 && a < 'h80000) || (a >= 'hA0000 && a < 'h100000)) begin
      if (((a % 'h20000) / 16) / 1024 < NUM_PORTS && ((a % 'h20000) / 16) % 1024 < ALLOCS_PER_PORT)
        return KIND_TABLE;
      return KIND_DECERR;
    end
    if (a >= 'h80000 && a < 'h84000) begin
      if (((a - 'h80000) / 8) / 256 < NUM_PORTS && ((a - 'h80000) / 8) % 256 < ONUS_PER_PORT)
        return KIND_TABLE;
      return KIND_DECERR;
    end
    return KIND_DECERR;
  endfunction

  function automatic logic [63:0] expect_global(logic [19:0] addr);
    case ({
      addr[19:3], 3'b000
    })
      A_ID: begin
        return {
          32'h454C_4442,
          8'h12,
          4'(NUM_PORTS),
          4'(log2(ONUS_PER_PORT)),
          4'(log2(ALLOCS_PER_PORT)),
          12'h000
        };
      end
      A_CTRL: return {61'd0, g_ctrl};
      A_STATUS: return {61'd0, pass_running, line_up, init_done};
      A_FRAME: return {32'd0, frame_number};
      A_PASS_CYCLES: return {pass_cycles_max, pass_cycles_last};
      A_SUP_CFG: return {30'd0, g_sup};
      A_QUIET: return {48'd0, g_quiet};
      A_COMMIT: return {56'd0, g_commit};
      A_SCRUB: return {32'd0, g_scrub};
      A_IRQ: return {61'd0, irq_cri, irq_eri, irq_fhi};
      A_DISC_SN: return disc_valid ? disc_sn : 64'd0;
      A_DBA_STATS: return {disc_dropped, dba_overruns, dba_passes};
      A_DISC_INFO: return disc_valid ? {1'b1, 12'd0, disc_port, disc_position, disc_frame} : 64'd0;
      A_EQD_TARGET: return {46'd0, g_eqd};
      A_HINTS: return {count_late, count_admitted};
      A_HINT_DISCARDS: return {hint_ignored, count_range};
      A_HINT_USE: return {hint_used_total, hint_used_last};
      default: return 64'd0;
    endcase
  endfunction

  function automatic logic [63:0] expect_port(logic [19:0] addr);
    int p;
    p = (int'(addr) - 'h400) / 'h80;
    case (addr[6:3])
      0: return {63'd0, p_ctrl[p]};
      1: return {48'd0, p_cap[p]};
      2: return {36'd0, p_burst[p]};
      3: return {52'd0, p_offset[p]};
      4: return {42'd0, p_occ[p]};
      5: return {32'd0, p_window[p]};
      6: return {29'd0, copy_busy[p], commit_bank[p], g_commit[p], commit_frame[32*p+:32]};
      7: return {54'd0, rotation[10*p+:10]};
      8: return {32'd0, burst_count[32*p+:32]};
      9: return {reports_discarded[32*p+:32], reports_written[32*p+:32]};
      10: return {32'd0, drift_written[32*p+:32]};
      11: return {maps_withheld[32*p+:32], maps_sent[32*p+:32]};
      12: return {packets_closed[32*p+:32], packets_sent[32*p+:32]};
      13: return {ranging_failed[32*p+:32], ranging_ranged[32*p+:32]};
      14: return {32'd0, lost_events[32*p+:32]};
      default: return {42'd0, p_occ25[p]};
    endcase
  endfunction

  function automatic void model_write(logic [19:0] addr, logic [63:0] data, logic [7:0] strb);
    logic [63:0] m;
    int p;
    if (kind_of(addr) == KIND_GLOBAL) begin
      m = merge(expect_global(addr), data, strb);
      case ({
        addr[19:3], 3'b000
      })
        A_CTRL: g_ctrl = m[2:0];
        A_SUP_CFG: g_sup = m[33:0];
        A_QUIET: g_quiet = m[15:0];
        A_COMMIT: if (strb[0]) g_commit = g_commit | (data[7:0] & 8'((1 << NUM_PORTS) - 1));
        A_SCRUB: g_scrub = m[31:0] & 32'hFFFF_0001;
        A_EQD_TARGET: g_eqd = m[17:0];
        default: ;
      endcase
    end else if (kind_of(addr) == KIND_PORT) begin
      p = (int'(addr) - 'h400) / 'h80;
      m = merge(expect_port(addr), data, strb);
      case (addr[6:3])
        0: p_ctrl[p] = m[0];
        1: p_cap[p] = m[15:0];
        2: p_burst[p] = m[27:0];
        3: p_offset[p] = m[11:0];
        4: p_occ[p] = m[21:0];
        5: p_window[p] = m[31:0] & 32'hFFFF_FF07;
        15: p_occ25[p] = m[21:0];
        default: ;
      endcase
    end
  endfunction

  // Effective configuration as the specification defines it
  task automatic check_config(string label);
    int filter;
    int margin;
    int quiet;
    int interval;
    int start_errors;
    start_errors = errors;
    filter = g_sup[31:20];
    if (filter < g_sup[19:12] + 21) filter = g_sup[19:12] + 21;
    margin = g_sup[11:4];
    quiet = (g_quiet > 2 * filter + 2 * margin) ? g_quiet : 2 * filter + 2 * margin;
    if (quiet > 38880) quiet = 38880;
    interval = (g_scrub[31:16] < 5) ? 5 : g_scrub[31:16];
    if (dba_enable !== g_ctrl[0]) fail("dba_enable");
    if (map_lead !== ((g_ctrl[2:1] == 3) ? 2'd2 : g_ctrl[2:1])) fail("map_lead");
    if (sup_tolerance !== g_sup[3:0]) fail("sup_tolerance");
    if (sup_margin !== g_sup[11:4]) fail("sup_margin");
    if (sup_release !== g_sup[19:12]) fail("sup_release");
    if (sup_filter !== 12'(filter))
      fail($sformatf("sup_filter %0d, expected %0d", sup_filter, filter));
    if (sup_rogue_count !== ((g_sup[33:32] == 1) ? 2'd1 : 2'd2)) fail("sup_rogue_count");
    if (quiet_words !== 16'(quiet))
      fail($sformatf("quiet_words %0d, expected %0d", quiet_words, quiet));
    if (scrub_enable !== g_scrub[0]) fail("scrub_enable");
    if (scrub_interval !== 16'(interval))
      fail($sformatf("scrub_interval %0d, expected %0d", scrub_interval, interval));
    if (eqd_target !== g_eqd) fail("eqd_target");
    if (commit_pending !== g_commit) fail("commit_pending");
    for (int p = 0; p < P; p++) begin
      if (port_enable[p] !== p_ctrl[p]) fail($sformatf("port %0d enable", p));
      if (port_capacity[16*p+:16] !== ((p_cap[p] > 38880) ? 16'd38880 : p_cap[p]))
        fail($sformatf("port %0d capacity", p));
      if (port_guard[8*p+:8] !== p_burst[p][7:0]) fail($sformatf("port %0d guard", p));
      if (port_min_grant[16*p+:16] !== ((p_burst[p][23:8] < 16) ? 16'd16 : p_burst[p][23:8]))
        fail($sformatf("port %0d min grant", p));
      if (port_age_limit[4*p+:4] !== p_burst[p][27:24]) fail($sformatf("port %0d age", p));
      if (port_offset[12*p+:12] !== p_offset[p]) fail($sformatf("port %0d offset", p));
      if (port_occ_max[22*p+:22] !== p_occ[p]) fail($sformatf("port %0d occ max", p));
      if (port_occ_max25[22*p+:22] !== p_occ25[p]) fail($sformatf("port %0d occ max25", p));
      if (port_window_rate[p] !== p_window[p][2]) fail($sformatf("port %0d window rate", p));
      if (port_window_kind[2*p+:2] !== ((p_window[p][1:0] == 3) ? 2'd0 : p_window[p][1:0]))
        fail($sformatf("port %0d window kind", p));
      if (port_window_onu[8*p+:8] !== p_window[p][15:8]) fail($sformatf("port %0d onu", p));
      if (port_window_length[16*p+:16] !== p_window[p][31:16])
        fail($sformatf("port %0d window length", p));
    end
    if (errors != start_errors) $display("  %s: configuration mismatches", label);
  endtask

  // ------------------------------------------------------------------
  // AXI4-Lite BFM
  // ------------------------------------------------------------------
  int max_delay = 3;

  task automatic drive_aw(logic [19:0] addr);
    repeat ($urandom_range(max_delay)) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    awprot  = 3'($urandom);
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 20'($urandom);
  endtask

  task automatic drive_w(logic [63:0] data, logic [7:0] strb);
    repeat ($urandom_range(max_delay)) @(negedge clk);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    do @(posedge clk); while (!wready);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = {$urandom(), $urandom()};
  endtask

  task automatic take_b(output logic [1:0] resp);
    repeat ($urandom_range(max_delay)) @(negedge clk);
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic take_r(output logic [63:0] data, output logic [1:0] resp);
    repeat ($urandom_range(max_delay)) @(negedge clk);
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic axi_write(logic [19:0] addr, logic [63:0] data, logic [7:0] strb,
                           output logic [1:0] resp);
    fork
      drive_aw(addr);
      drive_w(data, strb);
      take_b(resp);
    join
    accesses++;
  endtask

  task automatic axi_read(logic [19:0] addr, output logic [63:0] data, output logic [1:0] resp);
    fork
      begin
        repeat ($urandom_range(max_delay)) @(negedge clk);
        arvalid = 1'b1;
        araddr  = addr;
        arprot  = 3'($urandom);
        do @(posedge clk); while (!arready);
        @(negedge clk);
        arvalid = 1'b0;
        araddr  = 20'($urandom);
      end
      take_r(data, resp);
    join
    accesses++;
  endtask

  // Write, check the response, and update the model
  task automatic write_check(logic [19:0] addr, logic [63:0] data, logic [7:0] strb,
                             logic [1:0] expected_resp);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    if (resp !== expected_resp) begin
      fail($sformatf("write %h: resp %0d, expected %0d", addr, resp, expected_resp));
    end
    if (expected_resp == OKAY) model_write(addr, data, strb);
  endtask

  task automatic read_check(logic [19:0] addr, logic [63:0] expected, logic [1:0] expected_resp);
    logic [63:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== expected_resp || (expected_resp == OKAY && data !== expected)) begin
      fail($sformatf(
           "read %h: %h resp %0d, expected %h resp %0d", addr, data, resp, expected, expected_resp
           ));
    end
  endtask

  task automatic read_model(logic [19:0] addr);
    case (kind_of(
        addr
    ))
      KIND_GLOBAL: read_check(addr, expect_global(addr), OKAY);
      KIND_PORT: read_check(addr, expect_port(addr), OKAY);
      KIND_DECERR: read_check(addr, 64'd0, DECERR);
      default: fail("read_model on a forwarded address");
    endcase
  endtask

  // ------------------------------------------------------------------
  // Table responder
  // ------------------------------------------------------------------
  logic [63:0] table_mem       [logic [19:0]];
  int          table_requests;
  logic        exp_table_valid;
  logic [ 2:0] exp_table;
  logic        exp_active;
  logic [ 2:0] exp_port;
  logic [ 9:0] exp_index;
  logic        exp_word;
  logic        exp_high;

  function automatic logic [19:0] table_key(logic high, logic active, logic [2:0] tbl,
                                            logic [2:0] port, logic [9:0] index, logic word);
    return {high, active, tbl, port, index, word, 1'b0};
  endfunction

  function automatic logic [63:0] table_default(logic [19:0] key);
    return {12'h2A5, key, 12'h1C3, key};
  endfunction

  initial begin
    logic [19:0] key;
    logic        write;
    logic [63:0] data;
    logic [ 7:0] strb;
    host_req_ready = 1'b0;
    host_rsp_valid = 1'b0;
    host_rsp_rdata = 64'd0;
    host_rsp_resp  = OKAY;
    forever begin
      @(negedge clk);
      host_req_ready = ($urandom_range(2) == 0);
      host_rsp_valid = 1'b0;
      @(posedge clk);
      if (!rst && host_req_valid && host_req_ready) begin
        table_requests++;
        key = table_key(host_req_high, host_req_active, host_req_table, host_req_port,
                        host_req_index, host_req_word);
        write = host_req_write;
        data = host_req_wdata;
        strb = host_req_wstrb;
        if (!exp_table_valid) fail("unexpected table request");
        else if ({host_req_high, host_req_active, host_req_table, host_req_port, host_req_index,
                  host_req_word} !== {exp_high, exp_active, exp_table, exp_port, exp_index,
                                      exp_word}) begin
          fail($sformatf(
               "table request %b/%b/%0d/%0d/%0d/%0d, expected %b/%b/%0d/%0d/%0d/%0d",
               host_req_high,
               host_req_active,
               host_req_table,
               host_req_port,
               host_req_index,
               host_req_word,
               exp_high,
               exp_active,
               exp_table,
               exp_port,
               exp_index,
               exp_word
               ));
        end
        exp_table_valid = 1'b0;
        @(negedge clk);
        host_req_ready = 1'b0;
        repeat ($urandom_range(6)) @(negedge clk);
        host_rsp_valid = 1'b1;
        // Index 3 of every table answers SLVERR, as a bad entry would
        if (key[11:2] == 10'd3) begin
          host_rsp_resp  = SLVERR;
          host_rsp_rdata = 64'd0;
        end else begin
          host_rsp_resp = OKAY;
          if (write) begin
            if (strb != 8'hFF) fail("table write forwarded without every strobe");
            table_mem[key] = data;
            host_rsp_rdata = {$urandom(), $urandom()};
          end else begin
            host_rsp_rdata = table_mem.exists(key) ? table_mem[key] : table_default(key);
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Record responder
  // ------------------------------------------------------------------
  logic [63:0] record_mem        [13][8];
  int          record_requests;
  logic [78:0] last_record_write;

  initial begin
    rec_rsp_valid = 1'b0;
    rec_rsp_rdata = 64'd0;
    for (int r = 0; r < 13; r++) for (int i = 0; i < 8; i++) record_mem[r][i] = {r, i};
    forever begin
      @(posedge clk);
      if (!rst && rec_req_valid) begin
        int r;
        int i;
        record_requests++;
        r = rec_req_record;
        i = rec_req_offset;
        if (r > 12) fail("record request beyond 12");
        @(negedge clk);
        // Vary the answer time to make the block wait
        repeat ($urandom_range(3)) @(negedge clk);
        rec_rsp_valid = 1'b1;
        if (rec_req_write) begin
          last_record_write = {rec_req_record, rec_req_offset, rec_req_wdata, rec_req_wstrb};
          record_mem[r][i] = merge(record_mem[r][i], rec_req_wdata, rec_req_wstrb);
          rec_rsp_rdata = {$urandom(), $urandom()};
        end else begin
          rec_rsp_rdata = record_mem[r][i];
        end
        @(negedge clk);
        rec_rsp_valid = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Status inputs
  // ------------------------------------------------------------------
  task automatic randomize_status();
    init_done = 1'($urandom);
    line_up = 1'($urandom);
    pass_running = 1'($urandom);
    frame_number = $urandom();
    pass_cycles_last = $urandom();
    pass_cycles_max = $urandom();
    dba_passes = $urandom();
    dba_overruns = 16'($urandom);
    disc_dropped = 16'($urandom);
    irq_fhi = 1'($urandom);
    irq_eri = 1'($urandom);
    irq_cri = 1'($urandom);
    disc_sn = {$urandom(), $urandom()};
    disc_port = 3'($urandom);
    disc_position = 16'($urandom);
    disc_frame = $urandom();
    errgsr = 13'($urandom);
    commit_bank = 8'($urandom);
    copy_busy = 8'($urandom);
    for (int p = 0; p < P; p++) begin
      commit_frame[32*p+:32] = $urandom();
      rotation[10*p+:10] = 10'($urandom);
      burst_count[32*p+:32] = $urandom();
      reports_written[32*p+:32] = $urandom();
      reports_discarded[32*p+:32] = $urandom();
      drift_written[32*p+:32] = $urandom();
      maps_sent[32*p+:32] = $urandom();
      maps_withheld[32*p+:32] = $urandom();
      packets_sent[32*p+:32] = $urandom();
      packets_closed[32*p+:32] = $urandom();
      ranging_ranged[32*p+:32] = $urandom();
      ranging_failed[32*p+:32] = $urandom();
      lost_events[32*p+:32] = $urandom();
    end
    count_admitted = $urandom();
    count_late = $urandom();
    count_range = $urandom();
    hint_ignored = $urandom();
    hint_used_last = $urandom();
    hint_used_total = $urandom();
  endtask

  task automatic zero_status();
    randomize_status();
    {init_done, line_up, pass_running} = 3'b000;
    frame_number = 32'hFFFF_FFFF;
    {pass_cycles_last, pass_cycles_max, dba_passes, dba_overruns, disc_dropped} = '0;
    // Keep the discovery head's fields random, because the FIFO resets only its valid
    {irq_fhi, irq_eri, irq_cri, disc_valid} = '0;
    {errgsr, commit_bank, copy_busy, commit_frame, rotation, burst_count} = '0;
    {reports_written, reports_discarded, drift_written} = '0;
    {maps_sent, maps_withheld, packets_sent, packets_closed} = '0;
    {ranging_ranged, ranging_failed, lost_events} = '0;
    {count_admitted, count_late, count_range} = '0;
    {hint_ignored, hint_used_last, hint_used_total} = '0;
  endtask

  // Count discovery pops and cycles
  int disc_pops;
  int cycle;
  always @(posedge clk) begin
    cycle++;
    if (!rst && disc_pop) disc_pops++;
  end

  // ------------------------------------------------------------------
  // Scenarios
  // ------------------------------------------------------------------
  logic [19:0] global_addrs[17] = '{
      A_ID,
      A_CTRL,
      A_STATUS,
      A_FRAME,
      A_PASS_CYCLES,
      A_SUP_CFG,
      A_QUIET,
      A_COMMIT,
      A_SCRUB,
      A_IRQ,
      A_DISC_SN,
      A_DBA_STATS,
      A_DISC_INFO,
      A_EQD_TARGET,
      A_HINTS,
      A_HINT_DISCARDS,
      A_HINT_USE
  };
  logic [19:0] rw_global[6] = '{A_CTRL, A_SUP_CFG, A_QUIET, A_COMMIT, A_SCRUB, A_EQD_TARGET};

  function automatic logic [19:0] port_addr(int p, int index);
    return 20'('h400 + 'h80 * p + 8 * index);
  endfunction

  task automatic test_reset_values();
    int start_errors;
    start_errors = errors;
    $display("reset values of every register");
    // Reset values typed from the register tables
    read_check(A_ID, {
               32'h454C_4442,
               8'h12,
               4'(NUM_PORTS),
               4'(log2(ONUS_PER_PORT)),
               4'(log2(ALLOCS_PER_PORT)),
               12'h000
               }, OKAY);
    read_check(A_CTRL, 64'd0, OKAY);
    read_check(A_STATUS, 64'd0, OKAY);
    read_check(A_FRAME, 64'hFFFF_FFFF, OKAY);
    read_check(A_PASS_CYCLES, 64'd0, OKAY);
    read_check(A_SUP_CFG, 64'h2_0200_4082, OKAY);
    read_check(A_QUIET, 64'd96, OKAY);
    read_check(A_COMMIT, 64'd0, OKAY);
    read_check(A_SCRUB, 64'h0100_0000, OKAY);
    read_check(A_IRQ, 64'd0, OKAY);
    read_check(A_DISC_SN, 64'd0, OKAY);
    read_check(A_DBA_STATS, 64'd0, OKAY);
    read_check(A_DISC_INFO, 64'd0, OKAY);
    read_check(A_EQD_TARGET, 64'd0, OKAY);
    read_check(A_HINTS, 64'd0, OKAY);
    read_check(A_HINT_DISCARDS, 64'd0, OKAY);
    read_check(A_HINT_USE, 64'd0, OKAY);
    read_check(A_ERRGSR, 64'd0, OKAY);
    read_check(A_ERRDEVID, 64'd13, OKAY);
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_check(port_addr(p, 0), 64'd0, OKAY);
      read_check(port_addr(p, 1), 64'd38880, OKAY);
      read_check(port_addr(p, 2), 64'h0400_1010, OKAY);
      read_check(port_addr(p, 3), 64'd0, OKAY);
      read_check(port_addr(p, 4), 64'h3F_FFFF, OKAY);
      for (int i = 5; i <= 14; i++) read_check(port_addr(p, i), 64'd0, OKAY);
      read_check(port_addr(p, 15), 64'h3F_FFFF, OKAY);
    end
    // Effective values out of reset
    if (quiet_words !== 16'd96 || sup_rogue_count !== 2'd2 || sup_filter !== 12'd32 ||
        scrub_interval !== 16'd256 || scrub_enable !== 1'b0 || dba_enable !== 1'b0)
      fail("global configuration out of reset");
    check_config("reset");
    if (errors == start_errors) $display("  all reset values match");
  endtask

  task automatic test_rw();
    logic [63:0] data;
    $display("RW registers with random data and byte strobes");
    for (int n = 0; n < 300; n++) begin
      logic [19:0] addr;
      logic [ 7:0] strb;
      if ($urandom_range(1)) addr = rw_global[$urandom_range(5)];
      else if ($urandom_range(5) == 0) addr = port_addr($urandom_range(NUM_PORTS - 1), 15);
      else addr = port_addr($urandom_range(NUM_PORTS - 1), $urandom_range(5));
      strb = ($urandom_range(3) == 0) ? 8'hFF : 8'($urandom);
      data = {$urandom(), $urandom()};
      // Keep the QUIET floor reachable
      if (addr == A_SUP_CFG && $urandom_range(1)) data[31:20] = 12'($urandom_range(40));
      write_check(addr, data, strb, OKAY);
      if ($urandom_range(1)) read_model(addr);
      else read_model(rw_global[$urandom_range(5)]);
      check_config($sformatf("write %0d", n));
    end
    // Clamps at their edges
    write_check(port_addr(0, 1), 64'd38881, 8'hFF, OKAY);
    check_config("capacity 38881");
    write_check(port_addr(0, 1), 64'd38879, 8'hFF, OKAY);
    write_check(port_addr(0, 2), 64'h0000_0F00, 8'hFF, OKAY);
    check_config("min grant 15");
    write_check(port_addr(0, 2), 64'h0000_1100, 8'hFF, OKAY);
    write_check(A_SUP_CFG, {2'd1, 12'd100, 8'd4, 8'd20, 4'd2}, 8'hFF, OKAY);
    write_check(A_QUIET, 64'd239, 8'hFF, OKAY);
    check_config("quiet below floor");
    write_check(A_QUIET, 64'd241, 8'hFF, OKAY);
    check_config("quiet above floor");
    write_check(A_SUP_CFG, {2'd3, 12'd4095, 8'd4, 8'd255, 4'd2}, 8'hFF, OKAY);
    check_config("largest floor");
    write_check(A_SUP_CFG, {2'd2, 12'd44, 8'd24, 8'd8, 4'd2}, 8'hFF, OKAY);
    check_config("filter one below release plus 21");
    write_check(A_SUP_CFG, {2'd2, 12'd45, 8'd24, 8'd8, 4'd2}, 8'hFF, OKAY);
    check_config("filter at release plus 21");
    write_check(A_SUP_CFG, {2'd2, 12'd0, 8'd255, 8'd8, 4'd2}, 8'hFF, OKAY);
    check_config("filter 0, release 255");
    write_check(A_QUIET, 64'd38881, 8'hFF, OKAY);
    check_config("quiet 38881");
    write_check(A_QUIET, 64'hFFFF, 8'hFF, OKAY);
    check_config("quiet 65535");
    write_check(A_QUIET, 64'd38880, 8'hFF, OKAY);
    check_config("quiet 38880");
    write_check(A_SCRUB, 64'h0004_0001, 8'hFF, OKAY);
    check_config("scrub interval 4");
    write_check(A_SCRUB, 64'h0000_0001, 8'hFF, OKAY);
    check_config("scrub interval 0");
    write_check(A_SCRUB, 64'h0005_0000, 8'hFF, OKAY);
    check_config("scrub interval 5");
    write_check(A_CTRL, 64'h7, 8'hFF, OKAY);
    check_config("lead 3");
    write_check(port_addr(NUM_PORTS - 1, 5), 64'h0123_4567_89AB_CDEF, 8'hFF, OKAY);
    check_config("window kind 3");
    for (int i = 0; i < 6; i++) read_model(rw_global[i]);
  endtask

  task automatic test_ro();
    $display("read-only registers ignore writes and return their inputs");
    randomize_status();
    disc_valid = 1'b0;
    for (int i = 0; i < 17; i++) begin
      if (global_addrs[i] inside {A_CTRL, A_SUP_CFG, A_QUIET, A_COMMIT, A_SCRUB, A_EQD_TARGET})
        continue;
      write_check(global_addrs[i], {$urandom(), $urandom()}, 8'hFF, OKAY);
      read_model(global_addrs[i]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 6; i <= 14; i++) begin
        write_check(port_addr(p, i), {$urandom(), $urandom()}, 8'hFF, OKAY);
        read_model(port_addr(p, i));
      end
    end
    write_check(A_ERRGSR, 64'h1FFF, 8'hFF, OKAY);
    read_check(A_ERRGSR, {51'd0, errgsr}, OKAY);
    read_check(A_ERRDEVID, 64'd13, OKAY);
    check_config("after read-only writes");
  endtask

  task automatic test_commit_and_window();
    logic [7:0] taken;
    logic [1:0] race_resp;
    $display("COMMIT set and take, WINDOW take");
    write_check(A_COMMIT, 64'hFF, 8'hFF, OKAY);
    read_model(A_COMMIT);
    write_check(A_COMMIT, 64'h00, 8'hFF, OKAY);
    read_model(A_COMMIT);
    check_config("commit set");
    // Take some requests
    taken = 8'($urandom) & g_commit;
    @(negedge clk);
    commit_taken = taken;
    @(negedge clk);
    commit_taken = 0;
    g_commit = g_commit & ~taken;
    read_model(A_COMMIT);
    check_config("commit taken");
    // A take races a set: a take before the write is accepted leaves the bit set, a
    // take after the write's response clears it, and in between either is legal
    for (int d = 0; d < 14; d++) begin
      int write_start;
      int write_done;
      int take_cycle;
      logic [7:0] bit_mask;
      bit_mask = 8'(1 << (NUM_PORTS - 1));
      write_start = cycle;
      fork
        begin
          axi_write(A_COMMIT, 64'(bit_mask), 8'h01, race_resp);
          write_done = cycle;
          if (race_resp !== OKAY) fail("COMMIT write resp");
        end
        begin
          repeat (d) @(negedge clk);
          commit_taken = bit_mask;
          @(posedge clk);
          take_cycle = cycle;
          @(negedge clk);
          commit_taken = 0;
        end
      join
      if (take_cycle <= write_start + 1 && commit_pending[NUM_PORTS-1] !== 1'b1)
        fail($sformatf("set after a take lost (delay %0d)", d));
      if (take_cycle > write_done && commit_pending[NUM_PORTS-1] !== 1'b0)
        fail($sformatf("take after a set did not clear (delay %0d)", d));
      g_commit[NUM_PORTS-1] = commit_pending[NUM_PORTS-1];
      read_check(A_COMMIT, 64'(g_commit), OKAY);
    end
    // Window kind clears on a take, other fields stay
    for (int p = 0; p < NUM_PORTS; p++) begin
      write_check(port_addr(p, 5), {32'd0, 16'(100 + p), 8'(p), 5'd0, 1'(p % 3 != 0), 2'(1 + p % 2)},
                  8'hFF, OKAY);
    end
    check_config("windows set");
    @(negedge clk);
    window_taken = 8'b0000_0101;
    @(negedge clk);
    window_taken = 0;
    p_window[0][1:0] = 0;
    p_window[2][1:0] = 0;
    check_config("windows taken");
    for (int p = 0; p < NUM_PORTS; p++) read_model(port_addr(p, 5));
    // A take races a window write, judged as for COMMIT
    for (int d = 0; d < 14; d++) begin
      int write_start;
      int write_done;
      int take_cycle;
      write_start = cycle;
      fork
        begin
          write_check(port_addr(NUM_PORTS - 1, 5), 64'h0040_0002, 8'hFF, OKAY);
          write_done = cycle;
        end
        begin
          repeat (d) @(negedge clk);
          window_taken = 8'(1 << (NUM_PORTS - 1));
          @(posedge clk);
          take_cycle = cycle;
          @(negedge clk);
          window_taken = 0;
        end
      join
      if (take_cycle <= write_start + 1 && port_window_kind[2*(NUM_PORTS-1)+:2] !== 2'd2)
        fail($sformatf("window written after a take lost (delay %0d)", d));
      if (take_cycle > write_done && port_window_kind[2*(NUM_PORTS-1)+:2] !== 2'd0)
        fail($sformatf("take after a window write did not clear it (delay %0d)", d));
      p_window[NUM_PORTS-1][1:0] = port_window_kind[2*(NUM_PORTS-1)+:2];
      read_model(port_addr(NUM_PORTS - 1, 5));
    end
    check_config("window races");
  endtask

  // OCC_MAX25 at 0x78 and the WINDOW rate, against values typed from the Port registers table
  task automatic test_dual_rate();
    logic [19:0] occ25;
    logic [19:0] window;
    int start_errors;
    start_errors = errors;
    $display("OCC_MAX25 and WINDOW rate");
    for (int p = 0; p < NUM_PORTS; p++) begin
      occ25  = port_addr(p, 15);
      window = port_addr(p, 5);
      // 22 bits read back, the rest reads zero, OCC_MAX keeps its own value
      write_check(port_addr(p, 4), 64'h0000_0000_0012_3456, 8'hFF, OKAY);
      write_check(occ25, 64'hFFFF_FFFF_FFFF_FFFF, 8'hFF, OKAY);
      read_check(occ25, 64'h3F_FFFF, OKAY);
      read_check(port_addr(p, 4), 64'h12_3456, OKAY);
      write_check(occ25, 64'd0, 8'hFF, OKAY);
      read_check(occ25 | 20'h7, 64'd0, OKAY);
      check_config($sformatf("port %0d OCC_MAX25 zero", p));
      write_check(occ25, 64'h0000_0000_00AB_CDEF, 8'h02, OKAY);
      read_check(occ25, 64'h00_CD00, OKAY);
      write_check(occ25, 64'h0000_0000_002B_CDEF, 8'h05, OKAY);
      read_check(occ25, 64'h2B_CDEF, OKAY);
      write_check(occ25, 64'(22'd400 + 22'(p)), 8'hFF, OKAY);
      read_check(occ25, 64'(22'd400 + 22'(p)), OKAY);
      write_check(port_addr(p, 4), 64'd1000, 8'hFF, OKAY);
      read_check(occ25, 64'(22'd400 + 22'(p)), OKAY);
      check_config($sformatf("port %0d limits apart", p));

      // The rate bit reads back and drives window_rate, bits 7:3 stay zero
      write_check(window, 64'h0000_0000_0050_03FE, 8'hFF, OKAY);
      read_check(window, 64'h0050_0306, OKAY);
      if (port_window_rate[p] !== 1'b1 || port_window_kind[2*p+:2] !== 2'd2)
        fail($sformatf("port %0d window rate %b kind %0d after a 25G ranging window", p,
                       port_window_rate[p], port_window_kind[2*p+:2]));
      write_check(window, 64'h0000_0000_0000_00FB, 8'h01, OKAY);
      read_check(window, 64'h0050_0303, OKAY);
      if (port_window_rate[p] !== 1'b0) fail($sformatf("port %0d window rate not cleared", p));
      write_check(window, 64'h0000_0000_0000_0004, 8'h01, OKAY);
      read_check(window, 64'h0050_0304, OKAY);
      check_config($sformatf("port %0d rate with kind 0", p));
      write_check(window, 64'h0000_0000_0100_0005, 8'hFF, OKAY);
      read_check(window, 64'h0100_0005, OKAY);
    end

    // The tick clears the kind and keeps the rate
    @(negedge clk);
    window_taken = 8'((1 << NUM_PORTS) - 1);
    @(negedge clk);
    window_taken = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      p_window[p][1:0] = 0;
      read_check(port_addr(p, 5), 64'h0100_0004, OKAY);
      if (port_window_rate[p] !== 1'b1 || port_window_kind[2*p+:2] !== 2'd0)
        fail($sformatf("port %0d window rate %b kind %0d after the take", p, port_window_rate[p],
                       port_window_kind[2*p+:2]));
    end
    check_config("rate kept by the take");

    // Ports of the build answer at 0x78 and those above it do not
    for (int p = 0; p < 8; p++) begin
      if (p < NUM_PORTS) read_check(port_addr(p, 15) | 20'($urandom_range(7)), 64'(p_occ25[p]), OKAY);
      else read_check(port_addr(p, 15) | 20'($urandom_range(7)), 64'd0, DECERR);
    end
    if (errors == start_errors) $display("  OCC_MAX25 and WINDOW rate match");
  endtask

  task automatic test_decode_errors();
    logic [19:0] bad[$];
    $display("DECERR and SLVERR");
    bad = '{
        20'h00088,
        20'h00090,
        20'h00100,
        20'h003F8,
        20'h00800,
        20'h00FF8,
        20'h01340,
        20'h01DF8,
        20'h01E08,
        20'h01FC0,
        20'h01FD0,
        20'h01FF8,
        20'h02000,
        20'h10000,
        20'h1FFF8,
        20'h84000,
        20'h9FFF8,
        20'hFFFF8
    };
    for (int p = NUM_PORTS; p < 8; p++) begin
      bad.push_back(port_addr(p, $urandom_range(14)));
      bad.push_back(port_addr(p, 15));
    end
    // Entries beyond the build's size
    if (NUM_PORTS < 8) begin
      bad.push_back(20'h20000 + 20'(16 * 1024 * NUM_PORTS));
      bad.push_back(20'h80000 + 20'(8 * 256 * NUM_PORTS));
    end
    if (ALLOCS_PER_PORT < 1024) begin
      bad.push_back(20'h40000 + 20'(16 * ALLOCS_PER_PORT));
      bad.push_back(20'hA0008 + 20'(16 * (1024 + ALLOCS_PER_PORT)));
      bad.push_back(20'hC0008 + 20'(16 * (1024 * (NUM_PORTS - 1) + ALLOCS_PER_PORT)));
    end
    if (NUM_PORTS < 8) bad.push_back(20'hC0000 + 20'(16 * 1024 * NUM_PORTS));
    // The second state window, as the first
    if (NUM_PORTS < 8) bad.push_back(20'hE0000 + 20'(16 * 1024 * NUM_PORTS));
    if (ALLOCS_PER_PORT < 1024) begin
      bad.push_back(20'hE0008 + 20'(16 * ALLOCS_PER_PORT));
      bad.push_back(20'hE0000 + 20'(16 * (1024 * (NUM_PORTS - 1) + ALLOCS_PER_PORT)));
    end
    if (ONUS_PER_PORT < 256) bad.push_back(20'h80000 + 20'(8 * (256 + ONUS_PER_PORT)));
    table_requests  = 0;
    record_requests = 0;
    foreach (bad[i]) begin
      if (kind_of(bad[i]) != KIND_DECERR) fail($sformatf("list entry %h is mapped", bad[i]));
      read_check(bad[i] | 20'($urandom_range(7)), 64'd0, DECERR);
      write_check(bad[i], {$urandom(), $urandom()}, 8'hFF, DECERR);
    end
    // Writes to read-only windows and partial table writes
    write_check(20'hA0000, 64'd1, 8'hFF, SLVERR);
    write_check(20'h40018, 64'd1, 8'hFF, SLVERR);
    write_check(20'h60000, 64'd1, 8'hFF, SLVERR);
    write_check(20'hE0000, 64'd1, 8'hFF, SLVERR);
    write_check(20'hE0008 + 20'(16 * (1024 * (NUM_PORTS - 1) + ALLOCS_PER_PORT - 1)), 64'd1,
                8'hFF, SLVERR);
    write_check(20'hE0018, 64'd1, 8'h0F, SLVERR);
    write_check(20'hC0000, 64'd1, 8'hFF, SLVERR);
    write_check(20'hC0008 + 20'(16 * (1024 * (NUM_PORTS - 1) + ALLOCS_PER_PORT - 1)), 64'd1,
                8'hFF, SLVERR);
    write_check(20'hC0018, 64'd1, 8'h0F, SLVERR);
    write_check(20'h20000, 64'd1, 8'h7F, SLVERR);
    write_check(20'h80008, 64'd1, 8'h0F, SLVERR);
    write_check(20'h20008, 64'd1, 8'h00, SLVERR);
    if (table_requests != 0 || record_requests != 0) begin
      fail(
          $sformatf(
          "%0d table and %0d record requests from refused accesses", table_requests, record_requests
          ));
    end
    check_config("after refused accesses");
  endtask

  // Independent decode of a table window address
  task automatic table_access(logic [19:0] addr, logic write, logic [63:0] data);
    logic [63:0] got;
    logic [1:0] resp;
    logic [19:0] key;
    int e;
    exp_active = (addr[19:17] == 5);
    exp_high = (addr[19:17] == 7);
    case (addr[19:17])
      1, 5: exp_table = {1'b0, `ELD_TBL_SLA};
      2: exp_table = {1'b0, `ELD_TBL_REPORT};
      3, 7: exp_table = {1'b0, `ELD_TBL_STATE};
      6: exp_table = `ELD_TBL_HINT;
      default: exp_table = {1'b0, `ELD_TBL_ONU};
    endcase
    if (addr[19:17] == 4) begin
      e = (int'(addr) - 'h80000) / 8;
      exp_port = 3'(e / 256);
      exp_index = 10'(e % 256);
      exp_word = 0;
    end else begin
      e = (int'(addr) % 'h20000) / 16;
      exp_port = 3'(e / 1024);
      exp_index = 10'(e % 1024);
      exp_word = addr[3];
    end
    exp_table_valid = 1'b1;
    key = table_key(exp_high, exp_active, exp_table, exp_port, exp_index, exp_word);
    if (write) begin
      axi_write(addr, data, 8'hFF, resp);
      if (resp !== ((exp_index == 3) ? SLVERR : OKAY))
        fail($sformatf("table write %h resp %0d", addr, resp));
    end else begin
      axi_read(addr, got, resp);
      if (exp_index == 3) begin
        if (resp !== SLVERR) fail($sformatf("table read %h resp %0d", addr, resp));
      end else if (resp !== OKAY || got !== (table_mem.exists(
              key
          ) ? table_mem[key] : table_default(
              key
          ))) begin
        fail($sformatf("table read %h: %h resp %0d", addr, got, resp));
      end
    end
    if (exp_table_valid) fail($sformatf("no table request for %h", addr));
    exp_table_valid = 1'b0;
  endtask

  task automatic test_tables();
    int start;
    $display("table windows round trip");
    start = accesses;
    for (int n = 0; n < 120; n++) begin
      logic [19:0] addr;
      int p;
      p = $urandom_range(NUM_PORTS - 1);
      case ($urandom_range(
          6
      ))
        0:
        addr = 20'h20000 +
            20'(16 * (1024 * p + $urandom_range(ALLOCS_PER_PORT - 1)) + 8 * $urandom_range(1));
        1:
        addr = 20'hA0000 +
            20'(16 * (1024 * p + $urandom_range(ALLOCS_PER_PORT - 1)) + 8 * $urandom_range(1));
        2:
        addr = 20'h40000 +
            20'(16 * (1024 * p + $urandom_range(ALLOCS_PER_PORT - 1)) + 8 * $urandom_range(1));
        3:
        addr = 20'h60000 +
            20'(16 * (1024 * p + $urandom_range(ALLOCS_PER_PORT - 1)) + 8 * $urandom_range(1));
        4:
        addr = 20'hC0000 +
            20'(16 * (1024 * p + $urandom_range(ALLOCS_PER_PORT - 1)) + 8 * $urandom_range(1));
        5:
        addr = 20'hE0000 +
            20'(16 * (1024 * p + $urandom_range(ALLOCS_PER_PORT - 1)) + 8 * $urandom_range(1));
        default: addr = 20'h80000 + 20'(8 * (256 * p + $urandom_range(ONUS_PER_PORT - 1)));
      endcase
      if (n % 10 == 0) begin
        if (addr[19:17] == 4) addr[10:3] = 8'd3;
        else addr[13:4] = 10'd3;
      end
      if (kind_of(addr) != KIND_TABLE) fail($sformatf("generated %h is not a table entry", addr));
      if ((addr[19:17] == 1 || addr[19:17] == 4) && $urandom_range(1)) begin
        table_access(addr, 1'b1, {$urandom(), $urandom()});
      end
      table_access(addr, 1'b0, 64'd0);
    end
    // Last entry of the last port of each window
    table_access(20'h20000 + 20'(16 * (1024 * (NUM_PORTS - 1) + ALLOCS_PER_PORT - 1) + 8), 1'b1,
                 64'hDEAD_BEEF_0000_0001);
    table_access(20'h20000 + 20'(16 * (1024 * (NUM_PORTS - 1) + ALLOCS_PER_PORT - 1) + 8), 1'b0,
                 64'd0);
    table_access(20'h80000 + 20'(8 * (256 * (NUM_PORTS - 1) + ONUS_PER_PORT - 1)), 1'b1,
                 64'h0000_0000_0123_4567);
    table_access(20'h80000 + 20'(8 * (256 * (NUM_PORTS - 1) + ONUS_PER_PORT - 1)), 1'b0, 64'd0);
    table_access(20'hC0000 + 20'(16 * (1024 * (NUM_PORTS - 1) + ALLOCS_PER_PORT - 1) + 8), 1'b0,
                 64'd0);
    // Both state windows of one entry, all four words
    for (int word = 0; word < 4; word++) begin
      table_access(((word < 2) ? 20'h60000 : 20'hE0000) +
                   20'(16 * (1024 * (NUM_PORTS - 1) + ALLOCS_PER_PORT - 1) + 8 * (word % 2)), 1'b0,
                   64'd0);
    end
    $display("  %0d table accesses", accesses - start);
  endtask

  task automatic test_records();
    logic [63:0] got;
    logic [ 1:0] resp;
    $display("record forwarding");
    for (int n = 0; n < 60; n++) begin
      int r;
      int i;
      logic [63:0] data;
      logic [7:0] strb;
      r = (n < 8) ? 12 : $urandom_range(12);
      i = (n < 8) ? n : $urandom_range(7);
      data = {$urandom(), $urandom()};
      strb = 8'($urandom);
      if ($urandom_range(1)) begin
        axi_write(20'h01000 + 20'(64 * r + 8 * i), data, strb, resp);
        if (resp !== OKAY) fail("record write resp");
        if (last_record_write !== {4'(r), 3'(i), data, strb}) begin
          fail($sformatf("record write forwarded as %h", last_record_write));
        end
      end
      axi_read(20'h01000 + 20'(64 * r + 8 * i), got, resp);
      if (resp !== OKAY || got !== record_mem[r][i]) begin
        fail($sformatf("record %0d reg %0d: %h, expected %h", r, i, got, record_mem[r][i]));
      end
    end
  endtask

  // The hint counters read as their inputs, also when they change in the cycle
  // before the read is accepted
  task automatic test_hint_counters();
    logic [19:0] addrs[3] = '{A_HINTS, A_HINT_DISCARDS, A_HINT_USE};
    int saved_delay;
    $display("hint counters");
    saved_delay = max_delay;
    max_delay = 0;
    for (int n = 0; n < 30; n++) begin
      @(negedge clk);
      count_admitted = $urandom();
      count_late = $urandom();
      count_range = $urandom();
      hint_ignored = $urandom();
      hint_used_last = $urandom();
      hint_used_total = $urandom();
      read_check(addrs[n % 3], expect_global(addrs[n % 3]), OKAY);
    end
    max_delay = saved_delay;
    // Fields in place, checked against values typed from the register table
    @(negedge clk);
    count_admitted = 32'h0000_0011;
    count_late = 32'h0000_0022;
    count_range = 32'h0000_0033;
    hint_ignored = 32'h0000_0044;
    hint_used_last = 32'h0000_0055;
    hint_used_total = 32'h0000_0066;
    read_check(A_HINTS, 64'h0000_0022_0000_0011, OKAY);
    read_check(A_HINT_DISCARDS, 64'h0000_0044_0000_0033, OKAY);
    read_check(A_HINT_USE, 64'h0000_0066_0000_0055, OKAY);
    write_check(A_HINT_USE, 64'hFFFF_FFFF_FFFF_FFFF, 8'hFF, OKAY);
    read_check(A_HINT_USE, 64'h0000_0066_0000_0055, OKAY);
    read_check(A_HINT_USE | 20'h7, 64'h0000_0066_0000_0055, OKAY);
    read_check(20'h00088, 64'd0, DECERR);
  endtask

  task automatic test_discovery();
    int start_pops;
    $display("discovery head pops only on a valid read");
    start_pops = disc_pops;

    // Read an empty FIFO whose head storage holds stale or random bits
    disc_valid = 1'b0;
    disc_sn = {$urandom(), $urandom()} | 64'd1;
    disc_port = 3'($urandom);
    disc_position = 16'($urandom) | 16'd1;
    disc_frame = $urandom() | 32'd1;
    read_check(A_DISC_INFO, 64'd0, OKAY);
    read_check(A_DISC_SN, 64'd0, OKAY);
    if (disc_pops != start_pops) fail("pop without a valid head");
    disc_valid = 1'b1;
    read_model(A_DISC_SN);
    if (disc_pops != start_pops) fail("DISCOVERY_SN popped");
    read_model(A_DISC_INFO);
    if (disc_pops != start_pops + 1) fail("valid DISCOVERY_INFO read did not pop once");
    write_check(A_DISC_INFO, 64'd0, 8'hFF, OKAY);
    if (disc_pops != start_pops + 1) fail("write popped");
    disc_valid = 1'b0;
  endtask

  // Write and read offered in the same cycle: the write goes first
  task automatic test_write_before_read();
    logic [63:0] got;
    logic [ 1:0] wresp;
    logic [ 1:0] rresp_seen;
    $display("write before read when both wait");
    for (int n = 0; n < 20; n++) begin
      logic [19:0] addr;
      logic [63:0] data;
      addr = (n % 2) ? A_EQD_TARGET : port_addr(n % NUM_PORTS, 3);
      data = {$urandom(), $urandom()};
      @(negedge clk);
      awvalid = 1'b1;
      awaddr  = addr;
      wvalid  = 1'b1;
      wdata   = data;
      wstrb   = 8'hFF;
      arvalid = 1'b1;
      araddr  = addr;
      fork
        begin
          do @(posedge clk); while (!awready);
          @(negedge clk);
          awvalid = 1'b0;
        end
        begin
          do @(posedge clk); while (!wready);
          @(negedge clk);
          wvalid = 1'b0;
        end
        begin
          do @(posedge clk); while (!arready);
          @(negedge clk);
          arvalid = 1'b0;
        end
        take_b(wresp);
        take_r(got, rresp_seen);
      join
      model_write(addr, data, 8'hFF);
      if (got !== ((n % 2) ? expect_global(addr) : expect_port(addr)) || wresp !== OKAY)
        fail($sformatf("read beside a write returned %h", got));
    end
    check_config("write before read");
  endtask

  // Keep the channels busy with reads and writes that overlap
  task automatic test_overlap();
    $display("overlapping reads and writes with backpressure");
    max_delay = 6;
    for (int n = 0; n < 100; n++) begin
      logic [63:0] data;
      logic [ 1:0] resp;
      logic [63:0] got;
      logic [ 1:0] got_resp;
      logic [19:0] waddr;
      logic [19:0] raddr;
      waddr = port_addr($urandom_range(NUM_PORTS - 1), 4);
      raddr = A_SUP_CFG;
      data  = {$urandom(), $urandom()};
      fork
        axi_write(waddr, data, 8'hFF, resp);
        axi_read(raddr, got, got_resp);
      join
      model_write(waddr, data, 8'hFF);
      if (resp !== OKAY || got_resp !== OKAY || got !== {30'd0, g_sup}) fail("overlap");
    end
    max_delay = 3;
    check_config("overlap");
  endtask

  // Reset in mid-traffic, with requests waiting in the first cycle after it
  task automatic test_reset();
    logic [63:0] got;
    logic [ 1:0] resp;
    $display("reset under traffic and an access in the first cycle after it");
    fork
      begin
        write_check(A_QUIET, 64'd500, 8'hFF, OKAY);
      end
      begin
        repeat (2) @(negedge clk);
        rst = 1'b1;
      end
    join_any
    disable fork;
    @(negedge clk);
    rst = 1'b1;
    awvalid = 1'b1;
    awaddr = A_EQD_TARGET;
    wvalid = 1'b1;
    wdata = 64'h1_2345;
    wstrb = 8'hFF;
    arvalid = 1'b1;
    araddr = A_SUP_CFG;
    bready = 1'b0;
    rready = 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (awready || wready || arready) fail("ready during reset");
      if (bvalid || rvalid) fail("response during reset");
    end
    @(negedge clk);
    rst = 1'b0;
    model_reset();
    @(posedge clk);
    if (!(awready && wready && arready)) fail("not ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    fork
      take_b(resp);
      take_r(got, resp);
    join
    model_write(A_EQD_TARGET, 64'h1_2345, 8'hFF);
    if (got !== {30'd0, g_sup}) fail("first read after reset");
    read_model(A_EQD_TARGET);
    read_model(A_QUIET);
    check_config("after reset");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    accesses = 0;
    table_requests = 0;
    record_requests = 0;
    disc_pops = 0;
    exp_table_valid = 1'b0;
    rst = 1'b1;
    {awvalid, wvalid, arvalid, bready, rready} = '0;
    awaddr = '0;
    awprot = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    arprot = '0;
    commit_taken = '0;
    window_taken = '0;
    zero_status();
    model_reset();
    repeat (4) @(negedge clk);
    rst = 1'b0;

    test_reset_values();
    test_rw();
    test_ro();
    test_commit_and_window();
    test_dual_rate();
    test_decode_errors();
    test_tables();
    test_records();
    test_hint_counters();
    test_discovery();
    test_write_before_read();
    test_overlap();
    test_reset();

    $display("%0d accesses, %0d errors", accesses, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  // Bound checker
  bind eld_regs eld_regs_checker #(.NUM_PORTS(NUM_PORTS)) u_checker (.*);
  bind eld_regs_port eld_regs_port_checker u_checker (.*);

endmodule
