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

  // A DBA read, from its grant until the testbench settles its clear
  typedef struct {
    int          slot;
    int          addr;
    logic [7:0]  keep;
    int          opened;
    logic [31:0] seen;
    bit          seen_ue;
    bit          written;
    logic [31:0] latest;
  } clear_t;

  logic        clk;
  logic        rst;
  logic        init_done;
  logic        dba_rd_valid;
  logic        dba_rd_ready;
  logic [ 2:0] dba_rd_port;
  logic [ 9:0] dba_rd_index;
  logic        dba_rd_slot;
  logic [ 7:0] dba_rd_keep;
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
      .dba_rd_keep   (dba_rd_keep),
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

  // A clear is settled this many cycles after its read's grant, by which
  // time the table must have emptied or kept the slot
  localparam int CLEAR_WINDOW = 64;

  // Stamps of the pass in the directed cases: pass F = 20 keeps frame 21
  localparam logic [7:0] KEEP = 8'd21;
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
  int               clears_kept;
  int               clears_emptied;
  int               clears_written;
  bit               ing_fire;
  bit               rd_fire;
  bit               host_fire;
  bit               host_waiting;
  bit               plant_errors;
  int               injected;

  function automatic int entry(logic [2:0] port, logic [9:0] index);
    return int'(port) * ALLOCS + int'(index);
  endfunction

  function automatic logic [31:0] report(bit valid, logic [7:0] stamp, int occupancy);
    return {valid, stamp, 1'b0, 22'(occupancy)};
  endfunction

  // The slot keeps a good report of the kept stamp and is emptied otherwise
  function automatic bit keeps(logic [31:0] data, bit ue, logic [7:0] keep);
    return !ue && data[31] && (data[30:23] == keep);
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

  // Settle a clear: the slot holds the latest ingest write since the read, or
  // else what the read saw, and is kept or emptied by that content
  task automatic settle_clear(clear_t item);
    logic [31:0] held;
    bit held_ue;
    held = item.written ? item.latest : item.seen;
    held_ue = item.written ? 1'b0 : item.seen_ue;
    if (item.written) clears_written++;
    if (keeps(held, held_ue, item.keep)) begin
      clears_kept++;
    end else begin
      clears_emptied++;
      model_data[item.slot][item.addr]  = '0;
      model_state[item.slot][item.addr] = CLEAN;
    end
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
      if (ing_wr_valid && u_report.clear_wb_valid && ing_wr_slot == u_report.head_slot) begin
        same_slot_cycles++;
        if (u_report.clear_wb_fire) begin
          $error("clear write taken beside an ingest write to the same slot");
          errors++;
        end
        if (ing_wr_ready) begin
          ingest_wins++;
        end
      end

      // Settle the clears whose window has passed
      while (clears_open.size() != 0 && cycle - clears_open[0].opened >= CLEAR_WINDOW) begin
        settle_clear(clears_open.pop_front());
      end

      if (ing_wr_valid && ing_wr_ready) begin
        model_data[ing_wr_slot][entry(ing_wr_port, ing_wr_index)]  = ing_wr_data;
        model_state[ing_wr_slot][entry(ing_wr_port, ing_wr_index)] = CLEAN;
        foreach (clears_open[i]) begin
          if (clears_open[i].slot == int'(ing_wr_slot) && clears_open[i].addr == entry(
                  ing_wr_port, ing_wr_index
              )) begin
            clears_open[i].written = 1'b1;
            clears_open[i].latest  = ing_wr_data;
          end
        end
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
          item.keep = dba_rd_keep;
          item.opened = cycle;
          item.seen = model_data[dba_rd_slot][addr];
          item.seen_ue = (state == DOUBLE);
          item.written = 1'b0;
          item.latest = '0;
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

  // A stamp that the slot's content often matches
  function automatic logic [7:0] pick_keep(int slot, int addr);
    if ($urandom_range(99) < 50 && model_data[slot][addr][31]) return model_data[slot][addr][30:23];
    return 8'($urandom_range(3));
  endfunction

  // Random reports with a few stamps, so that clears meet kept ones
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

  // While a clear is open only a report of its kept stamp is written to the
  // entry, and nothing reads it, so its outcome does not depend on timing.
  task automatic drive(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      ev_ready = ($urandom_range(99) < 75);
      if (!ing_wr_valid || ing_fire) begin
        ing_wr_valid = ($urandom_range(99) < percent_ing);
        ing_wr_port  = 3'($urandom_range(NUM_PORTS - 1));
        ing_wr_index = pick_index();
        ing_wr_slot  = 1'($urandom_range(1));
        ing_wr_data  = pick_report();
        foreach (clears_open[i]) begin
          if (clears_open[i].slot == int'(ing_wr_slot) && clears_open[i].addr == entry(
                  ing_wr_port, ing_wr_index
              )) begin
            ing_wr_data = report(1'b1, clears_open[i].keep, $urandom());
          end
        end
      end
      if (!dba_rd_valid || rd_fire) begin
        int addr;
        dba_rd_port = 3'($urandom_range(NUM_PORTS - 1));
        dba_rd_index = pick_index();
        dba_rd_slot = 1'($urandom_range(1));
        addr = entry(dba_rd_port, dba_rd_index);
        dba_rd_keep = pick_keep(int'(dba_rd_slot), addr);
        dba_rd_valid = ($urandom_range(99) < percent_rd) && !clear_open(int'(dba_rd_slot), addr) &&
            !(host_req_valid && !host_fire && host_req_word == dba_rd_slot &&
              entry(host_req_port, host_req_index) == addr);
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

  task automatic dba_read(int slot, int addr, logic [7:0] keep);
    dba_rd_valid = 1'b1;
    dba_rd_port  = 3'(addr / ALLOCS);
    dba_rd_index = 10'(addr % ALLOCS);
    dba_rd_slot  = 1'(slot);
    dba_rd_keep  = keep;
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

  // Pass F = 20 reads and clears slot 1 and keeps frame 21
  task automatic directed_clears();
    logic [31:0] next_report;
    logic [31:0] previous_report;
    logic [31:0] older_report;
    logic [31:0] other_report;
    int addr;
    next_report = report(1'b1, KEEP, 1355);
    previous_report = report(1'b1, PREVIOUS, 829);
    older_report = report(1'b1, OLDER, 77);
    other_report = report(1'b1, 8'd20, 55);

    $display("table_report: clears against frame F + 1 reports");

    // Frame F + 1 report written before the read
    ingest(1, 70, previous_report);
    ingest(1, 70, next_report);
    dba_read(1, 70, KEEP);

    // Frame F + 1 report written between the read and the clear. A write
    // up to three cycles after the grant lands before the read's data is
    // back, so before any clear, and the later ones race the clear.
    for (int delay = 1; delay <= 8; delay++) begin
      addr = 70 + delay;
      ingest(1, addr, previous_report);
      dba_read(1, addr, KEEP);
      repeat (delay - 1) @(negedge clk);
      ingest(1, addr, next_report);
    end

    // Frame F + 1 report written after the clear
    dba_read(1, 80, KEEP);
    repeat (CLEAR_WINDOW) @(negedge clk);
    ingest(1, 80, next_report);

    // Frame F - 1, older and invalid reports are emptied
    ingest(1, 81, previous_report);
    dba_read(1, 81, KEEP);
    ingest(1, 82, older_report);
    dba_read(1, 82, KEEP);
    ingest(1, 83, report(1'b0, KEEP, 900));
    dba_read(1, 83, KEEP);
    ingest(1, 84, other_report);
    dba_read(1, 84, KEEP);

    // A frame F - 1 report written right after the read is what the clear finds
    ingest(1, 85, next_report);
    dba_read(1, 85, KEEP);
    ingest(1, 85, previous_report);

    // The latest write before the clear decides
    ingest(1, 86, previous_report);
    dba_read(1, 86, KEEP);
    ingest(1, 86, next_report);
    ingest(1, 86, previous_report);
    ingest(1, 87, next_report);
    dba_read(1, 87, KEEP);
    ingest(1, 87, previous_report);
    ingest(1, 87, next_report);

    // A write of the other slot leaves the clear alone
    ingest(1, 88, previous_report);
    dba_read(1, 88, KEEP);
    ingest(0, 88, next_report);

    // An uncorrectable frame F + 1 report is emptied, a corrected one kept
    ingest(1, 90, next_report);
    ingest(1, 91, next_report);
    @(negedge clk);
    report_raw_flip(1, 90, 3);
    report_raw_flip(1, 90, 9);
    model_state[1][90] = DOUBLE;
    report_raw_flip(1, 91, 5);
    model_state[1][91] = SINGLE;
    dba_read(1, 90, KEEP);
    dba_read(1, 91, KEEP);

    // The clear decides from the read as the pass sees it, injected errors included
    ingest(1, 92, next_report);
    ingest(1, 93, next_report);
    arm_injection(1'b1);
    dba_read(1, 92, KEEP);
    arm_injection(1'b0);
    dba_read(1, 93, KEEP);
    quiesce();

    expect_entry("F + 1 report before the read", 1, 70, next_report);
    for (int delay = 1; delay <= 8; delay++) begin
      expect_entry($sformatf("F + 1 report %0d cycles after the read", delay), 1, 70 + delay,
                   next_report);
    end
    expect_entry("F + 1 report after the clear", 1, 80, next_report);
    expect_entry("F - 1 report", 1, 81, '0);
    expect_entry("older report", 1, 82, '0);
    expect_entry("invalid report of F + 1", 1, 83, '0);
    expect_entry("report of F", 1, 84, '0);
    expect_entry("F - 1 report written after the read", 1, 85, '0);
    expect_entry("F - 1 report written last", 1, 86, '0);
    expect_entry("F + 1 report written last", 1, 87, next_report);
    expect_entry("F - 1 report beside a write of the other slot", 1, 88, '0);
    expect_entry("other slot", 0, 88, next_report);
    expect_entry("uncorrectable F + 1 report", 1, 90, '0);
    expect_entry("corrected F + 1 report", 1, 91, next_report);
    expect_entry("F + 1 report read with two injected errors", 1, 92, '0);
    expect_entry("F + 1 report read with one injected error", 1, 93, next_report);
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
    dba_rd_keep = KEEP;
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
    errors = 0;
    cycle = 0;
    same_slot_cycles = 0;
    ingest_wins = 0;
    clears_kept = 0;
    clears_emptied = 0;
    clears_written = 0;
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
    dba_rd_keep = '0;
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
        dba_read(slot, ALLOCS + index, '0);
      end
    end
    quiesce();
    check_events("directed");

    directed_clears();
    clear_rate();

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
    $display("table_report: clears kept %0d, emptied %0d, written while open %0d", clears_kept,
             clears_emptied, clears_written);
    if (same_slot_cycles == 0 || ingest_wins != same_slot_cycles) begin
      $error("ingest priority over a clear not exercised or not kept");
      errors++;
    end
    if (clears_kept < 20 || clears_emptied < 20 || clears_written < 20) begin
      $error("too few clears kept, emptied or written while open");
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
