// Upstream payload path testbench

`include "eld_defs.vh"

module tb_up_payload;

  localparam int NUM_PORTS = 8;
  localparam int DEPTH = 128;
  localparam int LEVEL_W = 8;

  // Line words per core cycle, as 311.04 / 480
  localparam int LINE_STEP = 31104;
  localparam int CORE_STEP = 48000;

  typedef enum int {
    END_LAST,
    END_CLOSE_WORD,
    END_CLOSE_ALONE
  } end_kind_t;

  // Directed allocation sequences
  typedef enum int {
    DIRECTED_NONE,
    DIRECTED_10G,
    DIRECTED_25G
  } directed_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  keep;
    logic [7:0]   user;
    logic         last;
    logic [12:0]  tid;
  } beat_t;

  typedef struct {
    logic [12:0] tid;
    int          first_beat;
    int          beats;
    bit          closed;
    bit          poisoned;
  } packet_t;

  typedef struct {
    logic [1:0]  sev;
    logic [7:0]  ierr;
    logic [63:0] addr;
    logic        covered;
  } event_t;

  logic                         clk;
  logic                         rst;
  logic [        NUM_PORTS-1:0] s_pay_valid;
  logic [     80*NUM_PORTS-1:0] s_pay_word;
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

  // Checkers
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

  bind eld_up_pack eld_up_pack_checker u_pack_checker (
      .clk          (clk),
      .rst          (rst),
      .s_pay_valid  (s_pay_valid),
      .s_pay_rate   (s_pay_rate),
      .s_pay_first  (s_pay_first),
      .s_pay_last   (s_pay_last),
      .s_pay_close  (s_pay_close),
      .open_reg     (open_reg),
      .spill_reg    (spill_reg),
      .fill_reg     (fill_reg),
      .m_beat_valid (m_beat_valid),
      .m_beat_halves(m_beat_halves),
      .m_beat_user  (m_beat_user),
      .m_beat_last  (m_beat_last),
      .m_beat_close (m_beat_close)
  );

  bind eld_up_buffer eld_up_buffer_checker #(
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_buffer_checker (
      .clk         (clk),
      .rst         (rst),
      .s_beat_valid(s_beat_valid),
      .s_beat_first(s_beat_first),
      .s_beat_last (s_beat_last),
      .write_beat  (write_beat),
      .write_close (write_close),
      .drop_whole  (drop_whole),
      .dropping_reg(dropping_reg),
      .push        (push),
      .push_ready  (push_ready),
      .m_beat_valid(m_beat_valid),
      .m_beat_ready(m_beat_ready),
      .count       (count),
      .data_room   (data_room)
  );

  bind eld_up_event eld_up_event_checker u_event_checker (
      .clk       (clk),
      .rst       (rst),
      .ev_valid  (ev_valid),
      .ev_ready  (ev_ready),
      .ev_record (ev_record),
      .ev_sev    (ev_sev),
      .ev_ierr   (ev_ierr),
      .ev_addr   (ev_addr),
      .ev_covered(ev_covered)
  );

  bind eld_up_event eld_up_loss_checker u_loss_checker (
      .clk     (clk),
      .rst     (rst),
      .lost_now(lost_now)
  );

  bind eld_fifo_flops eld_fifo_flops_checker #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W),
      .ADDR_W (ADDR_W)
  ) u_fifo_checker (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (s_valid),
      .s_ready   (s_ready),
      .m_valid   (m_valid),
      .m_ready   (m_ready),
      .m_data    (m_data),
      .count     (count),
      .wr_ptr_reg(wr_ptr_reg),
      .rd_ptr_reg(rd_ptr_reg)
  );

  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  // Stimulus settings of the running phase
  string            phase_name;
  int               min_len;
  int               max_len;
  int               allocs_per_burst;
  int               overhead_min;
  int               overhead_max;
  int               trunc_percent;
  int               poison_percent;
  int               ready_percent;
  int               event_ready_percent;
  bit               ready_hold_low;
  int               allocs_wanted;
  bit               same_phase;
  directed_t        directed_kind;
  int               rate_percent        [NUM_PORTS];
  bit               port_active         [NUM_PORTS];

  // Per-port generator state
  int               phase_acc           [NUM_PORTS];
  int               allocs_left         [NUM_PORTS];
  int               gap_left            [NUM_PORTS];
  bit               in_alloc            [NUM_PORTS];
  int               word_index          [NUM_PORTS];
  int               alloc_len           [NUM_PORTS];
  end_kind_t        end_kind            [NUM_PORTS];
  bit               close_pending       [NUM_PORTS];
  int               burst_left          [NUM_PORTS];
  int               local_alloc         [NUM_PORTS];
  logic      [12:0] alloc_tid           [NUM_PORTS];
  bit               alloc_rate          [NUM_PORTS];
  int               directed_step       [NUM_PORTS];

  // Reference of the packet being sent on each port, byte by byte
  logic      [ 7:0] cur_bytes           [NUM_PORTS] [$];
  bit               cur_poison          [NUM_PORTS] [$];

  // Scoreboard
  beat_t            exp_beats           [NUM_PORTS] [$];
  packet_t          exp_packets         [NUM_PORTS] [$];
  beat_t            got_beats           [NUM_PORTS] [$];
  event_t           got_events          [NUM_PORTS] [$];

  int               errors;
  int               total_complete;
  int               total_closed;
  int               total_dropped;
  int               phase_closed;
  int               phase_dropped;
  int               exp_sent            [NUM_PORTS];
  int               exp_closed          [NUM_PORTS];
  int               max_level;
  int               phase_max_level;
  int               total_spills;
  int               phase_spills;

  function automatic logic [31:0] keep_of(input int bytes);
    return (bytes >= 32) ? 32'hFFFF_FFFF : ((32'h1 << bytes) - 32'h1);
  endfunction

  // Turn a finished packet into the beats the specification asks for
  function automatic void model_packet(input int port, input end_kind_t kind);
    int      n;
    int      chunks;
    packet_t packet;
    beat_t   beat;
    bit      any_poison;

    n = cur_bytes[port].size();
    if (n == 0) return;
    any_poison = 1'b0;
    for (int i = 0; i < cur_poison[port].size(); i++) any_poison |= cur_poison[port][i];

    packet.tid        = alloc_tid[port];
    packet.first_beat = exp_beats[port].size();
    packet.closed     = (kind != END_LAST);
    packet.poisoned   = any_poison;

    chunks            = (n + 31) / 32;
    for (int c = 0; c < chunks; c++) begin
      int count;
      count     = (n - 32 * c >= 32) ? 32 : n - 32 * c;
      beat.data = '0;
      beat.user = '0;
      for (int b = 0; b < count; b++) begin
        beat.data[8*b+:8] = cur_bytes[port][32*c+b];
        if (cur_poison[port][32*c+b]) beat.user[b/4] = 1'b1;
      end
      beat.keep = keep_of(count);
      beat.tid  = alloc_tid[port];
      beat.last = (c == chunks - 1);
      if (beat.last && kind == END_CLOSE_WORD) beat.user = 8'hFF;
      if (beat.last && kind == END_CLOSE_ALONE) begin
        if (count == 32) begin
          beat.last = 1'b0;
        end else begin
          beat.user = 8'hFF;
        end
      end
      exp_beats[port].push_back(beat);
    end

    // A close that finds no pending byte sends four zero bytes
    if (kind == END_CLOSE_ALONE && (n % 32) == 0) begin
      beat.data = '0;
      beat.keep = 32'h0000_000F;
      beat.user = 8'hFF;
      beat.last = 1'b1;
      beat.tid  = alloc_tid[port];
      exp_beats[port].push_back(beat);
    end

    packet.beats = exp_beats[port].size() - packet.first_beat;
    exp_packets[port].push_back(packet);
    cur_bytes[port].delete();
    cur_poison[port].delete();
  endfunction

  // Plan the next allocation of a port
  function automatic void plan_alloc(input int port);
    int roll;
    int beat_words;
    local_alloc[port] = (local_alloc[port] + 1) % 1024;
    alloc_tid[port]   = 13'(port * 1024 + local_alloc[port]);
    alloc_rate[port]  = ($urandom_range(99, 0) < rate_percent[port]);
    gap_left[port]    = alloc_rate[port] ? `ELD_REPORT_WORDS_25G : `ELD_REPORT_WORDS;
    if (burst_left[port] == 0) begin
      gap_left[port] += $urandom_range(overhead_max, overhead_min);
      burst_left[port] = allocs_per_burst;
    end
    burst_left[port]--;
    alloc_len[port] = $urandom_range(max_len, min_len);
    beat_words = alloc_rate[port] ? 16 : 8;
    end_kind[port] = END_LAST;
    roll = $urandom_range(99, 0);
    if (roll < trunc_percent) begin
      end_kind[port] = ($urandom_range(1, 0) == 0) ? END_CLOSE_WORD : END_CLOSE_ALONE;
      // Cut at a beat boundary now and then, and sometimes before any word
      case ($urandom_range(
          3, 0
      ))
        0: alloc_len[port] = beat_words * $urandom_range(alloc_len[port] / beat_words + 1, 1);
        1: alloc_len[port] = $urandom_range(alloc_len[port], 1);
        2: alloc_len[port] = $urandom_range(beat_words, 1);
        default: alloc_len[port] = (end_kind[port] == END_CLOSE_ALONE) ? $urandom_range(1, 0) : 1;
      endcase
    end
    if (directed_kind == DIRECTED_10G) begin
      alloc_rate[port] = 1'b0;
      // Directed truncations: close with a word at lanes 0, 3 and 7, close
      // alone with 3, 0 and 8 pending, a single word closed, a close with no
      // packet open, and a normal packet after each
      case (directed_step[port] % 9)
        0: begin
          alloc_len[port] = 9;
          end_kind[port]  = END_CLOSE_WORD;
        end
        1: begin
          alloc_len[port] = 12;
          end_kind[port]  = END_CLOSE_WORD;
        end
        2: begin
          alloc_len[port] = 16;
          end_kind[port]  = END_CLOSE_WORD;
        end
        3: begin
          alloc_len[port] = 11;
          end_kind[port]  = END_CLOSE_ALONE;
        end
        4: begin
          alloc_len[port] = 16;
          end_kind[port]  = END_CLOSE_ALONE;
        end
        5: begin
          alloc_len[port] = 8;
          end_kind[port]  = END_CLOSE_ALONE;
        end
        6: begin
          alloc_len[port] = 1;
          end_kind[port]  = END_CLOSE_WORD;
        end
        7: begin
          alloc_len[port] = 0;
          end_kind[port]  = END_CLOSE_ALONE;
        end
        default: begin
          alloc_len[port] = 17;
          end_kind[port]  = END_LAST;
        end
      endcase
      directed_step[port]++;
    end
    if (directed_kind == DIRECTED_25G) begin
      // Every 25G length from 1 to 17 words with each end, so that the last
      // word lands at every even offset, fills a beat exactly or spills over
      alloc_rate[port] = 1'b1;
      alloc_len[port]  = (directed_step[port] / 3) % 17 + 1;
      case (directed_step[port] % 3)
        0:       end_kind[port] = END_LAST;
        1:       end_kind[port] = END_CLOSE_WORD;
        default: end_kind[port] = END_CLOSE_ALONE;
      endcase
      directed_step[port]++;
    end
    in_alloc[port]   = 1'b1;
    word_index[port] = 0;
  endfunction

  // Drive every port at line rate, one payload word or close per line word
  always @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      bit slot;
      s_pay_valid[port]        <= 1'b0;
      s_pay_first[port]        <= 1'b0;
      s_pay_last[port]         <= 1'b0;
      s_pay_close[port]        <= 1'b0;
      s_pay_poison[port]       <= 1'b0;
      s_pay_rate[port]         <= 1'b0;
      s_pay_word[80*port+:80]  <= 80'h0;
      s_pay_alloc[13*port+:13] <= alloc_tid[port];
      if (rst) continue;

      phase_acc[port] += LINE_STEP;
      slot = (phase_acc[port] >= CORE_STEP);
      if (!slot) continue;
      phase_acc[port] -= CORE_STEP;

      if (close_pending[port]) begin
        s_pay_close[port] <= 1'b1;
        close_pending[port] = 1'b0;
        model_packet(port, END_CLOSE_ALONE);
      end else if (gap_left[port] > 0) begin
        gap_left[port]--;
      end else if (in_alloc[port]) begin
        if (alloc_len[port] == 0) begin
          // A close with no packet open changes nothing
          s_pay_close[port] <= 1'b1;
          in_alloc[port] = 1'b0;
        end else begin
          logic [79:0] word;
          bit poison;
          int bytes;
          // A 10G word carries random upper bits, which the packer must ignore
          word   = {$urandom(), $urandom(), $urandom()};
          poison = ($urandom_range(99, 0) < poison_percent);
          bytes  = alloc_rate[port] ? 10 : 4;
          s_pay_valid[port]       <= 1'b1;
          s_pay_word[80*port+:80] <= word;
          s_pay_rate[port]        <= alloc_rate[port];
          s_pay_poison[port]      <= poison;
          s_pay_first[port]       <= (word_index[port] == 0);
          for (int b = 0; b < bytes; b++) begin
            cur_bytes[port].push_back(word[8*b+:8]);
            cur_poison[port].push_back(poison);
          end
          word_index[port]++;
          if (word_index[port] == alloc_len[port]) begin
            in_alloc[port] = 1'b0;
            case (end_kind[port])
              END_LAST: begin
                s_pay_last[port] <= 1'b1;
                model_packet(port, END_LAST);
              end
              END_CLOSE_WORD: begin
                s_pay_close[port] <= 1'b1;
                model_packet(port, END_CLOSE_WORD);
              end
              default: close_pending[port] = 1'b1;
            endcase
          end
        end
      end else if (allocs_left[port] > 0) begin
        allocs_left[port]--;
        plan_alloc(port);
        if (gap_left[port] > 0) gap_left[port]--;
      end
    end
  end

  // Drive the output and event handshakes
  always @(posedge clk) begin
    m_axis_up_tready <= !ready_hold_low && ($urandom_range(99, 0) < ready_percent);
    for (int port = 0; port < NUM_PORTS; port++) begin
      ev_ready[port] <= ($urandom_range(99, 0) < event_ready_percent);
    end
  end

  // Collect beats and events
  always @(posedge clk) begin
    if (!rst) begin
      if (m_axis_up_tvalid && m_axis_up_tready) begin
        beat_t beat;
        beat.data = m_axis_up_tdata;
        beat.keep = m_axis_up_tkeep;
        beat.user = m_axis_up_tuser;
        beat.last = m_axis_up_tlast;
        beat.tid  = m_axis_up_tid;
        got_beats[m_axis_up_tdest].push_back(beat);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ev_valid[port] && ev_ready[port]) begin
          event_t ev;
          ev.sev     = ev_sev[2*port+:2];
          ev.ierr    = ev_ierr[8*port+:8];
          ev.addr    = ev_addr[64*port+:64];
          ev.covered = ev_covered[port];
          if (ev_record[4*port+:4] != 4'(port)) begin
            $error("port %0d: event for record %0d", port, ev_record[4*port+:4]);
            errors++;
          end
          got_events[port].push_back(ev);
        end
        if (int'(buffer_level[LEVEL_W*port+:LEVEL_W]) > phase_max_level) begin
          phase_max_level = int'(buffer_level[LEVEL_W*port+:LEVEL_W]);
        end
      end
    end
  end

  // Count the 25G ends that complete two beats, to show they were reached
  genvar spill_port;
  generate
    for (spill_port = 0; spill_port < NUM_PORTS; spill_port++) begin : g_spill_count
      always @(posedge clk) begin
        if (!rst && u_dut.g_port[spill_port].u_pack.spill_reg) phase_spills++;
      end
    end
  endgenerate

  function automatic bit beat_equal(input beat_t got, input beat_t exp);
    if (got.keep !== exp.keep || got.user !== exp.user || got.last !== exp.last || got.tid !== exp.tid)
      return 1'b0;
    for (int b = 0; b < 32; b++) begin
      if (exp.keep[b] && got.data[8*b+:8] !== exp.data[8*b+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit is_overflow_close(input beat_t beat, input logic [12:0] tid);
    return beat.keep == 32'h0000_000F && beat.user == 8'hFF && beat.last && beat.data[31:0] == 32'h0 && beat.tid == tid;
  endfunction

  // Match every planned packet against the stream and the loss events
  task automatic score_port(input int port, input bit loss_allowed);
    int got_index;
    int got_packet_start;
    logic [12:0] poison_tids[$];
    event_t loss_events[$];
    event_t poison_events[$];

    for (int i = 0; i < got_events[port].size(); i++) begin
      event_t ev;
      ev = got_events[port][i];
      if (ev.sev == `ELD_SEV_DE && ev.ierr == `ELD_IERR_POISONED && !ev.covered) begin
        poison_events.push_back(ev);
      end else if (ev.sev == `ELD_SEV_UE && ((ev.ierr == `ELD_IERR_BUF_OVERFLOW && ev.covered) || (ev.ierr == `ELD_IERR_ALLOC_DROPPED && !ev.covered))) begin
        loss_events.push_back(ev);
      end else begin
        $error("port %0d: unexpected event sev %0d code %h covered %0d", port, ev.sev, ev.ierr,
               ev.covered);
        errors++;
      end
    end

    got_index = 0;
    for (int i = 0; i < exp_packets[port].size(); i++) begin
      packet_t packet;
      bit      lost_here;
      event_t  loss;
      packet = exp_packets[port][i];
      if (packet.poisoned) poison_tids.push_back(packet.tid);

      lost_here = (loss_events.size() > 0) && (loss_events[0].addr == 64'(packet.tid));
      if (lost_here) loss = loss_events.pop_front();

      if (lost_here && loss.ierr == `ELD_IERR_ALLOC_DROPPED) begin
        // Dropped whole: none of its beats may appear
        if (got_index < got_beats[port].size() && got_beats[port][got_index].tid == packet.tid) begin
          $error("port %0d: allocation %h dropped with a UE but forwarded", port, packet.tid);
          errors++;
        end
        total_dropped++;
        phase_dropped++;
        exp_closed[port]++;
        continue;
      end

      got_packet_start = got_index;
      if (lost_here) begin
        // Closed by the buffer: a prefix of its beats, then a poisoned zero word
        int k;
        k = 0;
        while (got_index < got_beats[port].size() && !got_beats[port][got_index].last) begin
          if (k >= packet.beats - 1 || !beat_equal(
                  got_beats[port][got_index], exp_beats[port][packet.first_beat+k]
              )) begin
            $error("port %0d: allocation %h beat %0d differs before its overflow close", port,
                   packet.tid, k);
            errors++;
          end
          got_index++;
          k++;
        end
        if (got_index >= got_beats[port].size() || k == 0 || !is_overflow_close(
                got_beats[port][got_index], packet.tid
            )) begin
          $error(
              "port %0d: allocation %h has a BUF_OVERFLOW UE but no closing beat after %0d beats",
              port, packet.tid, k);
          errors++;
        end else begin
          got_index++;
        end
        total_closed++;
        phase_closed++;
        exp_closed[port]++;
      end else begin
        // Delivered complete, as the model built it
        for (int b = 0; b < packet.beats; b++) begin
          if (got_index >= got_beats[port].size()) begin
            $error("port %0d: allocation %h missing beat %0d of %0d", port, packet.tid, b,
                   packet.beats);
            errors++;
            break;
          end
          if (!beat_equal(got_beats[port][got_index], exp_beats[port][packet.first_beat+b])) begin
            $error(
                "port %0d: allocation %h beat %0d: got keep %h user %h last %0d tid %h data %h, expected keep %h user %h last %0d tid %h data %h",
                port, packet.tid, b, got_beats[port][got_index].keep,
                got_beats[port][got_index].user, got_beats[port][got_index].last,
                got_beats[port][got_index].tid, got_beats[port][got_index].data,
                exp_beats[port][packet.first_beat+b].keep,
                exp_beats[port][packet.first_beat+b].user,
                exp_beats[port][packet.first_beat+b].last, exp_beats[port][packet.first_beat+b].tid,
                exp_beats[port][packet.first_beat+b].data);
            errors++;
          end
          got_index++;
        end
        total_complete++;
        if (packet.closed) exp_closed[port]++;
        else exp_sent[port]++;
      end
    end

    if (got_index != got_beats[port].size()) begin
      $error("port %0d: %0d beats beyond the planned packets", port,
             got_beats[port].size() - got_index);
      errors++;
    end
    if (loss_events.size() != 0) begin
      $error("port %0d: %0d loss events match no allocation", port, loss_events.size());
      errors++;
    end
    if (!loss_allowed && (phase_closed != 0 || phase_dropped != 0)) begin
      $error("port %0d: loss in a phase that must lose nothing", port);
      errors++;
    end

    // One DE for every poisoned packet, in order
    if (poison_events.size() != poison_tids.size()) begin
      $error("port %0d: %0d POISONED events for %0d poisoned packets", port, poison_events.size(),
             poison_tids.size());
      errors++;
    end else begin
      foreach (poison_tids[i]) begin
        if (poison_events[i].addr != 64'(poison_tids[i])) begin
          $error("port %0d: POISONED event %0d for %h, expected %h", port, i,
                 poison_events[i].addr, poison_tids[i]);
          errors++;
        end
      end
    end

    exp_beats[port].delete();
    exp_packets[port].delete();
    got_beats[port].delete();
    got_events[port].delete();
  endtask

  function automatic bit generators_idle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (allocs_left[port] != 0 || in_alloc[port] || close_pending[port] || gap_left[port] != 0)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run one phase to the end and score it
  task automatic run_phase(input bit loss_allowed, input int hold_low_cycles);
    int quiet;
    int packets;
    if (directed_kind == DIRECTED_NONE) begin
      $display("phase %s: %0d allocations per port, lengths %0d to %0d, ready %0d%%", phase_name,
               allocs_wanted, min_len, max_len, ready_percent);
    end else begin
      $display("phase %s: %0d directed allocations per port, ready %0d%%", phase_name,
               allocs_wanted, ready_percent);
    end
    phase_max_level = 0;
    phase_closed    = 0;
    phase_dropped   = 0;
    phase_spills    = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      allocs_left[port]   = port_active[port] ? allocs_wanted : 0;
      burst_left[port]    = 0;
      directed_step[port] = 0;
      if (same_phase) phase_acc[port] = 0;
      else phase_acc[port] = $urandom_range(CORE_STEP - 1, 0);
    end
    if (hold_low_cycles > 0) begin
      ready_hold_low = 1'b1;
      repeat (hold_low_cycles) @(posedge clk);
      ready_hold_low = 1'b0;
      $display("phase %s: output released after %0d cycles, largest level %0d", phase_name,
               hold_low_cycles, phase_max_level);
    end

    // Wait for the generators, then for the stream and events to go quiet
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (generators_idle() && !m_axis_up_tvalid && ev_valid == '0 && buffer_level == '0) quiet++;
      else quiet = 0;
    end

    packets = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      packets += exp_packets[port].size();
      score_port(port, loss_allowed);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (int'(packets_sent[32*port+:32]) != exp_sent[port] || int'(packets_closed[32*port+:32]) != exp_closed[port]) begin
        $error("port %0d: counters sent %0d closed %0d, expected %0d and %0d", port,
               packets_sent[32*port+:32], packets_closed[32*port+:32], exp_sent[port],
               exp_closed[port]);
        errors++;
      end
    end
    if (phase_max_level > max_level) max_level = phase_max_level;
    total_spills += phase_spills;
    $display(
        "phase %s: %0d packets, %0d closed by overflow, %0d dropped whole, %0d two-beat ends, largest buffer level %0d, errors %0d",
        phase_name, packets, phase_closed, phase_dropped, phase_spills, phase_max_level, errors);
  endtask

  // Set every port's rate mix and activity for the next phase
  function automatic void set_ports(input int active_ports, input int percent_25g);
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_active[port]  = (port < active_ports);
      rate_percent[port] = percent_25g;
    end
  endfunction

  function automatic void check_overflow_seen();
    if (phase_closed == 0 || phase_dropped == 0) begin
      $error("%s phase closed %0d and dropped %0d allocations; both must happen", phase_name,
             phase_closed, phase_dropped);
      errors++;
    end
  endfunction

  initial begin
    errors              = 0;
    total_complete      = 0;
    total_closed        = 0;
    total_dropped       = 0;
    max_level           = 0;
    ready_hold_low      = 1'b0;
    ready_percent       = 80;
    event_ready_percent = 90;
    directed_kind       = DIRECTED_NONE;
    same_phase          = 1'b0;
    total_spills        = 0;
    set_ports(NUM_PORTS, 0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      allocs_left[port]   = 0;
      gap_left[port]      = 0;
      in_alloc[port]      = 1'b0;
      close_pending[port] = 1'b0;
      local_alloc[port]   = 0;
      alloc_tid[port]     = 13'(port * 1024);
      exp_sent[port]      = 0;
      exp_closed[port]    = 0;
      phase_acc[port]     = 0;
    end
    rst = 1'b1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    repeat (5) @(posedge clk);

    // Every port at line rate with random lengths, truncations and poison
    phase_name       = "line rate";
    min_len          = 16;
    max_len          = 400;
    allocs_per_burst = 3;
    overhead_min     = 20;
    overhead_max     = 60;
    trunc_percent    = 15;
    poison_percent   = 2;
    allocs_wanted    = 150;
    run_phase(1'b0, 0);

    // R7: 512 minimum grants clustered at the frame start on every port
    phase_name       = "R7 minimum grants";
    min_len          = 16;
    max_len          = 16;
    allocs_per_burst = 512;
    overhead_min     = 20;
    overhead_max     = 20;
    trunc_percent    = 0;
    poison_percent   = 1;
    allocs_wanted    = 512;
    same_phase       = 1'b1;
    run_phase(1'b0, 0);

    // The worst window: 17 words take three beats per allocation
    phase_name = "R7 worst window";
    min_len    = 17;
    max_len    = 17;
    run_phase(1'b0, 0);
    same_phase       = 1'b0;

    // Directed truncations with and without pending words
    phase_name       = "truncations";
    directed_kind    = DIRECTED_10G;
    allocs_per_burst = 2;
    overhead_min     = 10;
    overhead_max     = 30;
    poison_percent   = 20;
    allocs_wanted    = 36;
    ready_percent    = 100;
    run_phase(1'b0, 0);
    ready_percent = 70;
    run_phase(1'b0, 0);
    directed_kind    = DIRECTED_NONE;

    // R11: output held off across several allocations
    phase_name       = "overflow";
    min_len          = 16;
    max_len          = 200;
    allocs_per_burst = 4;
    overhead_min     = 10;
    overhead_max     = 40;
    trunc_percent    = 10;
    poison_percent   = 3;
    allocs_wanted    = 60;
    ready_percent    = 80;
    run_phase(1'b1, 3000);
    check_overflow_seen();

    // Line rate again after the overflow
    phase_name    = "recovery";
    min_len       = 16;
    max_len       = 300;
    allocs_wanted = 60;
    run_phase(1'b0, 0);

    // 25G lengths 1 to 17 with every end, at full drain on every port and at
    // 70% on half of them
    phase_name    = "25G offsets";
    directed_kind = DIRECTED_25G;
    set_ports(NUM_PORTS, 100);
    trunc_percent    = 0;
    allocs_per_burst = 2;
    overhead_min     = 10;
    overhead_max     = 30;
    poison_percent   = 20;
    allocs_wanted    = 102;
    ready_percent    = 100;
    run_phase(1'b0, 0);
    set_ports(NUM_PORTS / 2, 100);
    ready_percent = 70;
    run_phase(1'b0, 0);
    directed_kind = DIRECTED_NONE;

    // One 25G port beside seven 10G ports, within the stream budget
    phase_name    = "mixed rates";
    set_ports(NUM_PORTS, 0);
    rate_percent[0]  = 100;
    min_len          = 16;
    max_len          = 400;
    allocs_per_burst = 3;
    overhead_min     = 20;
    overhead_max     = 60;
    trunc_percent    = 15;
    poison_percent   = 2;
    allocs_wanted    = 150;
    ready_percent    = 80;
    run_phase(1'b0, 0);

    // Either rate on every allocation of six ports
    phase_name = "random rates";
    set_ports(6, 50);
    ready_percent = 100;
    allocs_wanted = 120;
    run_phase(1'b0, 0);

    // 25G minimum grants and the worst window, four ports from the frame start
    phase_name = "25G minimum grants";
    set_ports(4, 100);
    min_len          = 16;
    max_len          = 16;
    allocs_per_burst = 512;
    overhead_min     = 20;
    overhead_max     = 20;
    trunc_percent    = 0;
    poison_percent   = 1;
    allocs_wanted    = 256;
    same_phase       = 1'b1;
    run_phase(1'b0, 0);
    phase_name = "25G worst window";
    min_len    = 17;
    max_len    = 17;
    run_phase(1'b0, 0);
    same_phase = 1'b0;

    // Output held off with 25G packets on every port
    phase_name = "25G overflow";
    set_ports(NUM_PORTS, 100);
    min_len          = 1;
    max_len          = 120;
    allocs_per_burst = 4;
    overhead_min     = 10;
    overhead_max     = 40;
    trunc_percent    = 15;
    poison_percent   = 3;
    allocs_wanted    = 60;
    ready_percent    = 80;
    run_phase(1'b1, 2000);
    check_overflow_seen();

    // Both rates again after the overflow
    phase_name = "25G recovery";
    set_ports(6, 50);
    min_len       = 16;
    max_len       = 300;
    ready_percent = 100;
    run_phase(1'b0, 0);

    $display(
        "%0d packets complete, %0d closed by overflow, %0d dropped whole, %0d two-beat ends; largest buffer level %0d of %0d",
        total_complete, total_closed, total_dropped, total_spills, max_level, DEPTH);
    if (total_spills == 0) begin
      $error("no 25G end completed two beats");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule
