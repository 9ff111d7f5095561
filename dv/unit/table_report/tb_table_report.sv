// Report table testbench

`include "eld_defs.vh"

module tb_table_report;

  localparam int NUM_PORTS = 2;
  localparam int ALLOCS = 64;
  localparam int CODE_W = 39;
  localparam int ENTRIES = NUM_PORTS * ALLOCS;
  localparam logic [2:0] TABLE_REPORT = 3'd2;
  localparam int CLEAN = 0;
  localparam int SINGLE = 1;
  localparam int DOUBLE = 2;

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
  } response_t;

  // A DBA read, from its grant until the table empties its slot
  typedef struct {
    int          slot;
    int          addr;
    int          opened;
    logic [31:0] seen;
    bit          seen_ue;
  } clear_t;

  logic        clk;
  logic        rep_store_wait;
  logic        rep_store_double;
  logic [16:0] rep_store_target;
  logic        rep_store_taken;
  logic        rst;
  logic        init_done;
  logic        dba_rd_valid;
  logic        dba_rd_ready;
  logic [ 2:0] dba_rd_port;
  logic [ 9:0] dba_rd_index;
  logic        dba_rd_slot;
  logic        dba_rsp_valid;
  logic [31:0] dba_rsp_data;
  logic        dba_rsp_ue;
  logic        ing_wr_valid;
  logic        ing_wr_ready;
  logic [ 2:0] ing_wr_port;
  logic [ 9:0] ing_wr_index;
  logic        ing_wr_slot;
  logic [31:0] ing_wr_data;
  logic        host_req_valid;
  logic        host_req_ready;
  logic        host_req_write;
  logic [ 2:0] host_req_table;
  logic [ 2:0] host_req_port;
  logic [ 9:0] host_req_index;
  logic        host_req_word;
  logic [63:0] host_req_wdata;
  logic [ 7:0] host_req_wstrb;
  logic        host_rsp_valid;
  logic [63:0] host_rsp_rdata;
  logic [ 1:0] host_rsp_resp;
  logic        scrub_enable;
  logic [15:0] scrub_interval;
  logic        inject_arm;
  logic        inject_double;
  logic        ev_valid;
  logic        ev_ready;
  logic [ 3:0] ev_record;
  logic [ 1:0] ev_sev;
  logic [ 7:0] ev_ierr;
  logic [63:0] ev_addr;
  logic        ev_covered;
  logic [ 1:0] ev_lost;

  eld_table_report #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (32),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_report (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .dba_rd_valid  (dba_rd_valid),
      .dba_rd_ready  (dba_rd_ready),
      .dba_rd_port   (dba_rd_port),
      .dba_rd_index  (dba_rd_index),
      .dba_rd_slot   (dba_rd_slot),
      .dba_rsp_valid (dba_rsp_valid),
      .dba_rsp_data  (dba_rsp_data),
      .dba_rsp_ue    (dba_rsp_ue),
      .ing_wr_valid  (ing_wr_valid),
      .ing_wr_ready  (ing_wr_ready),
      .ing_wr_port   (ing_wr_port),
      .ing_wr_index  (ing_wr_index),
      .ing_wr_slot   (ing_wr_slot),
      .ing_wr_data   (ing_wr_data),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req_write(host_req_write),
      .host_req_table(host_req_table),
      .host_req_port (host_req_port),
      .host_req_index(host_req_index),
      .host_req_word (host_req_word),
      .host_req_wdata(host_req_wdata),
      .host_req_wstrb(host_req_wstrb),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_rdata(host_rsp_rdata),
      .host_rsp_resp (host_rsp_resp),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .inject_arm    (inject_arm),
      .inject_double (inject_double),
      .store_wait(rep_store_wait),
      .store_double(rep_store_double),
      .store_target(rep_store_target),
      .store_taken(rep_store_taken),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev_record     (ev_record),
      .ev_sev        (ev_sev),
      .ev_ierr       (ev_ierr),
      .ev_addr       (ev_addr),
      .ev_covered    (ev_covered),
      .ev_lost       (ev_lost)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // The table must empty a slot within this many cycles of its read's grant
  localparam int CLEAR_WINDOW = 64;

  // Stamps of the directed cases, in which pass F = 20 reads slot 1
  localparam logic [7:0] NEXT = 8'd21;
  localparam logic [7:0] PREVIOUS = 8'd19;
  localparam logic [7:0] OLDER = 8'd17;

  // Reference model: one array per slot
  logic      [31:0] model_data       [2] [ENTRIES];
  int               model_state      [2] [ENTRIES];
  event_t           events_expected  [$];
  event_t           events_seen      [$];
  response_t        dba_expected     [$];
  response_t        host_expected    [$];
  clear_t           clears_open      [$];

  int               cycle;
  int               errors;
  int               percent_ing;
  int               percent_rd;
  int               percent_host;
  int               same_slot_cycles;
  int               ingest_wins;
  int               clears_emptied;
  int               clears_valid;
  bit               ing_fire;
  bit               rd_fire;
  bit               host_fire;
  bit               host_waiting;
  bit               plant_errors;
  int               injected;
  int               store_takes;

  function automatic int entry(logic [2:0] port, logic [9:0] index);
    return int'(port) * ALLOCS + int'(index);
  endfunction

  function automatic logic [31:0] report(bit valid, logic [7:0] stamp, int occupancy);
    return {valid, stamp, 1'b0, 22'(occupancy)};
  endfunction

  `include "eld_tb_report_ram.svh"

  task automatic expect_read(int slot, int addr, int state, logic [7:0] ue_code, bit covered,
                             ref response_t queue[$]);
    response_t item;
    event_t report;
    item.due  = cycle + 3;
    item.data = model_data[slot][addr];
    item.ue   = (state == DOUBLE);
    queue.push_back(item);
    if (state != CLEAN) begin
      report.addr = (64'(addr / ALLOCS) << 10) | 64'(addr % ALLOCS);
      report.sev = (state == DOUBLE) ? `ELD_SEV_UE : `ELD_SEV_CE;
      report.ierr = (state == DOUBLE) ? ue_code : `ELD_IERR_SINGLE_BIT;
      report.covered = (state == DOUBLE) && covered;
      events_expected.push_back(report);
    end
  endtask

  // Whether a clear is open on an entry
  function automatic bit clear_open(int slot, int addr);
    foreach (clears_open[i]) begin
      if (clears_open[i].slot == slot && clears_open[i].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Empty the slot of the oldest open read, whatever the read saw, once the
  // table's clear write is granted
  task automatic settle_clear(int slot, int addr);
    clear_t item;
    if (clears_open.size() == 0) begin
      $error("clear of slot %0d entry %0d with no read open", slot, addr);
      errors++;
      return;
    end
    item = clears_open.pop_front();
    if (item.slot != slot || item.addr != addr) begin
      $error("clear of slot %0d entry %0d, expected slot %0d entry %0d", slot, addr, item.slot,
             item.addr);
      errors++;
    end
    clears_emptied++;
    if (item.seen[31] && !item.seen_ue) clears_valid++;
    model_data[item.slot][item.addr]  = '0;
    model_state[item.slot][item.addr] = CLEAN;
  endtask

  // Score every edge: responses first, then the accepted requests
  always @(posedge clk) begin
    if (!rst) begin
      if (dba_rsp_valid) begin
        if (dba_expected.size() == 0 || dba_expected[0].due != cycle) begin
          $error("unexpected DBA response at cycle %0d", cycle);
          errors++;
        end else begin
          if (dba_rsp_ue !== dba_expected[0].ue ||
              (!dba_expected[0].ue && dba_rsp_data !== dba_expected[0].data)) begin
            $error("DBA response %h ue %b, expected %h ue %b", dba_rsp_data, dba_rsp_ue,
                   dba_expected[0].data, dba_expected[0].ue);
            errors++;
          end
          void'(dba_expected.pop_front());
        end
      end else if (dba_expected.size() != 0 && dba_expected[0].due == cycle) begin
        $error("DBA response missing at cycle %0d", cycle);
        errors++;
      end

      if (host_rsp_valid) begin
        if (host_expected.size() == 0) begin
          $error("unexpected host response");
          errors++;
        end else begin
          if (host_expected[0].ue ? (host_rsp_resp !== `ELD_RESP_SLVERR || host_rsp_rdata !== '0) :
              (host_rsp_resp !== `ELD_RESP_OKAY || host_rsp_rdata !== {32'h0, host_expected[0].data})) begin
            $error("host response %h resp %b, expected %h ue %b", host_rsp_rdata, host_rsp_resp,
                   host_expected[0].data, host_expected[0].ue);
            errors++;
          end
          void'(host_expected.pop_front());
        end
        host_waiting = 1'b0;
      end

      // Ingest goes first when it and a clear want one slot
      if (ing_wr_valid && u_report.u_slots.clear_wb_valid && ing_wr_slot == u_report.u_slots.head_slot) begin
        same_slot_cycles++;
        if (u_report.u_slots.clear_wb_fire) begin
          $error("clear write taken beside an ingest write to the same slot");
          errors++;
        end
        if (ing_wr_ready) begin
          ingest_wins++;
        end
      end

      // Apply each clear as its write is granted, and bound its delay
      if (u_report.u_slots.clear_wb_fire) begin
        settle_clear(int'(u_report.u_slots.head_slot), int'(u_report.u_slots.clear_addr_reg[u_report.u_slots.clear_head_reg]));
      end
      if (clears_open.size() != 0 && cycle - clears_open[0].opened == CLEAR_WINDOW) begin
        $error("slot %0d entry %0d not emptied %0d cycles after its read", clears_open[0].slot,
               clears_open[0].addr, CLEAR_WINDOW);
        errors++;
      end

      if (ing_wr_valid && ing_wr_ready) begin
        model_data[ing_wr_slot][entry(ing_wr_port, ing_wr_index)]  = ing_wr_data;
        model_state[ing_wr_slot][entry(ing_wr_port, ing_wr_index)] = CLEAN;
      end
      if (dba_rd_valid && dba_rd_ready) begin
        int addr;
        int state;
        addr  = entry(dba_rd_port, dba_rd_index);

        // An armed injection acts on this read only, and only on clean entries
        state = model_state[dba_rd_slot][addr];
        if (injected != CLEAN) begin
          state = injected;
          injected = CLEAN;
        end
        begin
          clear_t item;
          item.slot = int'(dba_rd_slot);
          item.addr = addr;
          item.opened = cycle;
          item.seen = model_data[dba_rd_slot][addr];
          item.seen_ue = (state == DOUBLE);
          clears_open.push_back(item);
        end
        expect_read(int'(dba_rd_slot), addr, state, `ELD_IERR_DOUBLE_BIT, 1'b0, dba_expected);
      end
      if (host_req_valid && host_req_ready) begin
        expect_read(int'(host_req_word), entry(host_req_port, host_req_index),
                    model_state[host_req_word][entry(host_req_port, host_req_index)],
                    `ELD_IERR_HOST_READ, 1'b1, host_expected);
        host_waiting = 1'b1;
      end

      if (ev_valid && ev_ready) begin
        event_t item;
        item.sev = ev_sev;
        item.ierr = ev_ierr;
        item.addr = ev_addr;
        item.covered = ev_covered;
        events_seen.push_back(item);
        if (ev_record !== 4'(`ELD_REC_REPORT)) begin
          $error("event record %0d", ev_record);
          errors++;
        end
      end
      if (ev_lost != 0) begin
        $error("event lost");
        errors++;
      end
      cycle = cycle + 1;
    end
    ing_fire  <= ing_wr_valid && ing_wr_ready;
    rd_fire   <= dba_rd_valid && dba_rd_ready;
    host_fire <= host_req_valid && host_req_ready;
  end

  // Offer random requests, with a few hot entries so that clients meet
  function automatic logic [9:0] pick_index();
    return ($urandom_range(99) < 40) ? 10'($urandom_range(3)) : 10'($urandom_range(ALLOCS - 1));
  endfunction

  // Random reports, valid or not, with a few stamps
  function automatic logic [31:0] pick_report();
    logic [31:0] data;
    data = $urandom();
    data[30:23] = 8'($urandom_range(3));
    return data;
  endfunction

  // An entry that a waiting host read or the DBA read may still touch
  function automatic bit requested(int slot, int addr);
    return (host_req_valid && !host_fire && int'(host_req_word) == slot &&
            entry(host_req_port, host_req_index) == addr) ||
        (dba_rd_valid && !rd_fire && int'(dba_rd_slot) == slot &&
         entry(dba_rd_port, dba_rd_index) == addr);
  endfunction

  // As in operation, no ingest write reaches a slot between its read and its
  // clear, and nothing else reads it then.
  task automatic drive(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      ev_ready = ($urandom_range(99) < 75);
      if (!ing_wr_valid || ing_fire) begin
        ing_wr_port  = 3'($urandom_range(NUM_PORTS - 1));
        ing_wr_index = pick_index();
        ing_wr_slot  = 1'($urandom_range(1));
        ing_wr_data  = pick_report();
        ing_wr_valid = ($urandom_range(99) < percent_ing) &&
            !clear_open(int'(ing_wr_slot), entry(ing_wr_port, ing_wr_index)) &&
            !(dba_rd_valid && !rd_fire && dba_rd_slot == ing_wr_slot &&
              entry(dba_rd_port, dba_rd_index) == entry(ing_wr_port, ing_wr_index));
      end
      if (!dba_rd_valid || rd_fire) begin
        int addr;
        dba_rd_port = 3'($urandom_range(NUM_PORTS - 1));
        dba_rd_index = pick_index();
        dba_rd_slot = 1'($urandom_range(1));
        addr = entry(dba_rd_port, dba_rd_index);
        dba_rd_valid = ($urandom_range(99) < percent_rd) && !clear_open(int'(dba_rd_slot), addr) &&
            !(host_req_valid && !host_fire && host_req_word == dba_rd_slot &&
              entry(host_req_port, host_req_index) == addr) &&
            !(ing_wr_valid && ing_wr_slot == dba_rd_slot &&
              entry(ing_wr_port, ing_wr_index) == addr);
      end
      if (!host_req_valid || host_fire) begin
        host_req_write = 1'b0;
        host_req_table = TABLE_REPORT;
        host_req_port = 3'($urandom_range(NUM_PORTS - 1));
        host_req_index = pick_index();
        host_req_word = 1'($urandom_range(1));
        host_req_valid = !host_waiting && !host_fire && ($urandom_range(99) < percent_host) &&
            !clear_open(int'(host_req_word), entry(host_req_port, host_req_index)) &&
            !(dba_rd_valid && dba_rd_slot == host_req_word &&
              entry(dba_rd_port, dba_rd_index) == entry(host_req_port, host_req_index));
      end

      // Corrupt a clean entry now and then
      if (plant_errors && $urandom_range(29) == 0) begin
        int slot;
        int addr;
        int first;
        int second;
        slot = $urandom_range(1);
        addr = $urandom_range(ENTRIES - 1);
        if (model_state[slot][addr] == CLEAN && !clear_open(
                slot, addr
            ) && !requested(
                slot, addr
            )) begin
          first = $urandom_range(CODE_W - 1);
          report_raw_flip(slot, addr, first);
          model_state[slot][addr] = SINGLE;
          if ($urandom_range(2) == 0) begin
            do second = $urandom_range(CODE_W - 1); while (second == first);
            report_raw_flip(slot, addr, second);
            model_state[slot][addr] = DOUBLE;
          end
        end
      end
    end
  endtask

  task automatic set_load(int ing, int rd, int host);
    percent_ing   = ing;
    percent_rd    = rd;
    percent_host  = host;
  endtask

  // Match the events seen against the expected ones, in any order
  task automatic check_events(string step);
    foreach (events_expected[i]) begin
      int found;
      found = -1;
      foreach (events_seen[j]) begin
        if (found < 0 && events_seen[j] == events_expected[i]) begin
          found = j;
        end
      end
      if (found < 0) begin
        $error("%s: missing event sev %0d ierr %h addr %h", step, events_expected[i].sev,
               events_expected[i].ierr, events_expected[i].addr);
        errors++;
      end else begin
        events_seen.delete(found);
      end
    end
    foreach (events_seen[j]) begin
      $error("%s: unexpected event sev %0d ierr %h addr %h", step, events_seen[j].sev,
             events_seen[j].ierr, events_seen[j].addr);
      errors++;
    end
    events_expected.delete();
    events_seen.delete();
  endtask

  // Let every request finish and every clear settle
  task automatic quiesce();
    set_load(0, 0, 0);
    drive(1);
    while (ing_wr_valid || dba_rd_valid || host_req_valid || host_waiting ||
           clears_open.size() != 0) begin
      drive(1);
    end
    ev_ready = 1'b1;
    repeat (12) @(negedge clk);
  endtask

  // Directed requests: an ingest write of one cycle, a DBA read held until taken
  task automatic ingest(int slot, int addr, logic [31:0] data);
    ing_wr_valid = 1'b1;
    ing_wr_port  = 3'(addr / ALLOCS);
    ing_wr_index = 10'(addr % ALLOCS);
    ing_wr_slot  = 1'(slot);
    ing_wr_data  = data;
    @(negedge clk);
    ing_wr_valid = 1'b0;
  endtask

  task automatic dba_read(int slot, int addr);
    dba_rd_valid = 1'b1;
    dba_rd_port  = 3'(addr / ALLOCS);
    dba_rd_index = 10'(addr % ALLOCS);
    dba_rd_slot  = 1'(slot);
    do @(negedge clk); while (!rd_fire);
    dba_rd_valid = 1'b0;
  endtask

  // Read an entry through the host window, checked against the model
  task automatic host_read(int slot, int addr);
    host_req_valid = 1'b1;
    host_req_write = 1'b0;
    host_req_table = TABLE_REPORT;
    host_req_port  = 3'(addr / ALLOCS);
    host_req_index = 10'(addr % ALLOCS);
    host_req_word  = 1'(slot);
    do @(negedge clk); while (!host_fire);
    host_req_valid = 1'b0;
    while (host_waiting) @(negedge clk);
  endtask

  // Arm fault injection for the next DBA read
  task automatic arm_injection(bit double);
    inject_arm = 1'b1;
    inject_double = double;
    @(negedge clk);
    inject_arm = 1'b0;
    injected   = double ? DOUBLE : SINGLE;
  endtask

  // Check one directed entry against the value that the rule gives
  task automatic expect_entry(string name, int slot, int addr, logic [31:0] expected);
    if (model_data[slot][addr] !== expected) begin
      $error("%s: model holds %h, the rule gives %h", name, model_data[slot][addr], expected);
      errors++;
    end
    host_read(slot, addr);
    $display("table_report: %s: slot %0d entry %0d holds %h", name, slot, addr, expected);
  endtask

  // Pass F = 20 reads slot 1 and empties every entry it reads
  task automatic directed_clears();
    logic [31:0] next_report;
    logic [31:0] previous_report;
    logic [31:0] older_report;
    logic [31:0] other_report;
    next_report = report(1'b1, NEXT, 1355);
    previous_report = report(1'b1, PREVIOUS, 829);
    older_report = report(1'b1, OLDER, 77);
    other_report = report(1'b1, 8'd20, 55);

    $display("table_report: clears of every slot content");

    // Reports of every stamp, an invalid one and an empty slot
    ingest(1, 70, previous_report);
    dba_read(1, 70);
    ingest(1, 71, previous_report);
    ingest(1, 71, next_report);
    dba_read(1, 71);
    ingest(1, 72, older_report);
    dba_read(1, 72);
    ingest(1, 73, report(1'b0, NEXT, 900));
    dba_read(1, 73);
    ingest(1, 74, other_report);
    dba_read(1, 74);
    dba_read(1, 75);

    // A report written in the cycle after the clear is taken, and one much later
    dba_read(1, 80);
    while (u_report.u_slots.clear_count_reg != 0) @(negedge clk);
    ingest(1, 80, next_report);
    dba_read(1, 81);
    repeat (CLEAR_WINDOW) @(negedge clk);
    ingest(1, 81, next_report);

    // A write of the other slot leaves the clear alone
    ingest(1, 88, previous_report);
    dba_read(1, 88);
    ingest(0, 88, next_report);

    // Uncorrectable and corrected reports are emptied alike
    ingest(1, 90, next_report);
    ingest(1, 91, previous_report);
    @(negedge clk);
    report_raw_flip(1, 90, 3);
    report_raw_flip(1, 90, 9);
    model_state[1][90] = DOUBLE;
    report_raw_flip(1, 91, 5);
    model_state[1][91] = SINGLE;
    dba_read(1, 90);
    dba_read(1, 91);

    // So are reads with injected errors, although the stored reports are intact
    ingest(1, 92, previous_report);
    ingest(1, 93, previous_report);
    arm_injection(1'b1);
    dba_read(1, 92);
    arm_injection(1'b0);
    dba_read(1, 93);
    quiesce();

    expect_entry("F - 1 report", 1, 70, '0);
    expect_entry("F + 1 report", 1, 71, '0);
    expect_entry("older report", 1, 72, '0);
    expect_entry("invalid report", 1, 73, '0);
    expect_entry("report of F", 1, 74, '0);
    expect_entry("empty slot", 1, 75, '0);
    expect_entry("report written right after the clear", 1, 80, next_report);
    expect_entry("report written long after the clear", 1, 81, next_report);
    expect_entry("F - 1 report beside a write of the other slot", 1, 88, '0);
    expect_entry("other slot", 0, 88, next_report);
    expect_entry("uncorrectable report", 1, 90, '0);
    expect_entry("corrected report", 1, 91, '0);
    expect_entry("report read with two injected errors", 1, 92, '0);
    expect_entry("report read with one injected error", 1, 93, '0);
    quiesce();
    check_events("directed clears");
  endtask

  // Clears back to back: each takes a read and a write of the slot's RAM
  task automatic clear_rate();
    int start;
    int taken;
    $display("table_report: clears back to back");
    start = cycle;
    taken = 0;
    dba_rd_valid = 1'b1;
    dba_rd_slot = 1'b0;
    while (taken < 16) begin
      dba_rd_port  = 3'((100 + taken) / ALLOCS);
      dba_rd_index = 10'((100 + taken) % ALLOCS);
      @(negedge clk);
      if (rd_fire) taken++;
    end
    dba_rd_valid = 1'b0;
    $display("table_report: 16 clears took %0d cycles", cycle - start);
    if (cycle - start > 2 * 16 + 4) begin
      $error("16 clears took %0d cycles, more than two a clear", cycle - start);
      errors++;
    end
    quiesce();
  endtask

  initial begin
    rep_store_wait = 1'b0;
    rep_store_double = 1'b0;
    rep_store_target = '0;
    store_takes = 0;
  end

  // Stand in for the error record: the wait ends with the table's taken pulse
  always @(posedge clk) begin
    if (!rst && rep_store_taken) begin
      if (!rep_store_wait) begin
        $error("stored error taken with no wait");
        errors++;
      end
      rep_store_wait <= 1'b0;
      store_takes = store_takes + 1;
    end
  end

  task automatic arm_store(int slot, int addr, bit double);
    @(negedge clk);
    rep_store_target = {1'(slot), 16'(((addr / ALLOCS) << 10) | (addr % ALLOCS))};
    rep_store_double = double;
    rep_store_wait = 1'b1;
    @(negedge clk);
  endtask

  task automatic expect_wait(bit waiting, string step);
    repeat (4) @(negedge clk);
    if (rep_store_wait !== waiting) begin
      $error("%s: stored error wait %b, expected %b", step, rep_store_wait, waiting);
      errors++;
    end
  endtask

  // Stored errors from ingest writes and slot clears, read by the DBA and the host
  task automatic stored_errors();
    logic [31:0] next_report;
    logic [31:0] old_report;
    next_report = report(1'b1, NEXT, 4242);
    old_report  = report(1'b1, OLDER, 99);
    $display("table_report: stored errors");

    // An ingest write to the target slot takes it, one to the other slot does not
    arm_store(1, 40, 1'b0);
    ingest(0, 40, old_report);
    expect_wait(1'b1, "ingest to the other slot");
    ingest(1, 40, next_report);
    expect_wait(1'b0, "ingest to the target slot");
    quiesce();
    model_state[1][40] = SINGLE;
    host_read(1, 40);
    dba_read(1, 40);
    quiesce();
    expect_entry("stored single, emptied", 1, 40, '0);
    quiesce();
    check_events("stored single");

    // A stored double answers SLVERR to the host and is emptied by the clear
    arm_store(0, 41, 1'b1);
    ingest(0, 41, next_report);
    expect_wait(1'b0, "stored double");
    quiesce();
    model_state[0][41] = DOUBLE;
    host_read(0, 41);
    dba_read(0, 41);
    quiesce();
    expect_entry("stored double, emptied", 0, 41, '0);
    quiesce();
    check_events("stored double");

    // The clear's write takes a waiting stored error, which the next read finds
    ingest(1, 43, old_report);
    quiesce();
    arm_store(1, 43, 1'b0);
    expect_wait(1'b1, "before the clear");
    dba_read(1, 43);
    quiesce();
    expect_wait(1'b0, "clear of an old report");
    model_state[1][43] = SINGLE;
    expect_entry("stored single in an emptied slot", 1, 43, '0);
    dba_read(1, 43);
    quiesce();
    check_events("stored clear");

    if (store_takes != 3) begin
      $error("%0d stored errors taken, expected 3", store_takes);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    same_slot_cycles = 0;
    ingest_wins = 0;
    clears_emptied = 0;
    clears_valid = 0;
    host_waiting = 1'b0;
    plant_errors = 1'b0;
    injected = CLEAN;
    rst = 1'b1;
    {ing_wr_valid, dba_rd_valid, host_req_valid} = '0;
    ing_wr_port = '0;
    ing_wr_index = '0;
    ing_wr_slot = 1'b0;
    ing_wr_data = '0;
    dba_rd_port = '0;
    dba_rd_index = '0;
    dba_rd_slot = 1'b0;
    host_req_write = 1'b0;
    host_req_table = TABLE_REPORT;
    host_req_port = '0;
    host_req_index = '0;
    host_req_word = 1'b0;
    host_req_wdata = '0;
    host_req_wstrb = '0;
    scrub_enable = 1'b0;
    scrub_interval = 16'd256;
    inject_arm = 1'b0;
    inject_double = 1'b0;
    ev_ready = 1'b1;
    set_load(0, 0, 0);
    for (int slot = 0; slot < 2; slot++) begin
      for (int addr = 0; addr < ENTRIES; addr++) begin
        model_data[slot][addr]  = '0;
        model_state[slot][addr] = CLEAN;
      end
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;
    while (!init_done) @(negedge clk);

    // Ingest and a DBA read on one slot: ingest goes, the read waits a cycle
    $display("table_report: ingest priority on one slot");
    ing_wr_valid = 1'b1;
    ing_wr_port  = 3'd1;
    ing_wr_index = 10'd7;
    ing_wr_slot  = 1'b0;
    ing_wr_data  = 32'h8123_4567;
    dba_rd_valid = 1'b1;
    dba_rd_port  = 3'd1;
    dba_rd_index = 10'd8;
    dba_rd_slot  = 1'b0;
    @(negedge clk);
    if (!ing_fire || rd_fire) begin
      $error("same slot: ingest fired %b, read fired %b", ing_fire, rd_fire);
      errors++;
    end
    ing_wr_valid = 1'b0;
    @(negedge clk);
    if (!rd_fire) begin
      $error("DBA read not taken once ingest was done");
      errors++;
    end
    dba_rd_valid = 1'b0;

    // Ingest and a read on different slots go in the same cycle
    $display("table_report: slots used independently");
    ing_wr_valid = 1'b1;
    ing_wr_index = 10'd9;
    ing_wr_slot  = 1'b1;
    ing_wr_data  = 32'h8000_00AA;
    dba_rd_valid = 1'b1;
    dba_rd_port  = 3'd1;
    dba_rd_index = 10'd7;
    dba_rd_slot  = 1'b0;
    @(negedge clk);
    if (!ing_fire || !rd_fire) begin
      $error("different slots: ingest %b, read %b", ing_fire, rd_fire);
      errors++;
    end
    {ing_wr_valid, dba_rd_valid} = '0;
    quiesce();

    // Read both slots of the touched entries on both ports of access, the
    // host first, since the DBA read empties the slot
    for (int index = 7; index <= 9; index++) begin
      for (int slot = 0; slot < 2; slot++) begin
        host_read(slot, ALLOCS + index);
        dba_read(slot, ALLOCS + index);
      end
    end
    quiesce();
    check_events("directed");

    directed_clears();
    clear_rate();
    stored_errors();

    // Random traffic with injected errors
    plant_errors = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: set_load(30, 50, 20);
        1: set_load(70, 80, 30);
        2: set_load(10, 90, 50);
        default: set_load(60, 40, 60);
      endcase
      $display("table_report: random phase %0d", phase);
      drive(4000);
    end
    quiesce();
    $display("table_report: read back every entry");
    for (int addr = 0; addr < ENTRIES; addr++) begin
      for (int slot = 0; slot < 2; slot++) begin
        dba_rd_valid = 1'b1;
        dba_rd_port  = 3'(addr / ALLOCS);
        dba_rd_index = 10'(addr % ALLOCS);
        dba_rd_slot  = 1'(slot);
            do @(negedge clk); while (!rd_fire);
      end
    end
    dba_rd_valid = 1'b0;
    quiesce();
    check_events("random");
    $display("table_report: %0d cycles with ingest and a clear on one slot, ingest won %0d",
             same_slot_cycles, ingest_wins);
    $display("table_report: clears %0d, of valid reports %0d", clears_emptied, clears_valid);
    if (same_slot_cycles == 0 || ingest_wins != same_slot_cycles) begin
      $error("ingest priority over a clear not exercised or not kept");
      errors++;
    end
    if (clears_emptied < 20 || clears_valid < 20) begin
      $error("too few clears, or too few of valid reports");
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
