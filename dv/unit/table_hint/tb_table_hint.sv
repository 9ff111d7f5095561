// Hint table testbench

`include "eld_defs.vh"

module tb_table_hint;

  localparam int NUM_PORTS = 2;
  localparam int ALLOCS = 64;
  localparam int ENTRIES = NUM_PORTS * ALLOCS;
  localparam int ADDR_W = $clog2(ENTRIES);
  localparam int CODE_W = 39;
  localparam logic [2:0] TABLE_HINT = 3'd5;
  localparam logic [2:0] TABLE_REPORT = 3'd2;
  localparam logic [3:0] RECORD = 4'd12;
  localparam int CLEAN = 0;
  localparam int SINGLE = 1;
  localparam int DOUBLE = 2;
  localparam string BENCH = "table_hint";

  // A slot must be emptied within this many cycles of its read's grant
  localparam int CLEAR_WINDOW = 64;

  // A host or scrubber access that waits this many cycles behind hint writes takes the next
  localparam int WRITE_YIELD = 8;

  typedef struct {
    logic [1:0]  sev;
    logic [7:0]  ierr;
    logic [63:0] addr;
    bit          covered;
  } event_t;

  typedef struct {
    int          due;
    logic [31:0] data;
    bit          ue;
    logic [1:0]  resp;
  } response_t;

  // A DBA read, from its grant until the table empties its slot
  typedef struct {
    int slot;
    int addr;
    int opened;
  } read_t;

  // A scrub read that found a single error, until its write-back
  typedef struct {
    bit valid;
    int addr;
    bit cancelled;
  } scrub_t;

  logic               clk;
  logic               rst;
  logic               init_done;
  logic               dba_rd_valid;
  logic               dba_rd_ready;
  logic [        2:0] dba_rd_port;
  logic [        9:0] dba_rd_index;
  logic               dba_rd_slot;
  logic               dba_rsp_valid;
  logic [       31:0] dba_rsp_data;
  logic               dba_rsp_ue;
  logic               hint_wr_valid;
  logic               hint_wr_ready;
  logic [        2:0] hint_wr_port;
  logic [        9:0] hint_wr_index;
  logic               hint_wr_slot;
  logic [       31:0] hint_wr_data;
  logic [        1:0] hint_clear_pending;
  logic               host_req_valid;
  logic               host_req_ready;
  logic               host_req_write;
  logic [        2:0] host_req_table;
  logic [        2:0] host_req_port;
  logic [        9:0] host_req_index;
  logic               host_req_word;
  logic [       63:0] host_req_wdata;
  logic [        7:0] host_req_wstrb;
  logic               host_rsp_valid;
  logic [       63:0] host_rsp_rdata;
  logic [        1:0] host_rsp_resp;
  logic               scrub_enable;
  logic [       15:0] scrub_interval;
  logic               inject_arm;
  logic               inject_double;
  logic               store_wait;
  logic               store_double;
  logic [       16:0] store_target;
  logic               store_taken;
  logic               ev_valid;
  logic               ev_ready;
  logic [        3:0] ev_record;
  logic [        1:0] ev_sev;
  logic [        7:0] ev_ierr;
  logic [       63:0] ev_addr;
  logic               ev_covered;
  logic [        1:0] ev_lost;

  eld_table_hint #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (32),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_hint (
      .clk               (clk),
      .rst               (rst),
      .init_done         (init_done),
      .dba_rd_valid      (dba_rd_valid),
      .dba_rd_ready      (dba_rd_ready),
      .dba_rd_port       (dba_rd_port),
      .dba_rd_index      (dba_rd_index),
      .dba_rd_slot       (dba_rd_slot),
      .dba_rsp_valid     (dba_rsp_valid),
      .dba_rsp_data      (dba_rsp_data),
      .dba_rsp_ue        (dba_rsp_ue),
      .hint_wr_valid     (hint_wr_valid),
      .hint_wr_ready     (hint_wr_ready),
      .hint_wr_port      (hint_wr_port),
      .hint_wr_index     (hint_wr_index),
      .hint_wr_slot      (hint_wr_slot),
      .hint_wr_data      (hint_wr_data),
      .hint_clear_pending(hint_clear_pending),
      .host_req_valid    (host_req_valid),
      .host_req_ready    (host_req_ready),
      .host_req_write    (host_req_write),
      .host_req_table    (host_req_table),
      .host_req_port     (host_req_port),
      .host_req_index    (host_req_index),
      .host_req_word     (host_req_word),
      .host_req_wdata    (host_req_wdata),
      .host_req_wstrb    (host_req_wstrb),
      .host_rsp_valid    (host_rsp_valid),
      .host_rsp_rdata    (host_rsp_rdata),
      .host_rsp_resp     (host_rsp_resp),
      .scrub_enable      (scrub_enable),
      .scrub_interval    (scrub_interval),
      .inject_arm        (inject_arm),
      .inject_double     (inject_double),
      .store_wait        (store_wait),
      .store_double      (store_double),
      .store_target      (store_target),
      .store_taken       (store_taken),
      .ev_valid          (ev_valid),
      .ev_ready          (ev_ready),
      .ev_record         (ev_record),
      .ev_sev            (ev_sev),
      .ev_ierr           (ev_ierr),
      .ev_addr           (ev_addr),
      .ev_covered        (ev_covered),
      .ev_lost           (ev_lost)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // RAM ports of the two slots, to tell the scrubber's accesses from the clients'
  logic [       1:0] ram_en;
  logic [       1:0] ram_we;
  logic [ADDR_W-1:0] ram_addr     [2];
  logic              clear_fire;
  logic              clear_slot;
  logic [       1:0] scrub_waiting;

  assign ram_en[0]   = u_hint.u_slots.g_slot[0].u_ctrl.u_ram.en;
  assign ram_we[0]   = u_hint.u_slots.g_slot[0].u_ctrl.u_ram.we;
  assign ram_addr[0] = u_hint.u_slots.g_slot[0].u_ctrl.u_ram.addr;
  assign ram_en[1]   = u_hint.u_slots.g_slot[1].u_ctrl.u_ram.en;
  assign ram_we[1]   = u_hint.u_slots.g_slot[1].u_ctrl.u_ram.we;
  assign ram_addr[1] = u_hint.u_slots.g_slot[1].u_ctrl.u_ram.addr;
  assign scrub_waiting[0] = u_hint.u_slots.g_slot[0].u_ctrl.req_scrub_rd ||
      u_hint.u_slots.g_slot[0].u_ctrl.req_scrub_wb;
  assign scrub_waiting[1] = u_hint.u_slots.g_slot[1].u_ctrl.req_scrub_rd ||
      u_hint.u_slots.g_slot[1].u_ctrl.req_scrub_wb;
  assign clear_fire  = u_hint.u_slots.clear_wb_fire;
  assign clear_slot  = u_hint.u_slots.head_slot;

  // Flip one bit of a slot entry's stored codeword
  task automatic raw_flip(int slot, int addr, int position);
    if (slot == 0) begin
      u_hint.u_slots.g_slot[0].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position] =
          !u_hint.u_slots.g_slot[0].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position];
    end else begin
      u_hint.u_slots.g_slot[1].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position] =
          !u_hint.u_slots.g_slot[1].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position];
    end
  endtask

  // Fill a slot entry's stored codeword with garbage, as memory holds before reset
  task automatic raw_garbage(int slot, int addr);
    if (slot == 0) begin
      u_hint.u_slots.g_slot[0].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr] =
          {$urandom(), $urandom()};
    end else begin
      u_hint.u_slots.g_slot[1].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr] =
          {$urandom(), $urandom()};
    end
  endtask

  // ------------------------------------------------------------------
  // Reference model of the slots, from the specification
  // ------------------------------------------------------------------
  logic      [31:0] model_data         [2] [ENTRIES];
  int               model_state        [2] [ENTRIES];
  event_t           events_expected    [$];
  event_t           events_seen        [$];
  response_t        dba_expected       [$];
  response_t        host_expected      [$];
  read_t            reads_open         [$];
  scrub_t           scrub_open         [2];

  // Stand-in for the error record's stored error, and its expected take
  bit               store_armed;
  int               store_slot;
  int               store_addr;
  bit               store_kind_double;
  int               take_due;

  // Scrub reads for the pacing check
  int               visit_cycle        [1] [$];
  int               visit_unit         [1] [$];
  bit               collect_visits;

  int               cycle;
  int               errors;
  int               injected;
  int               pass_slot;
  int               percent_wr;
  int               percent_rd;
  int               percent_host;
  bit               plant_errors;
  bit               host_waiting;
  bit               wr_fire;
  bit               rd_fire;
  bit               host_fire;

  // What the run went through
  int               writes_done;
  int               reads_done;
  int               clears_done;
  int               clears_of_hints;
  int               host_reads;
  int               host_slverr;
  int               scrub_reads;
  int               scrub_writebacks;
  int               takes_seen;
  int               takes_expected;
  int               events_matched;
  int               pending_cycles     [2];
  int               waited             [2];
  int               yields             [2];
  int               stream_host_reads  [2];
  bit               streaming;
  int               stream_writes;
  int               stream_first;
  int               stream_last;

  function automatic int entry(logic [2:0] port, logic [9:0] index);
    return int'(port) * ALLOCS + int'(index);
  endfunction

  function automatic logic [63:0] error_addr(int slot, int addr);
    return (64'(slot) << 16) | (64'(addr / ALLOCS) << 10) | 64'(addr % ALLOCS);
  endfunction

  function automatic logic [31:0] hint(bit valid, logic [7:0] stamp, logic [15:0] words);
    return {valid, 7'd0, stamp, words};
  endfunction

  function automatic bit slot_open(int slot);
    foreach (reads_open[i]) begin
      if (reads_open[i].slot == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit host_in_range();
    return int'(host_req_port) < NUM_PORTS && int'(host_req_index) < ALLOCS;
  endfunction

  function automatic void fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  // Expect the error that a read of an entry in the given state records
  function automatic void expect_event(int slot, int addr, int state, logic [7:0] ue_code,
                                       bit covered);
    event_t item;
    if (state == CLEAN) return;
    item.addr = error_addr(slot, addr);
    item.sev = (state == DOUBLE) ? `ELD_SEV_UE : `ELD_SEV_CE;
    item.ierr = (state == DOUBLE) ? ue_code : `ELD_IERR_SINGLE_BIT;
    item.covered = (state == DOUBLE) && covered;
    events_expected.push_back(item);
  endfunction

  // A write the table stores: the whole slot is replaced, a scrub write-back of
  // the entry is cancelled, and a waiting stored error is taken
  function automatic void stored_write(int slot, int addr, logic [31:0] data);
    model_data[slot][addr]  = data;
    model_state[slot][addr] = CLEAN;
    if (scrub_open[slot].valid && scrub_open[slot].addr == addr) begin
      scrub_open[slot].cancelled = 1'b1;
    end
    if (store_armed && store_slot == slot && store_addr == addr) begin
      model_state[slot][addr] = store_kind_double ? DOUBLE : SINGLE;
      store_armed = 1'b0;
      take_due = cycle + 1;
      takes_expected++;
    end
  endfunction

  // A RAM read that no client was given is a scrub read
  function automatic void scrub_read(int slot, int addr);
    int state;
    scrub_reads++;
    if (collect_visits) begin
      visit_cycle[0].push_back(cycle);
      visit_unit[0].push_back(slot * ENTRIES + addr);
    end
    if (scrub_open[slot].valid && !scrub_open[slot].cancelled) begin
      fail($sformatf("slot %0d scrubbed again before the write-back of entry %0d", slot,
                     scrub_open[slot].addr));
    end
    state = model_state[slot][addr];
    expect_event(slot, addr, state, `ELD_IERR_DOUBLE_BIT, 1'b0);
    scrub_open[slot].valid = (state == SINGLE);
    scrub_open[slot].addr = addr;
    scrub_open[slot].cancelled = 1'b0;
  endfunction

  // A RAM write that no client made is a scrub write-back, due only after a
  // corrected read with no other write to the entry since
  function automatic void scrub_writeback(int slot, int addr);
    if (!scrub_open[slot].valid || scrub_open[slot].cancelled || scrub_open[slot].addr != addr) begin
      fail($sformatf("scrub write-back of slot %0d entry %0d not due", slot, addr));
      return;
    end
    scrub_open[slot].valid = 1'b0;
    scrub_writebacks++;
    stored_write(slot, addr, model_data[slot][addr]);
  endfunction

  // Empty the slot of the oldest open read, whatever the read saw
  function automatic void settle_clear(int slot, int addr);
    read_t item;
    if (reads_open.size() == 0) begin
      fail($sformatf("clear of slot %0d entry %0d with no read open", slot, addr));
      return;
    end
    item = reads_open.pop_front();
    if (item.slot != slot || item.addr != addr) begin
      fail($sformatf("clear of slot %0d entry %0d, expected slot %0d entry %0d", slot, addr,
                     item.slot, item.addr));
    end
    clears_done++;
    if (model_data[item.slot][item.addr][`ELD_HSLOT_VALID]) clears_of_hints++;
    stored_write(item.slot, item.addr, '0);
  endfunction

  // Score every edge: responses first, then the RAM operations and the accepted requests
  always @(posedge clk) begin
    if (!rst) begin
      // DBA responses, exactly three cycles after the grant
      if (dba_rsp_valid) begin
        if (dba_expected.size() == 0 || dba_expected[0].due != cycle) begin
          fail("unexpected DBA response");
        end else begin
          if (dba_rsp_ue !== dba_expected[0].ue ||
              (!dba_expected[0].ue && dba_rsp_data !== dba_expected[0].data)) begin
            fail($sformatf("DBA response %h ue %b, expected %h ue %b", dba_rsp_data, dba_rsp_ue,
                           dba_expected[0].data, dba_expected[0].ue));
          end
          void'(dba_expected.pop_front());
        end
      end else if (dba_expected.size() != 0 && dba_expected[0].due == cycle) begin
        fail("DBA response missing");
        void'(dba_expected.pop_front());
      end

      // Host responses, one request at a time
      if (host_rsp_valid) begin
        if (host_expected.size() == 0 || host_expected[0].due != cycle) begin
          fail("unexpected host response");
        end else begin
          if (host_rsp_resp !== host_expected[0].resp ||
              host_rsp_rdata !== {32'h0, host_expected[0].data}) begin
            fail($sformatf("host response %h resp %0d, expected %h resp %0d", host_rsp_rdata,
                           host_rsp_resp, host_expected[0].data, host_expected[0].resp));
          end
          void'(host_expected.pop_front());
        end
        host_waiting = 1'b0;
      end else if (host_expected.size() != 0 && host_expected[0].due == cycle) begin
        fail("host response missing");
        void'(host_expected.pop_front());
        host_waiting = 1'b0;
      end

      // The take of a stored error is reported in the cycle after its write
      if (store_taken) begin
        takes_seen++;
        if (take_due != cycle) fail("stored error taken without its write");
        take_due = -1;
      end else if (take_due == cycle) begin
        fail("stored error not taken by its write");
        take_due = -1;
      end

      // Hints are refused only in the cycle after a host or scrubber access of
      // their slot has waited WRITE_YIELD cycles behind them
      if (hint_wr_ready !== (init_done && waited[hint_wr_slot] != WRITE_YIELD)) begin
        fail($sformatf("hint_wr_ready %b for slot %0d after %0d cycles of waiting", hint_wr_ready,
                       hint_wr_slot, waited[hint_wr_slot]));
      end
      if (hint_wr_valid && !hint_wr_ready && init_done) yields[hint_wr_slot]++;
      if (!init_done && (dba_rd_ready || host_req_ready)) fail("ready during initialization");
      if (host_req_valid && host_req_table != TABLE_HINT && host_req_ready) begin
        fail("request for another table taken");
      end

      // A slot parity shows its clears pending exactly while a read of it waits for one
      for (int slot = 0; slot < 2; slot++) begin
        if (hint_clear_pending[slot] !== slot_open(slot)) begin
          fail($sformatf("hint_clear_pending[%0d] %b, %0d reads open", slot,
                         hint_clear_pending[slot], reads_open.size()));
        end
        if (hint_clear_pending[slot]) pending_cycles[slot]++;
      end

      // RAM operations of each slot
      for (int slot = 0; slot < 2; slot++) begin
        bit dba_read;
        bit host_read;
        bit hint_write;
        bit clear_write;
        dba_read = dba_rd_valid && dba_rd_ready && dba_rd_slot == slot;
        host_read = host_req_valid && host_req_ready && host_req_table == TABLE_HINT &&
            host_in_range() && !host_req_write && host_req_word == slot;
        hint_write = hint_wr_valid && hint_wr_ready && hint_wr_slot == slot;
        clear_write = clear_fire && clear_slot == slot;
        if ((dba_read || host_read) && !(ram_en[slot] && !ram_we[slot])) begin
          fail($sformatf("slot %0d read granted without a RAM read", slot));
        end
        if ((hint_write || clear_write) && !(ram_en[slot] && ram_we[slot])) begin
          fail($sformatf("slot %0d write granted without a RAM write", slot));
        end
        if (init_done && ram_en[slot] && !ram_we[slot] && !dba_read && !host_read) begin
          scrub_read(slot, int'(ram_addr[slot]));
        end
        if (init_done && ram_en[slot] && ram_we[slot] && !hint_write && !clear_write) begin
          scrub_writeback(slot, int'(ram_addr[slot]));
        end
        if (clear_write) settle_clear(slot, int'(ram_addr[slot]));

        // Count the cycles that a host or scrubber access waits behind hint writes
        begin
          bit waiting;
          bit granted;
          waiting = scrub_waiting[slot] || (host_req_valid && host_req_table == TABLE_HINT &&
                                            host_in_range() && !host_req_write &&
                                            host_req_word == slot);
          granted = host_read || (init_done && ram_en[slot] && !dba_read && !hint_write &&
                                  !clear_write);
          if (host_read && streaming) stream_host_reads[slot]++;
          if (!waiting || granted) waited[slot] = 0;
          else if (hint_write) waited[slot]++;
          if (waited[slot] > WRITE_YIELD) fail($sformatf("slot %0d access waited %0d cycles", slot,
                                                         waited[slot]));
        end
      end
      if (reads_open.size() != 0 && cycle - reads_open[0].opened == CLEAR_WINDOW) begin
        fail($sformatf("slot %0d entry %0d not emptied %0d cycles after its read",
                       reads_open[0].slot, reads_open[0].addr, CLEAR_WINDOW));
      end

      // Admitted hints
      if (hint_wr_valid && hint_wr_ready) begin
        if (slot_open(int'(hint_wr_slot))) fail("hint written to a slot parity with clears open");
        writes_done++;
        if (streaming) begin
          if (stream_writes == 0) stream_first = cycle;
          stream_last = cycle;
          stream_writes++;
        end
        stored_write(int'(hint_wr_slot), entry(hint_wr_port, hint_wr_index), hint_wr_data);
      end

      // DBA reads; an armed injection acts on the next one, always of a clean entry
      if (dba_rd_valid && dba_rd_ready) begin
        response_t item;
        read_t open;
        int addr;
        int state;
        addr = entry(dba_rd_port, dba_rd_index);
        state = model_state[dba_rd_slot][addr];
        if (injected != CLEAN) begin
          if (state != CLEAN) fail("injection armed for a read of a bad entry");
          state = injected;
          injected = CLEAN;
        end
        reads_done++;
        item.due = cycle + `ELD_TABLE_RD_LATENCY;
        item.data = model_data[dba_rd_slot][addr];
        item.ue = (state == DOUBLE);
        item.resp = `ELD_RESP_OKAY;
        dba_expected.push_back(item);
        expect_event(int'(dba_rd_slot), addr, state, `ELD_IERR_DOUBLE_BIT, 1'b0);
        open.slot = int'(dba_rd_slot);
        open.addr = addr;
        open.opened = cycle;
        reads_open.push_back(open);
      end

      // Host requests: refused ones answered at once, reads from the slot of their word
      if (host_req_valid && host_req_ready) begin
        response_t item;
        item.data = '0;
        item.ue = 1'b0;
        if (!host_in_range()) begin
          item.due = cycle + 1;
          item.resp = `ELD_RESP_DECERR;
        end else if (host_req_write) begin
          item.due = cycle + 1;
          item.resp = `ELD_RESP_SLVERR;
        end else begin
          int addr;
          int state;
          addr = entry(host_req_port, host_req_index);
          state = model_state[host_req_word][addr];
          host_reads++;
          item.due = cycle + `ELD_TABLE_RD_LATENCY;
          item.ue = (state == DOUBLE);
          item.resp = item.ue ? `ELD_RESP_SLVERR : `ELD_RESP_OKAY;
          item.data = item.ue ? '0 : model_data[host_req_word][addr];
          if (item.ue) host_slverr++;
          expect_event(int'(host_req_word), addr, state, `ELD_IERR_HOST_READ, 1'b1);
        end
        host_expected.push_back(item);
        host_waiting = 1'b1;
      end

      // Events, all of them on the hint record
      if (ev_valid && ev_ready) begin
        event_t item;
        item.sev = ev_sev;
        item.ierr = ev_ierr;
        item.addr = ev_addr;
        item.covered = ev_covered;
        events_seen.push_back(item);
        if (ev_record !== RECORD) fail($sformatf("event on record %0d", ev_record));
      end
      if (ev_lost != 0) fail("event lost");
      cycle = cycle + 1;
    end
    wr_fire   <= hint_wr_valid && hint_wr_ready;
    rd_fire   <= dba_rd_valid && dba_rd_ready;
    host_fire <= host_req_valid && host_req_ready;
  end

  `include "eld_tb_scrub_visits.svh"

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  // A few hot entries, so that clients meet
  function automatic int pick_addr();
    return ($urandom_range(99) < 40) ? $urandom_range(3) : $urandom_range(ENTRIES - 1);
  endfunction

  function automatic logic [31:0] pick_hint();
    return hint(1'($urandom_range(7) != 0), 8'($urandom), 16'($urandom));
  endfunction

  task automatic set_load(int write_percent, int read_percent, int host_percent);
    percent_wr   = write_percent;
    percent_rd   = read_percent;
    percent_host = host_percent;
  endtask

  // Random traffic as in operation: the pass reads one slot parity, admitted
  // hints go to the other, the host reads either
  task automatic drive(int cycles);
    repeat (cycles) begin
      int addr;
      @(negedge clk);
      ev_ready = ($urandom_range(99) < 75);
      if (!hint_wr_valid || wr_fire) begin
        addr = pick_addr();
        hint_wr_valid = ($urandom_range(99) < percent_wr);
        hint_wr_slot = 1'(1 - pass_slot);
        hint_wr_port = 3'(addr / ALLOCS);
        hint_wr_index = 10'(addr % ALLOCS);
        hint_wr_data = pick_hint();
      end
      if (!dba_rd_valid || rd_fire) begin
        addr = pick_addr();
        dba_rd_valid = ($urandom_range(99) < percent_rd);
        dba_rd_slot = 1'(pass_slot);
        dba_rd_port = 3'(addr / ALLOCS);
        dba_rd_index = 10'(addr % ALLOCS);
      end
      if (!host_req_valid || host_fire) begin
        addr = pick_addr();
        host_req_valid = !host_waiting && !host_fire && ($urandom_range(99) < percent_host);
        host_req_table = TABLE_HINT;
        host_req_write = ($urandom_range(19) == 0);
        host_req_port = 3'(addr / ALLOCS);
        host_req_index = 10'(addr % ALLOCS);
        if ($urandom_range(19) == 0) host_req_port = 3'($urandom_range(7, NUM_PORTS));
        if ($urandom_range(19) == 0) host_req_index = 10'($urandom_range(1023, ALLOCS));
        host_req_word = 1'($urandom_range(1));
      end

      // Corrupt a clean entry now and then, one or two bits
      if (plant_errors && !store_armed && $urandom_range(24) == 0) begin
        int slot;
        int first;
        int second;
        slot = $urandom_range(1);
        addr = $urandom_range(ENTRIES - 1);
        if (model_state[slot][addr] == CLEAN) begin
          first = $urandom_range(CODE_W - 1);
          raw_flip(slot, addr, first);
          model_state[slot][addr] = SINGLE;
          if ($urandom_range(2) == 0) begin
            do second = $urandom_range(CODE_W - 1); while (second == first);
            raw_flip(slot, addr, second);
            model_state[slot][addr] = DOUBLE;
          end
        end
      end
    end
  endtask

  // Let every request finish, every clear and scrub write-back settle, and
  // every event come out
  task automatic quiesce();
    bit scrub_was;
    set_load(0, 0, 0);
    drive(1);
    while (hint_wr_valid || dba_rd_valid || host_req_valid || host_waiting ||
           reads_open.size() != 0) begin
      drive(1);
    end
    scrub_was = scrub_enable;
    scrub_enable = 1'b0;
    ev_ready = 1'b1;
    repeat (40) @(negedge clk);
    for (int slot = 0; slot < 2; slot++) begin
      if (scrub_open[slot].valid && !scrub_open[slot].cancelled) begin
        fail($sformatf("scrub write-back of slot %0d entry %0d missing", slot,
                       scrub_open[slot].addr));
      end
      scrub_open[slot].valid = 1'b0;
    end
    if (dba_expected.size() != 0 || host_expected.size() != 0) fail("responses missing");
    scrub_enable = scrub_was;
  endtask

  // Hand the pass over to the other slot parity once every clear is done
  task automatic swap_parity();
    int write_percent;
    int read_percent;
    write_percent = percent_wr;
    read_percent = percent_rd;
    percent_wr = 0;
    percent_rd = 0;
    drive(1);
    while (hint_wr_valid || dba_rd_valid || reads_open.size() != 0) drive(1);
    pass_slot = 1 - pass_slot;
    percent_wr = write_percent;
    percent_rd = read_percent;
  endtask

  // Match the events seen against the expected ones, in any order
  task automatic check_events(string step);
    foreach (events_expected[i]) begin
      int found;
      found = -1;
      foreach (events_seen[j]) begin
        if (found < 0 && events_seen[j] == events_expected[i]) found = j;
      end
      if (found < 0) begin
        fail($sformatf("%s: missing event sev %0d ierr %h addr %h", step, events_expected[i].sev,
                       events_expected[i].ierr, events_expected[i].addr));
      end else begin
        events_seen.delete(found);
        events_matched++;
      end
    end
    foreach (events_seen[j]) begin
      fail($sformatf("%s: unexpected event sev %0d ierr %h addr %h", step, events_seen[j].sev,
                     events_seen[j].ierr, events_seen[j].addr));
    end
    events_expected.delete();
    events_seen.delete();
  endtask

  // Directed requests
  task automatic write_hint(int slot, int addr, logic [31:0] data);
    hint_wr_valid = 1'b1;
    hint_wr_slot  = 1'(slot);
    hint_wr_port  = 3'(addr / ALLOCS);
    hint_wr_index = 10'(addr % ALLOCS);
    hint_wr_data  = data;
    do @(negedge clk); while (!wr_fire);
    hint_wr_valid = 1'b0;
  endtask

  task automatic dba_read(int slot, int addr);
    dba_rd_valid = 1'b1;
    dba_rd_slot  = 1'(slot);
    dba_rd_port  = 3'(addr / ALLOCS);
    dba_rd_index = 10'(addr % ALLOCS);
    do @(negedge clk); while (!rd_fire);
    dba_rd_valid = 1'b0;
  endtask

  task automatic host_access(int slot, int port, int index, bit write, logic [2:0] table_id);
    host_req_valid = 1'b1;
    host_req_table = table_id;
    host_req_write = write;
    host_req_port  = 3'(port);
    host_req_index = 10'(index);
    host_req_word  = 1'(slot);
    host_req_wdata = {$urandom(), $urandom()};
    host_req_wstrb = 8'hFF;
    do @(negedge clk); while (!host_fire);
    host_req_valid = 1'b0;
    host_req_table = TABLE_HINT;
    while (host_waiting) @(negedge clk);
  endtask

  task automatic host_read(int slot, int addr);
    host_access(slot, addr / ALLOCS, addr % ALLOCS, 1'b0, TABLE_HINT);
  endtask

  task automatic wait_clears();
    while (reads_open.size() != 0) @(negedge clk);
  endtask

  // Arm fault injection for the next DBA read
  task automatic arm_injection(bit double);
    inject_arm = 1'b1;
    inject_double = double;
    @(negedge clk);
    inject_arm = 1'b0;
    injected   = double ? DOUBLE : SINGLE;
  endtask

  // Raise the stored error's wait for an entry, as the record does at its
  // countdown's zero, and keep every write off the entry for the free cycles
  task automatic arm_store(int slot, int addr, bit double);
    store_target = {1'(slot), 16'(((addr / ALLOCS) << 10) | (addr % ALLOCS))};
    store_double = double;
    store_wait = 1'b1;
    store_armed = 1'b1;
    store_slot = slot;
    store_addr = addr;
    store_kind_double = double;
    repeat (5) @(negedge clk);
  endtask

  // The record drops its wait in the cycle after the take
  always @(posedge clk) begin
    if (!rst && store_taken) begin
      if (!store_wait) fail("stored error taken with no wait");
      store_wait <= 1'b0;
    end
  end

  task automatic expect_entry(string name, int slot, int addr, logic [31:0] expected,
                              int state = CLEAN);
    if (model_data[slot][addr] !== expected || model_state[slot][addr] != state) begin
      fail($sformatf("%s: model holds %h state %0d, the rule gives %h state %0d", name,
                     model_data[slot][addr], model_state[slot][addr], expected, state));
    end
    host_read(slot, addr);
    $display("%s: %s: slot %0d entry %0d holds %h", BENCH, name, slot, addr, expected);
  endtask

  // ------------------------------------------------------------------
  // Directed cases
  // ------------------------------------------------------------------

  // Hints of both parities, read by the host and by the DBA, each read emptying its slot
  task automatic both_parities();
    logic [31:0] even_hint;
    logic [31:0] odd_hint;
    even_hint = hint(1'b1, 8'd232, 16'd4000);
    odd_hint  = hint(1'b1, 8'd233, 16'd17);
    $display("%s: hints of both parities", BENCH);
    write_hint(0, 70, even_hint);
    write_hint(1, 70, odd_hint);
    write_hint(1, 71, hint(1'b0, 8'd9, 16'd1));
    write_hint(0, ENTRIES - 1, hint(1'b1, 8'hFF, 16'hFFFF));
    @(negedge clk);
    expect_entry("even hint", 0, 70, even_hint);
    expect_entry("odd hint", 1, 70, odd_hint);
    expect_entry("hint without valid", 1, 71, hint(1'b0, 8'd9, 16'd1));
    expect_entry("last entry", 0, ENTRIES - 1, hint(1'b1, 8'hFF, 16'hFFFF));

    // A read of parity 0 empties that slot only, and shows its clear pending meanwhile
    dba_read(0, 70);
    if (hint_clear_pending !== 2'b01) fail($sformatf("pending %b after a read of slot 0",
                                                     hint_clear_pending));
    wait_clears();
    expect_entry("even hint after its read", 0, 70, '0);
    expect_entry("odd hint beside it", 1, 70, odd_hint);
    dba_read(1, 70);
    if (hint_clear_pending !== 2'b10) fail($sformatf("pending %b after a read of slot 1",
                                                     hint_clear_pending));
    dba_read(1, 71);
    dba_read(1, 72);
    dba_read(0, ENTRIES - 1);
    wait_clears();
    expect_entry("odd hint after its read", 1, 70, '0);
    expect_entry("hint without valid after its read", 1, 71, '0);
    expect_entry("empty slot after its read", 1, 72, '0);
    expect_entry("last entry after its read", 0, ENTRIES - 1, '0);

    // A hint written once the clear is done stays
    write_hint(1, 70, odd_hint);
    expect_entry("hint after the clear", 1, 70, odd_hint);
    quiesce();
    check_events("both parities");
  endtask

  // Single and double errors on DBA reads, injected and stored in the RAM
  task automatic read_errors();
    $display("%s: errors on DBA reads", BENCH);
    write_hint(1, 20, hint(1'b1, 8'd40, 16'd500));
    write_hint(1, 21, hint(1'b1, 8'd40, 16'd600));
    write_hint(0, 22, hint(1'b1, 8'd41, 16'd700));
    write_hint(0, 23, hint(1'b1, 8'd41, 16'd800));
    @(negedge clk);

    // Kind 1 corrects in flight, kind 2 makes the read uncorrectable
    arm_injection(1'b0);
    dba_read(1, 20);
    arm_injection(1'b1);
    dba_read(1, 21);
    wait_clears();
    expect_entry("read with one injected error, emptied", 1, 20, '0);
    expect_entry("read with two injected errors, emptied", 1, 21, '0);

    // Errors held in the RAM are found by the read and emptied by the clear
    raw_flip(0, 22, 7);
    model_state[0][22] = SINGLE;
    raw_flip(0, 23, 3);
    raw_flip(0, 23, 30);
    model_state[0][23] = DOUBLE;
    dba_read(0, 22);
    dba_read(0, 23);
    wait_clears();
    expect_entry("corrected slot, emptied", 0, 22, '0);
    expect_entry("uncorrectable slot, emptied good", 0, 23, '0);
    quiesce();
    check_events("DBA read errors");
  endtask

  // Host reads answer SLVERR on a double error, refused requests answer at once
  task automatic host_cases();
    logic [31:0] data;
    $display("%s: host reads", BENCH);
    data = hint(1'b1, 8'd3, 16'd333);
    write_hint(0, 30, data);
    write_hint(1, 31, data);
    @(negedge clk);
    raw_flip(0, 30, 0);
    model_state[0][30] = SINGLE;
    raw_flip(1, 31, 12);
    raw_flip(1, 31, 38);
    model_state[1][31] = DOUBLE;
    expect_entry("corrected host read", 0, 30, data, SINGLE);
    host_read(1, 31);
    if (host_slverr == 0) fail("no SLVERR for a double error");
    host_access(0, 0, 30, 1'b1, TABLE_HINT);
    host_access(1, NUM_PORTS, 0, 1'b0, TABLE_HINT);
    host_access(0, 0, ALLOCS, 1'b0, TABLE_HINT);
    host_access(1, NUM_PORTS, 1, 1'b1, TABLE_HINT);

    // A request for another window is left to its own table
    host_req_valid = 1'b1;
    host_req_table = TABLE_REPORT;
    host_req_write = 1'b0;
    host_req_port  = 3'd0;
    host_req_index = 10'd30;
    repeat (8) @(negedge clk);
    host_req_valid = 1'b0;
    host_req_table = TABLE_HINT;
    quiesce();
    check_events("host reads");
  endtask

  // Stored errors taken by a hint write, a clear and a scrub write-back
  task automatic stored_errors();
    logic [31:0] data;
    int takes;
    $display("%s: stored errors", BENCH);
    takes = takes_seen;
    data = hint(1'b1, 8'd77, 16'd1234);

    // A hint of the other parity does not take it, one of the target's does
    arm_store(1, 40, 1'b0);
    write_hint(0, 40, data);
    write_hint(1, 41, data);
    repeat (4) @(negedge clk);
    if (!store_wait) fail("stored error taken by another entry");
    write_hint(1, 40, data);
    write_hint(1, 40, hint(1'b1, 8'd78, 16'd99));
    repeat (4) @(negedge clk);
    if (store_wait) fail("stored error not taken by the hint write");
    expect_entry("stored single overwritten by the next hint", 1, 40, hint(1'b1, 8'd78, 16'd99));
    arm_store(1, 42, 1'b1);
    write_hint(1, 42, data);
    repeat (2) @(negedge clk);
    expect_entry("stored double from a hint write", 1, 42, data, DOUBLE);
    dba_read(1, 42);
    wait_clears();
    expect_entry("stored double emptied good", 1, 42, '0);

    // The clear of a read slot takes it
    write_hint(0, 43, data);
    arm_store(0, 43, 1'b0);
    dba_read(0, 43);
    wait_clears();
    repeat (2) @(negedge clk);
    expect_entry("stored single from a clear", 0, 43, '0, SINGLE);
    dba_read(0, 43);
    arm_store(0, 44, 1'b1);
    dba_read(0, 44);
    wait_clears();
    repeat (2) @(negedge clk);
    expect_entry("stored double from a clear", 0, 44, '0, DOUBLE);
    dba_read(0, 44);
    wait_clears();
    expect_entry("stored double emptied by the next clear", 0, 44, '0);

    // The scrubber's write-back of a corrected entry takes it
    write_hint(1, 45, data);
    @(negedge clk);
    raw_flip(1, 45, 20);
    model_state[1][45] = SINGLE;
    arm_store(1, 45, 1'b1);
    scrub_interval = 16'd5;
    scrub_enable = 1'b1;
    while (store_wait) @(negedge clk);
    scrub_enable = 1'b0;
    repeat (40) @(negedge clk);
    expect_entry("stored double from a scrub write-back", 1, 45, data, DOUBLE);
    quiesce();
    check_events("stored errors");
    if (takes_seen - takes != 5) fail($sformatf("%0d stored errors taken, expected 5",
                                                takes_seen - takes));
  endtask

  // Hints back to back to one parity, while a pass reads and empties every
  // slot of the other. The first stream has the scrubber at its reset interval
  // and no host reads, the second the scrubber at its shortest and the host
  // reading the stream's parity all along, and each pass reads the stream before it.
  task automatic back_to_back();
    int read_start;
    int read_cycles;
    int target;
    int yields_before;
    int stream_cycles;
    bit done;
    $display("%s: hints back to back", BENCH);
    target = ENTRIES * 3 / 4;
    for (int turn = 0; turn < 3; turn++) begin
      int slot;
      slot = turn % 2;
      pass_slot = 1 - slot;
      scrub_interval = (turn == 0) ? 16'd256 : 16'd5;
      scrub_enable = 1'b1;
      if (turn < 2) arm_store(slot, target, 1'b0);
      stream_writes = 0;
      stream_host_reads = '{0, 0};
      yields_before = yields[slot];
      streaming = 1'b1;
      done = 1'b0;
      fork
        begin
          for (int addr = 0; addr < ENTRIES && turn < 2; addr++) begin
            hint_wr_valid = 1'b1;
            hint_wr_slot  = 1'(slot);
            hint_wr_port  = 3'(addr / ALLOCS);
            hint_wr_index = 10'(addr % ALLOCS);
            hint_wr_data  = hint(1'b1, 8'(slot + 2 * addr), 16'(addr * 97 + slot));
            do @(negedge clk); while (!wr_fire);
          end
          hint_wr_valid = 1'b0;
        end
        begin
          read_start = cycle;
          for (int addr = 0; addr < ENTRIES; addr++) dba_read(pass_slot, addr);
          read_cycles = cycle - read_start;
        end
        begin
          while (!done && turn == 1) begin
            int addr;
            addr = $urandom_range(ENTRIES - 1);
            host_req_valid = 1'b1;
            host_req_table = TABLE_HINT;
            host_req_write = 1'b0;
            host_req_word  = 1'(slot);
            host_req_port  = 3'(addr / ALLOCS);
            host_req_index = 10'(addr % ALLOCS);
            do @(negedge clk); while (!host_fire);
            host_req_valid = 1'b0;
            while (host_waiting) @(negedge clk);
          end
        end
        begin
          repeat (2 * ENTRIES + 16) @(negedge clk);
          done = 1'b1;
        end
      join
      streaming = 1'b0;
      if (turn < 2) begin
        stream_cycles = stream_last - stream_first + 1;
        if (stream_writes != ENTRIES || stream_cycles != ENTRIES + yields[slot] - yields_before) begin
          fail($sformatf("%0d hints took %0d cycles with %0d yields", stream_writes, stream_cycles,
                         yields[slot] - yields_before));
        end
        if (turn == 0 && stream_cycles > ENTRIES + 64) fail("hints beyond their budget");
        if (turn == 1 && stream_host_reads[slot] < ENTRIES / (4 * WRITE_YIELD)) begin
          fail($sformatf("%0d host reads of slot %0d beside the stream", stream_host_reads[slot],
                         slot));
        end
        if (store_wait) fail("stored error not taken by the stream");
        $display("%s: %0d hints to slot %0d in %0d cycles, %0d host reads of it beside them",
                 BENCH, stream_writes, slot, stream_cycles, stream_host_reads[slot]);
      end
      if (read_cycles > 2 * ENTRIES + 8) begin
        fail($sformatf("%0d reads with their clears took %0d cycles", ENTRIES, read_cycles));
      end
      $display("%s: %0d reads of slot %0d in %0d cycles", BENCH, ENTRIES, pass_slot, read_cycles);
      wait_clears();
    end
    scrub_enable = 1'b0;
    quiesce();
    check_events("back to back");
  endtask

  // An idle walk of the scrubber visits every codeword of both slots, one read an interval
  task automatic scrub_walk(int interval);
    int enable_cycle;
    int planted;
    $display("%s: scrubber walk at interval %0d", BENCH, interval);
    planted = 0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int addr = slot; addr < ENTRIES; addr += 9) begin
        if (model_state[slot][addr] == CLEAN) begin
          raw_flip(slot, addr, $urandom_range(CODE_W - 1));
          model_state[slot][addr] = SINGLE;
          planted++;
        end
      end
    end
    visit_cycle[0].delete();
    visit_unit[0].delete();
    @(negedge clk);
    scrub_interval = 16'(interval);
    scrub_enable = 1'b1;
    collect_visits = 1'b1;
    enable_cycle = cycle;
    repeat (2 * ENTRIES * interval + 4 * interval) @(negedge clk);
    collect_visits = 1'b0;
    scrub_enable = 1'b0;
    quiesce();
    check_visits(0, 2 * ENTRIES, interval, enable_cycle, "idle walk");
    for (int slot = 0; slot < 2; slot++) begin
      for (int addr = 0; addr < ENTRIES; addr++) begin
        if (model_state[slot][addr] == SINGLE) begin
          fail($sformatf("slot %0d entry %0d still holds a single error after a walk", slot,
                         addr));
        end
      end
    end
    check_events("scrubber walk");
  endtask

  // A reset with the RAMs full of garbage: initialization empties every slot,
  // takes no waiting stored error and holds every client off until it ends
  task automatic initialization(bit with_store);
    int start;
    if (with_store) $display("%s: initialization with a stored error waiting", BENCH);
    else $display("%s: initialization", BENCH);
    @(negedge clk);
    rst = 1'b1;
    for (int slot = 0; slot < 2; slot++) begin
      for (int addr = 0; addr < ENTRIES; addr++) begin
        raw_garbage(slot, addr);
        model_data[slot][addr]  = '0;
        model_state[slot][addr] = CLEAN;
      end
      scrub_open[slot].valid = 1'b0;
    end
    if (with_store) begin
      store_target = {1'b1, 16'd1029};
      store_double = 1'b1;
      store_wait = 1'b1;
    end
    repeat (3) @(negedge clk);
    rst = 1'b0;
    start = cycle;
    hint_wr_valid = 1'b1;
    hint_wr_slot = 1'b1;
    hint_wr_port = 3'd1;
    hint_wr_index = 10'd5;
    hint_wr_data = hint(1'b1, 8'd1, 16'd2);
    dba_rd_valid = 1'b1;
    dba_rd_slot = 1'b0;
    dba_rd_port = 3'd0;
    dba_rd_index = 10'd9;
    if (with_store) begin
      store_armed = 1'b1;
      store_slot = 1;
      store_addr = ALLOCS + 5;
      store_kind_double = 1'b1;
    end
    while (!init_done) @(negedge clk);
    if (cycle - start < ENTRIES || cycle - start > ENTRIES + 4) begin
      fail($sformatf("initialization took %0d cycles", cycle - start));
    end
    @(negedge clk);
    if (!wr_fire || !rd_fire) fail("requests held through initialization not taken at its end");
    {hint_wr_valid, dba_rd_valid} = '0;
    wait_clears();
    quiesce();
    if (with_store) begin
      if (store_wait) fail("stored error not taken by the first hint write after initialization");
      expect_entry("first hint after initialization, stored double", 1, ALLOCS + 5,
                   hint(1'b1, 8'd1, 16'd2), DOUBLE);
    end
    for (int slot = 0; slot < 2; slot++) begin
      for (int addr = 0; addr < ENTRIES; addr++) begin
        host_read(slot, addr);
      end
    end
    quiesce();
    check_events("initialization");
  endtask

  // Stop a run that hangs
  initial begin
    #400000;
    $fatal(1, "TEST FAILED: still running at cycle %0d", cycle);
  end

  initial begin
    errors = 0;
    cycle = 0;
    injected = CLEAN;
    pass_slot = 0;
    plant_errors = 1'b0;
    host_waiting = 1'b0;
    collect_visits = 1'b0;
    store_armed = 1'b0;
    take_due = -1;
    writes_done = 0;
    reads_done = 0;
    clears_done = 0;
    clears_of_hints = 0;
    host_reads = 0;
    host_slverr = 0;
    scrub_reads = 0;
    scrub_writebacks = 0;
    takes_seen = 0;
    takes_expected = 0;
    events_matched = 0;
    streaming = 1'b0;
    stream_writes = 0;
    pending_cycles = '{0, 0};
    waited = '{0, 0};
    yields = '{0, 0};
    stream_host_reads = '{0, 0};
    rst = 1'b1;
    {hint_wr_valid, dba_rd_valid, host_req_valid} = '0;
    hint_wr_slot = 1'b0;
    hint_wr_port = '0;
    hint_wr_index = '0;
    hint_wr_data = '0;
    dba_rd_slot = 1'b0;
    dba_rd_port = '0;
    dba_rd_index = '0;
    host_req_write = 1'b0;
    host_req_table = TABLE_HINT;
    host_req_port = '0;
    host_req_index = '0;
    host_req_word = 1'b0;
    host_req_wdata = '0;
    host_req_wstrb = 8'hFF;
    scrub_enable = 1'b0;
    scrub_interval = 16'd256;
    inject_arm = 1'b0;
    inject_double = 1'b0;
    store_wait = 1'b0;
    store_double = 1'b0;
    store_target = '0;
    ev_ready = 1'b1;
    set_load(0, 0, 0);
    for (int slot = 0; slot < 2; slot++) begin
      scrub_open[slot].valid = 1'b0;
      for (int addr = 0; addr < ENTRIES; addr++) begin
        model_data[slot][addr]  = '0;
        model_state[slot][addr] = CLEAN;
      end
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;
    while (!init_done) @(negedge clk);

    initialization(1'b0);
    both_parities();
    read_errors();
    host_cases();
    stored_errors();
    back_to_back();
    scrub_walk(7);

    // Random traffic with planted errors and the scrubber, handing the pass
    // between the parities
    plant_errors = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: set_load(30, 50, 20);
        1: set_load(90, 90, 30);
        2: set_load(10, 90, 60);
        default: set_load(60, 40, 60);
      endcase
      scrub_interval = 16'(5 + 10 * phase);
      scrub_enable = (phase != 2);
      $display("%s: random phase %0d", BENCH, phase);
      for (int turn = 0; turn < 8; turn++) begin
        drive(400);
        swap_parity();
      end
    end
    plant_errors = 1'b0;
    scrub_enable = 1'b0;
    quiesce();
    check_events("random");

    // Read back every entry, by the host and then by a pass of each parity
    $display("%s: read back every entry", BENCH);
    for (int slot = 0; slot < 2; slot++) begin
      for (int addr = 0; addr < ENTRIES; addr++) host_read(slot, addr);
      for (int addr = 0; addr < ENTRIES; addr++) dba_read(slot, addr);
    end
    quiesce();
    check_events("read back");
    initialization(1'b1);

    $display("%s: %0d hints, %0d DBA reads, %0d clears (%0d of valid hints), %0d host reads",
             BENCH, writes_done, reads_done, clears_done, clears_of_hints, host_reads);
    $display("%s: %0d scrub reads, %0d write-backs, %0d stored errors taken, %0d events matched",
             BENCH, scrub_reads, scrub_writebacks, takes_seen, events_matched);
    $display("%s: clears pending for %0d and %0d cycles, hints yielded %0d and %0d cycles", BENCH,
             pending_cycles[0], pending_cycles[1], yields[0], yields[1]);
    if (takes_seen != takes_expected) fail("stored error takes differ from the model's");
    if (clears_of_hints < 100 || scrub_writebacks < 20 || events_matched < 100 ||
        host_slverr < 5 || pending_cycles[0] == 0 || pending_cycles[1] == 0 || yields[0] == 0 ||
        yields[1] == 0) begin
      fail("too little of the table exercised");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
