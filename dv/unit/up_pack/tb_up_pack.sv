// Upstream packer testbench at both rates

`include "eld_defs.vh"

// One payload path with its stimulus, reference and scoreboard
module up_pack_bench #(
    parameter int NUM_PORTS = 1
) (
    input  logic clk,
    input  logic rst,
    input  bit   run_10g,
    input  bit   run_25g,
    output bit   done
);

  localparam int DEPTH = 128;
  localparam int LEVEL_W = 8;
  localparam int WORD_W = `ELD_PHY_DATA_W;
  localparam int BEAT_BYTES = `ELD_BEAT_BYTES;

  // Beats that a single port has written, two of them in the output stage,
  // before the buffer refuses one while the stream is held off from empty
  localparam int FILL_BEATS = DEPTH + 1;

  // Line words per core cycle, as 311.04 / 480
  localparam int LINE_STEP = 31104;
  localparam int CORE_STEP = 48000;

  // How an allocation's payload ends
  localparam int END_LAST = 0;
  localparam int END_CLOSE_WORD = 1;
  localparam int END_CLOSE_ALONE = 2;

  // What became of a packet
  localparam int OUT_COMPLETE = 0;
  localparam int OUT_EARLY = 1;
  localparam int OUT_OVERFLOW = 2;
  localparam int OUT_DROPPED = 3;

  typedef struct {
    int len;
    int rate;
    int kind;
    int gap;
    int close_delay;
    int poison_at;
    int poison_percent;
  } plan_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  keep;
    logic [7:0]   user;
    logic         last;
    logic [12:0]  tid;
    int           packet;
    int           index;
  } beat_t;

  typedef struct {
    logic [12:0] tid;
    int          rate;
    int          len;
    int          kind;
    int          first_beat;
    int          beats;
    int          outcome;
  } packet_t;

  typedef struct {
    logic [1:0]  sev;
    logic [7:0]  ierr;
    logic [63:0] addr;
    logic        covered;
  } event_t;

  logic [        NUM_PORTS-1:0] s_pay_valid;
  logic [   WORD_W*NUM_PORTS-1:0] s_pay_word;
  logic [        NUM_PORTS-1:0] s_pay_rate;
  logic [        NUM_PORTS-1:0] s_pay_poison;
  logic [     13*NUM_PORTS-1:0] s_pay_alloc;
  logic [        NUM_PORTS-1:0] s_pay_first;
  logic [        NUM_PORTS-1:0] s_pay_last;
  logic [        NUM_PORTS-1:0] s_pay_close;
  logic                         m_axis_up_tvalid;
  logic                         m_axis_up_tready;
  logic [                255:0] m_axis_up_tdata;
  logic [                 31:0] m_axis_up_tkeep;
  logic                         m_axis_up_tlast;
  logic [                  2:0] m_axis_up_tdest;
  logic [                 12:0] m_axis_up_tid;
  logic [                  7:0] m_axis_up_tuser;
  logic [        NUM_PORTS-1:0] ev_valid;
  logic [        NUM_PORTS-1:0] ev_ready;
  logic [      4*NUM_PORTS-1:0] ev_record;
  logic [      2*NUM_PORTS-1:0] ev_sev;
  logic [      8*NUM_PORTS-1:0] ev_ierr;
  logic [     64*NUM_PORTS-1:0] ev_addr;
  logic [        NUM_PORTS-1:0] ev_covered;
  logic [     32*NUM_PORTS-1:0] packets_sent;
  logic [     32*NUM_PORTS-1:0] packets_closed;
  logic [LEVEL_W*NUM_PORTS-1:0] buffer_level;

  eld_up_payload #(
      .NUM_PORTS(NUM_PORTS),
      .DEPTH    (DEPTH),
      .LEVEL_W  (LEVEL_W)
  ) u_dut (
      .clk             (clk),
      .rst             (rst),
      .s_pay_valid     (s_pay_valid),
      .s_pay_word      (s_pay_word),
      .s_pay_rate      (s_pay_rate),
      .s_pay_poison    (s_pay_poison),
      .s_pay_alloc     (s_pay_alloc),
      .s_pay_first     (s_pay_first),
      .s_pay_last      (s_pay_last),
      .s_pay_close     (s_pay_close),
      .m_axis_up_tvalid(m_axis_up_tvalid),
      .m_axis_up_tready(m_axis_up_tready),
      .m_axis_up_tdata (m_axis_up_tdata),
      .m_axis_up_tkeep (m_axis_up_tkeep),
      .m_axis_up_tlast (m_axis_up_tlast),
      .m_axis_up_tdest (m_axis_up_tdest),
      .m_axis_up_tid   (m_axis_up_tid),
      .m_axis_up_tuser (m_axis_up_tuser),
      .ev_valid        (ev_valid),
      .ev_ready        (ev_ready),
      .ev_record       (ev_record),
      .ev_sev          (ev_sev),
      .ev_ierr         (ev_ierr),
      .ev_addr         (ev_addr),
      .ev_covered      (ev_covered),
      .packets_sent    (packets_sent),
      .packets_closed  (packets_closed),
      .buffer_level    (buffer_level)
  );

  // The record takes a payload error in every cycle
  assign ev_ready = '1;

  // Phase settings
  string            phase_name;
  bit               phase_25g;
  bit               fill_exact;
  bit               hold_low;
  int               ready_percent;

  // Results by rate group
  int               errors_10g;
  int               errors_25g;
  int               phases_10g;
  int               phases_25g;
  int               beats_checked;
  int               events_checked;
  int               packets_checked;
  int               words_driven;
  int               overflow_closes;
  int               whole_drops;
  int               phase_errors;
  int               phase_prints;

  // Stimulus per port
  plan_t            plans           [NUM_PORTS] [$];
  plan_t            cur             [NUM_PORTS];
  int               state           [NUM_PORTS];
  int               pace            [NUM_PORTS];
  int               left            [NUM_PORTS];
  int               word_index      [NUM_PORTS];
  int               local_alloc     [NUM_PORTS];
  logic      [12:0] tid_now         [NUM_PORTS];
  logic             rate_now        [NUM_PORTS];

  // Reference packer per port
  logic      [ 7:0] pack_bytes      [NUM_PORTS] [BEAT_BYTES];
  int               pack_count      [NUM_PORTS];
  logic      [ 7:0] pack_user       [NUM_PORTS];
  bit               pack_open       [NUM_PORTS];
  bit               pack_any_beat   [NUM_PORTS];
  bit               pack_discard    [NUM_PORTS];
  bit               pack_poisoned   [NUM_PORTS];
  int               pack_outcome    [NUM_PORTS];
  int               pack_written    [NUM_PORTS];

  // Scoreboard per port
  beat_t            exp_beats       [NUM_PORTS] [$];
  packet_t          exp_packets     [NUM_PORTS] [$];
  logic      [12:0] exp_poison      [NUM_PORTS] [$];
  event_t           exp_loss        [NUM_PORTS] [$];
  beat_t            got_beats       [NUM_PORTS] [$];
  event_t           got_events      [NUM_PORTS] [$];
  int               total_sent      [NUM_PORTS];
  int               total_closed    [NUM_PORTS];

  localparam int ST_IDLE = 0;
  localparam int ST_GAP = 1;
  localparam int ST_WORDS = 2;
  localparam int ST_CLOSE = 3;

  function automatic void fail(string what);
    if (phase_prints < 8) $display("  ERROR [%0d ports, %s] %s", NUM_PORTS, phase_name, what);
    phase_prints++;
    phase_errors++;
  endfunction

  function automatic int word_bytes(int rate);
    return (rate != 0) ? `ELD_WORD_BYTES_25G : `ELD_WORD_BYTES_10G;
  endfunction

  // Beats that an allocation offers the buffer with nothing refused
  function automatic int beat_cost(int len, int rate, int kind);
    int bytes;
    bytes = len * word_bytes(rate);
    if (len == 0) return 0;
    if (kind == END_CLOSE_ALONE && bytes % BEAT_BYTES == 0) return bytes / BEAT_BYTES + 1;
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic logic [31:0] keep_of(int bytes);
    return (bytes >= 32) ? 32'hFFFF_FFFF : ((32'h1 << bytes) - 32'h1);
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      END_LAST: return "last word";
      END_CLOSE_WORD: return "closed on its last word";
      default: return "closed after its last word";
    endcase
  endfunction

  // ------------------------------------------------------------------
  // Reference, from the Upstream payload section
  // ------------------------------------------------------------------

  // Offer one beat to the buffer; while the stream is held off from empty
  // only the first FILL_BEATS are written
  function automatic void offer_beat(int port, beat_t beat);
    bit first;
    first = !pack_any_beat[port];
    pack_any_beat[port] = 1'b1;
    if (pack_discard[port]) return;
    beat.tid = tid_now[port];
    beat.packet = exp_packets[port].size() - 1;
    beat.index = exp_beats[port].size() - exp_packets[port][beat.packet].first_beat;
    if (fill_exact && pack_written[port] >= FILL_BEATS) begin
      event_t loss;
      loss.sev = `ELD_SEV_UE;
      loss.addr = 64'(tid_now[port]);
      pack_discard[port] = 1'b1;
      if (first) begin
        loss.ierr = `ELD_IERR_ALLOC_DROPPED;
        loss.covered = 1'b0;
        pack_outcome[port] = OUT_DROPPED;
      end else begin
        loss.ierr = `ELD_IERR_BUF_OVERFLOW;
        loss.covered = 1'b1;
        pack_outcome[port] = OUT_OVERFLOW;
        beat.data = '0;
        beat.keep = 32'h0000_000F;
        beat.user = 8'hFF;
        beat.last = 1'b1;
        exp_beats[port].push_back(beat);
        pack_written[port]++;
      end
      exp_loss[port].push_back(loss);
      return;
    end
    exp_beats[port].push_back(beat);
    pack_written[port]++;
  endfunction

  // Hand the collected bytes over as one beat
  function automatic void flush_beat(int port, bit last, bit close);
    beat_t beat;
    beat.data = '0;
    for (int b = 0; b < pack_count[port]; b++) beat.data[8*b+:8] = pack_bytes[port][b];
    beat.keep = keep_of(pack_count[port]);
    beat.user = close ? 8'hFF : pack_user[port];
    beat.last = last;
    offer_beat(port, beat);
    pack_count[port] = 0;
    pack_user[port]  = 8'h00;
  endfunction

  function automatic void open_packet(int port);
    packet_t packet;
    packet.tid          = tid_now[port];
    packet.rate         = cur[port].rate;
    packet.len          = cur[port].len;
    packet.kind         = cur[port].kind;
    packet.first_beat   = exp_beats[port].size();
    packet.beats        = 0;
    packet.outcome      = OUT_COMPLETE;
    exp_packets[port].push_back(packet);
    pack_open[port]     = 1'b1;
    pack_any_beat[port] = 1'b0;
    pack_discard[port]  = 1'b0;
    pack_poisoned[port] = 1'b0;
    pack_outcome[port]  = OUT_COMPLETE;
    pack_count[port]    = 0;
    pack_user[port]     = 8'h00;
  endfunction

  function automatic void close_packet(int port, int kind);
    int p;
    p = exp_packets[port].size() - 1;
    if (pack_outcome[port] == OUT_COMPLETE && kind != END_LAST) pack_outcome[port] = OUT_EARLY;
    exp_packets[port][p].outcome = pack_outcome[port];
    exp_packets[port][p].beats = exp_beats[port].size() - exp_packets[port][p].first_beat;
    if (pack_poisoned[port]) exp_poison[port].push_back(tid_now[port]);
    pack_open[port] = 1'b0;
  endfunction

  // One payload word, with the end that comes with it
  function automatic void model_word(int port, logic [WORD_W-1:0] word, int rate, bit poison,
                                     int kind, bit final_word);
    int bytes;
    if (!pack_open[port]) open_packet(port);
    if (poison) pack_poisoned[port] = 1'b1;
    bytes = word_bytes(rate);
    for (int b = 0; b < bytes; b++) begin
      pack_bytes[port][pack_count[port]] = word[8*b+:8];
      if (poison) pack_user[port][pack_count[port]/4] = 1'b1;
      pack_count[port]++;
      if (pack_count[port] == BEAT_BYTES) begin
        if (final_word && b == bytes - 1) flush_beat(port, 1'b1, kind == END_CLOSE_WORD);
        else flush_beat(port, 1'b0, 1'b0);
      end
    end
    if (final_word) begin
      if (pack_count[port] > 0) flush_beat(port, 1'b1, kind == END_CLOSE_WORD);
      close_packet(port, kind);
    end
  endfunction

  // An early end with no word
  function automatic void model_close(int port);
    if (!pack_open[port]) return;
    if (pack_count[port] == 0) begin
      // One zero word closes a packet whose bytes all left in full beats
      pack_bytes[port][0] = 8'h00;
      pack_bytes[port][1] = 8'h00;
      pack_bytes[port][2] = 8'h00;
      pack_bytes[port][3] = 8'h00;
      pack_count[port] = 4;
    end
    flush_beat(port, 1'b1, 1'b1);
    close_packet(port, END_CLOSE_ALONE);
  endfunction

  // ------------------------------------------------------------------
  // Stimulus: one word or close per line word on every port
  // ------------------------------------------------------------------
  always @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      bit slot;
      s_pay_valid[port]                <= 1'b0;
      s_pay_first[port]                <= 1'b0;
      s_pay_last[port]                 <= 1'b0;
      s_pay_close[port]                <= 1'b0;
      s_pay_poison[port]               <= 1'b0;
      s_pay_word[WORD_W*port+:WORD_W]  <= WORD_W'({$urandom(), $urandom(), $urandom()});
      s_pay_alloc[13*port+:13]         <= tid_now[port];
      s_pay_rate[port]                 <= rate_now[port];
      if (rst) continue;

      pace[port] += LINE_STEP;
      slot = (pace[port] >= CORE_STEP);
      if (!slot) continue;
      pace[port] -= CORE_STEP;

      case (state[port])
        ST_IDLE: begin
          if (plans[port].size() > 0) begin
            cur[port] = plans[port].pop_front();
            local_alloc[port] = (local_alloc[port] + 1) % 1024;
            tid_now[port] = 13'(port * 1024 + local_alloc[port]);
            rate_now[port] = 1'(cur[port].rate);
            left[port] = cur[port].gap;
            word_index[port] = 0;
            state[port] = ST_GAP;
          end
        end
        ST_GAP: begin
          if (left[port] > 0) begin
            left[port]--;
          end else if (cur[port].len == 0) begin
            // An allocation that ends before its first word sends nothing
            s_pay_close[port] <= 1'b1;
            model_close(port);
            state[port] = ST_IDLE;
          end else begin
            state[port] = ST_WORDS;
          end
        end
        ST_CLOSE: begin
          if (left[port] > 0) begin
            left[port]--;
          end else begin
            s_pay_close[port] <= 1'b1;
            model_close(port);
            state[port] = ST_IDLE;
          end
        end
        default: ;
      endcase

      if (state[port] == ST_WORDS) begin
        logic [WORD_W-1:0] word;
        bit poison;
        bit final_word;
        word = WORD_W'({$urandom(), $urandom(), $urandom()});
        poison = (word_index[port] == cur[port].poison_at) ||
                 ($urandom_range(99) < cur[port].poison_percent);
        final_word = (word_index[port] == cur[port].len - 1);
        s_pay_valid[port] <= 1'b1;
        s_pay_word[WORD_W*port+:WORD_W] <= word;
        s_pay_poison[port] <= poison;
        s_pay_first[port] <= (word_index[port] == 0);
        words_driven++;
        word_index[port]++;
        if (final_word && cur[port].kind == END_CLOSE_ALONE) begin
          model_word(port, word, cur[port].rate, poison, END_LAST, 1'b0);
          left[port]  = cur[port].close_delay;
          state[port] = ST_CLOSE;
        end else begin
          model_word(port, word, cur[port].rate, poison, cur[port].kind, final_word);
          if (final_word) begin
            s_pay_last[port]  <= (cur[port].kind == END_LAST);
            s_pay_close[port] <= (cur[port].kind == END_CLOSE_WORD);
            state[port] = ST_IDLE;
          end
        end
      end
    end
  end

  // Drive the stream's ready
  always @(posedge clk) begin
    m_axis_up_tready <= !hold_low && ($urandom_range(99) < ready_percent);
  end

  // Collect beats and events, and hold the stream to the AXI4-Stream rules
  beat_t held_beat;
  bit    held_valid;
  always @(posedge clk) begin
    if (rst) begin
      held_valid <= 1'b0;
    end else begin
      beat_t beat;
      beat.data = m_axis_up_tdata;
      beat.keep = m_axis_up_tkeep;
      beat.user = m_axis_up_tuser;
      beat.last = m_axis_up_tlast;
      beat.tid = m_axis_up_tid;
      if (held_valid) begin
        if (!m_axis_up_tvalid) fail("tvalid fell before tready");
        else if (beat.data !== held_beat.data || beat.keep !== held_beat.keep ||
                 beat.user !== held_beat.user || beat.last !== held_beat.last ||
                 beat.tid !== held_beat.tid)
          fail("beat changed while tvalid waited for tready");
      end
      held_valid <= m_axis_up_tvalid && !m_axis_up_tready;
      held_beat  <= beat;
      if (m_axis_up_tvalid && m_axis_up_tready) begin
        if (int'(m_axis_up_tdest) >= NUM_PORTS) begin
          fail($sformatf("beat with tdest %0d", m_axis_up_tdest));
        end else begin
          got_beats[int'(m_axis_up_tdest)].push_back(beat);
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ev_valid[port]) begin
          event_t ev;
          ev.sev     = ev_sev[2*port+:2];
          ev.ierr    = ev_ierr[8*port+:8];
          ev.addr    = ev_addr[64*port+:64];
          ev.covered = ev_covered[port];
          if (ev_record[4*port+:4] != 4'(port)) begin
            fail($sformatf("port %0d event for record %0d", port, ev_record[4*port+:4]));
          end
          got_events[port].push_back(ev);
        end
        if (int'(buffer_level[LEVEL_W*port+:LEVEL_W]) > DEPTH) begin
          fail($sformatf("port %0d buffer level %0d", port, buffer_level[LEVEL_W*port+:LEVEL_W]));
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Scoring
  // ------------------------------------------------------------------
  function automatic string describe(int port, beat_t beat);
    packet_t packet;
    packet = exp_packets[port][beat.packet];
    return $sformatf(
        "port %0d allocation %h (%s, %0d words, %s) beat %0d of %0d",
        port,
        packet.tid,
        packet.rate != 0 ? "25G" : "10G",
        packet.len,
        kind_name(packet.kind),
        beat.index,
        packet.beats
    );
  endfunction

  function automatic string beat_text(beat_t beat);
    logic [255:0] kept;
    for (int b = 0; b < 32; b++) kept[8*b+:8] = beat.keep[b] ? beat.data[8*b+:8] : 8'h00;
    return $sformatf("keep %h user %h last %0d tid %h data %h", beat.keep, beat.user, beat.last,
                     beat.tid, kept);
  endfunction

  function automatic bit beat_equal(beat_t got, beat_t exp);
    if (got.keep !== exp.keep || got.user !== exp.user || got.last !== exp.last ||
        got.tid !== exp.tid)
      return 1'b0;
    for (int b = 0; b < 32; b++) begin
      if (exp.keep[b] && got.data[8*b+:8] !== exp.data[8*b+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void compare_beat(int port, beat_t got, beat_t exp);
    beats_checked++;
    if (!beat_equal(got, exp)) begin
      fail($sformatf("%s: got %s, expected %s", describe(port, exp), beat_text(got),
                     beat_text(exp)));
    end
  endfunction

  function automatic bit is_closing(beat_t beat, logic [12:0] tid);
    return beat.keep == 32'h0000_000F && beat.user == 8'hFF && beat.last &&
           beat.data[31:0] == 32'h0 && beat.tid == tid;
  endfunction

  // Split a port's events by kind; anything else is an error
  function automatic void split_events(int port, ref logic [12:0] poison[$], ref event_t loss[$]);
    foreach (got_events[port][i]) begin
      event_t ev;
      ev = got_events[port][i];
      events_checked++;
      if (ev.sev == `ELD_SEV_DE && ev.ierr == `ELD_IERR_POISONED && !ev.covered) begin
        poison.push_back(ev.addr[12:0]);
        if (ev.addr[63:13] != 0) fail($sformatf("port %0d POISONED ADDR %h", port, ev.addr));
      end else if (ev.sev == `ELD_SEV_UE && ((ev.ierr == `ELD_IERR_BUF_OVERFLOW && ev.covered) ||
                                              (ev.ierr == `ELD_IERR_ALLOC_DROPPED && !ev.covered)))
          begin
        loss.push_back(ev);
      end else begin
        fail($sformatf("port %0d unexpected event severity %0d code %h covered %0d", port, ev.sev,
                       ev.ierr, ev.covered));
      end
    end
  endfunction

  // Every beat and event as the reference wrote them, in order
  function automatic void score_exact(int port);
    logic [12:0] poison[$];
    event_t loss[$];
    int n;
    n = (got_beats[port].size() < exp_beats[port].size()) ? got_beats[port].size() :
        exp_beats[port].size();
    for (int i = 0; i < n; i++) compare_beat(port, got_beats[port][i], exp_beats[port][i]);
    if (got_beats[port].size() > n) begin
      fail($sformatf("port %0d: %0d beats beyond the expected %0d, first %s", port,
                     got_beats[port].size() - n, n, beat_text(got_beats[port][n])));
    end else if (exp_beats[port].size() > n) begin
      fail($sformatf("port %0d: %0d expected beats missing, first %s: %s", port,
                     exp_beats[port].size() - n, describe(port, exp_beats[port][n]),
                     beat_text(exp_beats[port][n])));
    end
    split_events(port, poison, loss);
    if (poison.size() != exp_poison[port].size()) begin
      fail($sformatf("port %0d: %0d POISONED events, expected %0d", port, poison.size(),
                     exp_poison[port].size()));
    end else begin
      foreach (poison[i]) begin
        if (poison[i] !== exp_poison[port][i]) begin
          fail($sformatf("port %0d: POISONED %0d for %h, expected %h", port, i, poison[i],
                         exp_poison[port][i]));
        end
      end
    end
    if (loss.size() != exp_loss[port].size()) begin
      fail($sformatf("port %0d: %0d buffer loss events, expected %0d", port, loss.size(),
                     exp_loss[port].size()));
    end else begin
      foreach (loss[i]) begin
        if (loss[i].ierr !== exp_loss[port][i].ierr || loss[i].addr !== exp_loss[port][i].addr ||
            loss[i].covered !== exp_loss[port][i].covered) begin
          fail($sformatf("port %0d: loss event %0d code %h for %h, expected code %h for %h", port,
                         i, loss[i].ierr, loss[i].addr, exp_loss[port][i].ierr,
                         exp_loss[port][i].addr));
        end
      end
    end
    foreach (exp_packets[port][i]) begin
      packets_checked++;
      if (exp_packets[port][i].outcome == OUT_COMPLETE) total_sent[port]++;
      else total_closed[port]++;
      if (exp_packets[port][i].outcome == OUT_OVERFLOW) overflow_closes++;
      if (exp_packets[port][i].outcome == OUT_DROPPED) whole_drops++;
    end
  endfunction

  // Packets delivered complete, closed by the buffer or dropped whole, as the
  // loss events say, for backpressure whose refusals are not predicted
  function automatic void score_loose(int port, output int losses);
    logic [12:0] poison[$];
    event_t loss[$];
    int g;
    losses = 0;
    split_events(port, poison, loss);
    g = 0;
    foreach (exp_packets[port][p]) begin
      packet_t packet;
      bit lost;
      event_t ev;
      packet = exp_packets[port][p];
      packets_checked++;
      lost = (loss.size() > 0) && (loss[0].addr == 64'(packet.tid));
      if (lost) begin
        ev = loss.pop_front();
        losses++;
        total_closed[port]++;
      end else if (packet.outcome == OUT_COMPLETE) begin
        total_sent[port]++;
      end else begin
        total_closed[port]++;
      end
      if (lost && ev.ierr == `ELD_IERR_ALLOC_DROPPED) begin
        whole_drops++;
        if (g < got_beats[port].size() && got_beats[port][g].tid == packet.tid) begin
          fail($sformatf("port %0d: allocation %h dropped with a UE but forwarded", port,
                         packet.tid));
        end
      end else if (lost) begin
        int k;
        overflow_closes++;
        k = 0;
        while (g < got_beats[port].size() && !got_beats[port][g].last) begin
          if (k >= packet.beats - 1) begin
            fail($sformatf("port %0d: allocation %h longer than its beats before its close", port,
                           packet.tid));
          end else begin
            compare_beat(port, got_beats[port][g], exp_beats[port][packet.first_beat+k]);
          end
          g++;
          k++;
        end
        if (g >= got_beats[port].size() || !is_closing(got_beats[port][g], packet.tid)) begin
          fail($sformatf("port %0d: allocation %h has BUF_OVERFLOW but no closing beat after %0d",
                         port, packet.tid, k));
        end else begin
          beats_checked++;
          g++;
        end
      end else begin
        for (int b = 0; b < packet.beats; b++) begin
          if (g >= got_beats[port].size()) begin
            fail($sformatf("port %0d: allocation %h beat %0d missing", port, packet.tid, b));
            break;
          end
          compare_beat(port, got_beats[port][g], exp_beats[port][packet.first_beat+b]);
          g++;
        end
      end
    end
    if (g != got_beats[port].size()) begin
      fail($sformatf("port %0d: %0d beats beyond the packets", port, got_beats[port].size() - g));
    end
    if (loss.size() != 0) fail($sformatf("port %0d: %0d loss events unmatched", port, loss.size()));
    if (poison.size() != exp_poison[port].size()) begin
      fail($sformatf("port %0d: %0d POISONED events, expected %0d", port, poison.size(),
                     exp_poison[port].size()));
    end else begin
      foreach (poison[i]) begin
        if (poison[i] !== exp_poison[port][i]) begin
          fail($sformatf("port %0d: POISONED %0d for %h, expected %h", port, i, poison[i],
                         exp_poison[port][i]));
        end
      end
    end
  endfunction

  function automatic bit generators_idle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (plans[port].size() != 0 || state[port] != ST_IDLE) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run the planned allocations, wait for the stream to drain and score
  task automatic run_phase(string name, bit is_25g, bit exact, int hold_cycles);
    int quiet;
    int guard;
    int losses;
    int words_before;
    int beats_before;
    int closes_before;
    int drops_before;
    int packets;
    phase_name   = name;
    phase_errors = 0;
    phase_prints = 0;
    words_before = words_driven;
    beats_before = beats_checked;
    closes_before = overflow_closes;
    drops_before = whole_drops;
    packets      = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      packets += plans[port].size();
      pace[port] = $urandom_range(CORE_STEP - 1);
      pack_written[port] = 0;
    end
    $display("[%0d ports] phase %s (%s): %0d allocations, ready %0d%%%s", NUM_PORTS, name,
             is_25g ? "25G cases" : "10G cases", packets, ready_percent,
             hold_cycles != 0 ? ", stream held off" : "");

    // Hold the stream off from an empty path until the allocations are in
    if (hold_cycles != 0) begin
      hold_low = 1'b1;
      fill_exact = exact;
      repeat (3) @(posedge clk);
    end
    guard = 0;
    while (!generators_idle() || (hold_cycles > 0 && guard < hold_cycles)) begin
      @(posedge clk);
      guard++;
    end
    repeat (40) @(posedge clk);
    hold_low   = 1'b0;
    fill_exact = 1'b0;

    quiet = 0;
    guard = 0;
    while (quiet < 200 && guard < 200000) begin
      @(posedge clk);
      guard++;
      if (!m_axis_up_tvalid && ev_valid == '0 && buffer_level == '0) quiet++;
      else quiet = 0;
    end
    if (quiet < 200) fail("the stream did not drain");

    losses = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (exact) begin
        score_exact(port);
      end else begin
        int port_losses;
        score_loose(port, port_losses);
        losses += port_losses;
      end
      if (int'(packets_sent[32*port+:32]) != total_sent[port] ||
          int'(packets_closed[32*port+:32]) != total_closed[port]) begin
        fail($sformatf("port %0d PAYLOAD counters sent %0d closed %0d, expected %0d and %0d", port,
                       packets_sent[32*port+:32], packets_closed[32*port+:32], total_sent[port],
                       total_closed[port]));
      end
      exp_beats[port].delete();
      exp_packets[port].delete();
      exp_poison[port].delete();
      exp_loss[port].delete();
      got_beats[port].delete();
      got_events[port].delete();
    end
    if (!exact && losses == 0) fail("backpressure lost no allocation");

    if (is_25g) begin
      phases_25g++;
      errors_25g += phase_errors;
    end else begin
      phases_10g++;
      errors_10g += phase_errors;
    end
    $display("[%0d ports] phase %s: %0d words, %0d beats checked, %0d closed and %0d dropped by the buffer, %s",
             NUM_PORTS, name, words_driven - words_before, beats_checked - beats_before,
             overflow_closes - closes_before, whole_drops - drops_before,
             phase_errors == 0 ? "passed" : $sformatf("FAILED with %0d errors", phase_errors));
  endtask

  // ------------------------------------------------------------------
  // Plans
  // ------------------------------------------------------------------
  function automatic void plan(int port, int len, int rate, int kind, int poison_at = -1,
                               int poison_percent = 0, bit new_burst = 1'b0);
    plan_t p;
    p.len = len;
    p.rate = rate;
    p.kind = kind;
    p.gap = (rate != 0 ? `ELD_REPORT_WORDS_25G : `ELD_REPORT_WORDS) +
            (new_burst ? $urandom_range(40, 12) : 0);
    p.close_delay = $urandom_range(3);
    p.poison_at = poison_at;
    p.poison_percent = poison_percent;
    plans[port].push_back(p);
  endfunction

  // Rate of a burst in a phase: 25G phases mix in 10G bursts
  function automatic int pick_rate(bit is_25g);
    if (!is_25g) return 0;
    return ($urandom_range(3) == 0) ? 0 : 1;
  endfunction

  // Every length from 1 to 48 words, then long ones
  task automatic phase_lengths(bit is_25g);
    int rate;
    rate = is_25g ? 1 : 0;
    ready_percent = 100;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int n = 1; n <= 48; n++) plan(port, n, rate, END_LAST, -1, 0, n % 4 == 1);
      for (int i = 0; i < 6; i++) plan(port, $urandom_range(400, 49), rate, END_LAST, -1, 0, 1'b1);
    end
    run_phase("lengths", is_25g, 1'b1, 0);
  endtask

  // Early ends after every word count, with and without the last word
  task automatic phase_early_ends(bit is_25g);
    int rate;
    int most;
    rate = is_25g ? 1 : 0;
    most = is_25g ? 34 : 18;
    ready_percent = 100;
    for (int port = 0; port < NUM_PORTS; port++) begin
      plan(port, 0, rate, END_CLOSE_ALONE, -1, 0, 1'b1);
      for (int n = 1; n <= most; n++) begin
        plan(port, n, rate, END_CLOSE_WORD, -1, 0, 1'b1);
        plan(port, n, rate, END_CLOSE_ALONE);
        plan(port, n, rate, END_LAST);
      end
    end
    run_phase("early ends", is_25g, 1'b1, 0);
  endtask

  // One poisoned word at every position, alone and at an early end
  task automatic phase_poison(bit is_25g);
    int rate;
    int len;
    rate = is_25g ? 1 : 0;
    len = is_25g ? 17 : 9;
    ready_percent = 100;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int j = 0; j < len; j++) begin
        plan(port, len, rate, END_LAST, j, 0, j % 3 == 0);
        plan(port, j + 1, rate, END_CLOSE_WORD, j);
        plan(port, j + 1, rate, END_CLOSE_ALONE, j);
      end
    end
    run_phase("poison", is_25g, 1'b1, 0);
  endtask

  // Random lengths, ends and poison under random backpressure that loses nothing
  task automatic phase_random(bit is_25g, string name, int allocs, int ready);
    ready_percent = ready;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int rate;
      rate = pick_rate(is_25g);
      for (int a = 0; a < allocs; a++) begin
        int kind;
        int len;
        bit new_burst;
        new_burst = ($urandom_range(2) == 0);
        if (new_burst) rate = pick_rate(is_25g);
        kind = END_LAST;
        len = $urandom_range(300, 1);
        if ($urandom_range(99) < 15) begin
          kind = ($urandom_range(1) == 0) ? END_CLOSE_WORD : END_CLOSE_ALONE;
          len = $urandom_range(40, kind == END_CLOSE_ALONE ? 0 : 1);
        end
        plan(port, len, rate, kind, -1, 3, new_burst);
      end
    end
    run_phase(name, is_25g, 1'b1, 0);
  endtask

  // Fill a single port's buffer with the stream held off so that the beat
  // after the first FILL_BEATS is the given one of a key allocation
  task automatic phase_fill(bit is_25g, string name, int port, int ahead, int key_len,
                            int key_kind);
    int rate;
    int left_beats;
    rate = is_25g ? 1 : 0;
    ready_percent = 80;
    left_beats = ahead;
    while (left_beats > 0) begin
      int len;
      int kind;
      int cost;
      kind = ($urandom_range(4) == 0) ? END_CLOSE_ALONE : END_LAST;
      len  = $urandom_range(120, 1);
      cost = beat_cost(len, rate, kind);
      if (cost > left_beats - 1) begin
        // Finish with one-beat allocations
        len  = is_25g ? $urandom_range(3, 1) : $urandom_range(8, 1);
        kind = END_LAST;
        cost = 1;
      end
      plan(port, len, rate, kind, -1, 2, $urandom_range(3) == 0);
      left_beats -= cost;
    end
    plan(port, key_len, rate, key_kind, key_len / 2, 0, 1'b1);
    plan(port, $urandom_range(30, 1), rate, END_LAST, 0, 0, 1'b1);
    plan(port, $urandom_range(30, 1), rate, END_CLOSE_WORD);
    run_phase(name, is_25g, 1'b1, 400);
  endtask

  task automatic run_group(bit is_25g);
    int last_port;
    string tag;
    last_port = NUM_PORTS - 1;
    tag = is_25g ? "25G" : "10G";
    phase_lengths(is_25g);
    phase_early_ends(is_25g);
    phase_poison(is_25g);
    phase_random(is_25g, "random", 120, 80);

    // The beat after the first FILL_BEATS starts an allocation, sits in its
    // middle, is its last, is the zero word of a close after a full beat,
    // or at 25G is the second of the two beats that one word completes
    phase_fill(is_25g, "fill, first beat refused", last_port, FILL_BEATS, 20, END_LAST);
    if (is_25g) begin
      phase_fill(is_25g, "fill, middle beat refused", last_port, FILL_BEATS - 2, 16, END_LAST);
      phase_fill(is_25g, "fill, last beat refused", last_port, FILL_BEATS - 2, 8, END_LAST);
      phase_fill(is_25g, "fill, closing zero word refused", last_port, FILL_BEATS - 5, 16,
                 END_CLOSE_ALONE);
      phase_fill(is_25g, "fill, second beat of one word refused", last_port, FILL_BEATS - 1, 4,
                 END_LAST);
      phase_fill(is_25g, "fill, second beat of a closing word refused", last_port, FILL_BEATS - 2,
                 7, END_CLOSE_WORD);
    end else begin
      phase_fill(is_25g, "fill, middle beat refused", last_port, FILL_BEATS - 2, 40, END_LAST);
      phase_fill(is_25g, "fill, last beat refused", last_port, FILL_BEATS - 2, 20, END_LAST);
      phase_fill(is_25g, "fill, closing zero word refused", last_port, FILL_BEATS - 2, 16,
                 END_CLOSE_ALONE);
      phase_fill(is_25g, "fill, closing word refused", last_port, FILL_BEATS - 1, 12,
                 END_CLOSE_WORD);
    end

    // Random traffic into a stream that takes a beat in one cycle of 25, then recovery
    ready_percent = 4;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int rate;
      rate = pick_rate(is_25g);
      for (int a = 0; a < 50; a++) begin
        if ($urandom_range(2) == 0) rate = pick_rate(is_25g);
        plan(port, $urandom_range(200, 1), rate, ($urandom_range(9) == 0) ? END_CLOSE_WORD :
             END_LAST, -1, 3, $urandom_range(2) == 0);
      end
    end
    run_phase("random overflow", is_25g, 1'b0, 0);
    phase_random(is_25g, "recovery", 40, 80);
  endtask

  initial begin
    done = 1'b0;
    errors_10g = 0;
    errors_25g = 0;
    phases_10g = 0;
    phases_25g = 0;
    beats_checked = 0;
    events_checked = 0;
    packets_checked = 0;
    words_driven = 0;
    overflow_closes = 0;
    whole_drops = 0;
    phase_name = "reset";
    phase_errors = 0;
    phase_prints = 0;
    hold_low = 1'b0;
    fill_exact = 1'b0;
    ready_percent = 100;
    for (int port = 0; port < NUM_PORTS; port++) begin
      state[port] = ST_IDLE;
      pace[port] = 0;
      local_alloc[port] = 0;
      tid_now[port] = 13'(port * 1024);
      rate_now[port] = 1'b0;
      pack_open[port] = 1'b0;
      pack_count[port] = 0;
      pack_user[port] = 8'h00;
      total_sent[port] = 0;
      total_closed[port] = 0;
    end
    @(negedge rst);
    repeat (5) @(posedge clk);
    if (run_10g) run_group(1'b0);
    if (run_25g) run_group(1'b1);
    done = 1'b1;
  end

endmodule

module tb_up_pack;

  logic  clk;
  logic  rst;
  bit    run_10g;
  bit    run_25g;
  bit    done_one;
  bit    done_two;
  string rates;

  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  // Stream checker on both payload paths
  bind eld_up_payload eld_up_stream_checker #(
      .NUM_PORTS(NUM_PORTS)
  ) u_stream_checker (
      .clk             (clk),
      .rst             (rst),
      .m_axis_up_tvalid(m_axis_up_tvalid),
      .m_axis_up_tready(m_axis_up_tready),
      .m_axis_up_tdata (m_axis_up_tdata),
      .m_axis_up_tkeep (m_axis_up_tkeep),
      .m_axis_up_tlast (m_axis_up_tlast),
      .m_axis_up_tdest (m_axis_up_tdest),
      .m_axis_up_tid   (m_axis_up_tid),
      .m_axis_up_tuser (m_axis_up_tuser)
  );

  up_pack_bench #(
      .NUM_PORTS(1)
  ) u_one (
      .clk    (clk),
      .rst    (rst),
      .run_10g(run_10g),
      .run_25g(run_25g),
      .done   (done_one)
  );

  up_pack_bench #(
      .NUM_PORTS(2)
  ) u_two (
      .clk    (clk),
      .rst    (rst),
      .run_10g(run_10g),
      .run_25g(run_25g),
      .done   (done_two)
  );

  // Report one rate group of both benches
  function automatic int report(string tag, int phases, int errors);
    $display("%s cases: %0d phases, %s", tag, phases,
             errors == 0 ? "passed" : $sformatf("FAILED with %0d errors", errors));
    return errors;
  endfunction

  initial begin
    int errors;
    // Pick the rate groups with +rates=10G or +rates=25G; both run by default
    rates = "both";
    void'($value$plusargs("rates=%s", rates));
    run_10g = (rates != "25G");
    run_25g = (rates != "10G");
    if (rates != "10G" && rates != "25G" && rates != "both") $fatal(1, "unknown +rates=%s", rates);
    $display("rate groups: %s", rates);
    rst = 1'b1;

    // Hold the checkers off until the reset has reached every flop from the random start state
    $assertoff(0, u_one.u_dut, u_two.u_dut);
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton(0, u_one.u_dut, u_two.u_dut);
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    wait (done_one && done_two);

    $display("%0d words driven, %0d beats, %0d packets and %0d events checked",
             u_one.words_driven + u_two.words_driven, u_one.beats_checked + u_two.beats_checked,
             u_one.packets_checked + u_two.packets_checked,
             u_one.events_checked + u_two.events_checked);
    $display("%0d allocations closed and %0d dropped by a full buffer",
             u_one.overflow_closes + u_two.overflow_closes, u_one.whole_drops + u_two.whole_drops);
    errors = 0;
    if (run_10g) errors += report("10G", u_one.phases_10g + u_two.phases_10g,
                                  u_one.errors_10g + u_two.errors_10g);
    if (run_25g) errors += report("25G", u_one.phases_25g + u_two.phases_25g,
                                  u_one.errors_25g + u_two.errors_25g);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule
