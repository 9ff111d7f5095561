// SLA table testbench

`include "eld_defs.vh"

module tb_table_sla;

  localparam int NUM_PORTS = 2;
  localparam int ALLOCS = 64;
  localparam int DATA_W = 96;
  localparam int CODE_W = 104;
  localparam int ENTRIES = NUM_PORTS * ALLOCS;
  localparam logic [2:0] TABLE_SHADOW = 3'd0;
  localparam logic [2:0] TABLE_ACTIVE = 3'd1;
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
    int                due;
    logic [DATA_W-1:0] data;
    bit                ue;
  } response_t;

  logic        clk;
  logic        sla_store_wait;
  logic        sla_store_double;
  logic [16:0] sla_store_target;
  logic        sla_store_taken;
  logic        rst;
  logic        init_done;
  logic        dba_rd_valid;
  logic        dba_rd_ready;
  logic [ 2:0] dba_rd_port;
  logic [ 9:0] dba_rd_index;
  logic        dba_rsp_valid;
  logic [95:0] dba_rsp_data;
  logic        dba_rsp_ue;
  logic [ 7:0] commit_apply;
  logic [ 7:0] active_bank;
  logic [ 7:0] copy_busy;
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

  eld_table_sla #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (32),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_sla (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .dba_rd_valid  (dba_rd_valid),
      .dba_rd_ready  (dba_rd_ready),
      .dba_rd_port   (dba_rd_port),
      .dba_rd_index  (dba_rd_index),
      .dba_rsp_valid (dba_rsp_valid),
      .dba_rsp_data  (dba_rsp_data),
      .dba_rsp_ue    (dba_rsp_ue),
      .commit_apply  (commit_apply),
      .active_bank   (active_bank),
      .copy_busy     (copy_busy),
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
      .store_wait(sla_store_wait),
      .store_double(sla_store_double),
      .store_target(sla_store_target),
      .store_taken(sla_store_taken),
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

  // Reference model: both banks and the active bank of each port
  logic      [DATA_W-1:0] model_data            [        2] [ENTRIES];
  int                     model_state           [        2] [ENTRIES];
  bit                     model_active          [NUM_PORTS];
  event_t                 events_expected       [        $];
  event_t                 events_seen           [        $];
  response_t              dba_expected          [        $];

  int                     cycle;
  localparam int WATCHDOG_CYCLES = 100000;
  int                     errors;
  int                     dba_percent;
  int                     dba_port_only;
  bit                     dba_fire;
  bit                     host_fire;
  bit                     inject_pending;
  bit                     inject_pending_double;
  int                     copy_end_cycle        [NUM_PORTS];

  function automatic logic [DATA_W-1:0] random_entry();
    logic [DATA_W-1:0] value;
    value = {$urandom(), $urandom(), $urandom()};
    value[95:90] = '0;
    return value;
  endfunction

  function automatic int entry(int port, int index);
    return port * ALLOCS + index;
  endfunction

  function automatic logic [63:0] event_address(int bank, int port, int index);
    return (64'(bank) << 16) | (64'(port) << 10) | 64'(index);
  endfunction

  `include "eld_tb_sla_ram.svh"

  task automatic inject(int bank, int port, int index, int flips);
    int first;
    int second;
    first = $urandom_range(CODE_W - 1);
    sla_raw_flip(bank, entry(port, index), first);
    if (flips == 2) begin
      do second = $urandom_range(CODE_W - 1); while (second == first);
      sla_raw_flip(bank, entry(port, index), second);
    end
    model_state[bank][entry(port, index)] = (flips == 2) ? DOUBLE : SINGLE;
  endtask

  task automatic expect_event(logic [1:0] sev, logic [7:0] ierr, int bank, int port, int index,
                              bit covered);
    event_t item;
    item.sev = sev;
    item.ierr = ierr;
    item.addr = event_address(bank, port, index);
    item.covered = covered;
    events_expected.push_back(item);
  endtask

  // Match the events seen against the expected ones, in any order
  task automatic check_events(string step);
    repeat (10) @(negedge clk);
    foreach (events_expected[i]) begin
      int found;
      found = -1;
      foreach (events_seen[j]) begin
        if (found < 0 && events_seen[j].sev == events_expected[i].sev &&
            events_seen[j].ierr == events_expected[i].ierr &&
            events_seen[j].addr == events_expected[i].addr &&
            events_seen[j].covered == events_expected[i].covered) begin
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

  // Model the copy-back of one port, entry by entry
  task automatic model_copy(int port);
    int source;
    source = model_active[port];
    for (int index = 0; index < ALLOCS; index++) begin
      int addr;
      addr = entry(port, index);
      if (model_state[source][addr] == DOUBLE) begin
        model_state[1-source][addr] = DOUBLE;
        expect_event(`ELD_SEV_UE, `ELD_IERR_COPY_FORCED, source, port, index, 1'b0);
      end else begin
        if (model_state[source][addr] == SINGLE) begin
          expect_event(`ELD_SEV_CE, `ELD_IERR_SINGLE_BIT, source, port, index, 1'b0);
        end
        model_data[1-source][addr]  = model_data[source][addr];
        model_state[1-source][addr] = CLEAN;
      end
    end
  endtask

  // Score DBA reads, events and the end of each copy-back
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

      if (dba_rd_valid && dba_rd_ready) begin
        response_t item;
        int bank;
        int addr;
        int state;
        bank  = model_active[dba_rd_port];
        addr  = entry(int'(dba_rd_port), int'(dba_rd_index));
        state = model_state[bank][addr];
        if (inject_pending && state == CLEAN) begin
          state = inject_pending_double ? DOUBLE : SINGLE;
        end
        inject_pending = 1'b0;
        item.due = cycle + 3;
        item.data = model_data[bank][addr];
        item.ue = (state == DOUBLE);
        dba_expected.push_back(item);
        if (state == SINGLE) begin
          expect_event(`ELD_SEV_CE, `ELD_IERR_SINGLE_BIT, bank, int'(dba_rd_port),
                       int'(dba_rd_index), 1'b0);
        end else if (state == DOUBLE) begin
          expect_event(`ELD_SEV_UE, `ELD_IERR_DOUBLE_BIT, bank, int'(dba_rd_port),
                       int'(dba_rd_index), 1'b0);
        end
      end

      if (ev_valid && ev_ready) begin
        event_t item;
        item.sev = ev_sev;
        item.ierr = ev_ierr;
        item.addr = ev_addr;
        item.covered = ev_covered;
        events_seen.push_back(item);
        if (ev_record !== 4'(`ELD_REC_SLA)) begin
          $error("event record %0d", ev_record);
          errors++;
        end
      end
      if (ev_lost != 0) begin
        $error("event lost");
        errors++;
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (copy_end_cycle[port] < 0 && !copy_busy[port]) begin
          copy_end_cycle[port] = cycle;
        end
      end
      cycle = cycle + 1;

      // Stop a hung test here rather than at the wall-clock limit
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
      end
    end
    dba_fire  <= dba_rd_valid && dba_rd_ready;
    host_fire <= host_req_valid && host_req_ready;
  end

  // Keep DBA reads going in the background
  always @(negedge clk) begin
    ev_ready <= ($urandom_range(99) < 80);
    if (!dba_rd_valid || dba_fire) begin
      dba_rd_valid <= ($urandom_range(99) < dba_percent);
      dba_rd_port  <= (dba_port_only >= 0) ? 3'(dba_port_only) : 3'($urandom_range(NUM_PORTS - 1));
      dba_rd_index <= 10'($urandom_range(ALLOCS - 1));
    end
  end

  // One host access, waiting for its response
  task automatic host_access(input bit write, input logic [2:0] table_select, input int port,
                             input int index, input bit word, input logic [63:0] wdata,
                             output logic [63:0] rdata, output logic [1:0] resp,
                             output int done_cycle);
    @(negedge clk);
    host_req_valid = 1'b1;
    host_req_write = write;
    host_req_table = table_select;
    host_req_port  = 3'(port);
    host_req_index = 10'(index);
    host_req_word  = word;
    host_req_wdata = wdata;
    host_req_wstrb = 8'hFF;
    do @(negedge clk); while (!host_fire);
    host_req_valid = 1'b0;
    while (!host_rsp_valid) @(negedge clk);
    rdata = host_rsp_rdata;
    resp = host_rsp_resp;
    done_cycle = cycle;
  endtask

  // Write a whole shadow entry through the staging register
  task automatic host_write_entry(int port, int index, logic [DATA_W-1:0] value);
    logic [63:0] rdata;
    logic [1:0] resp;
    int done;
    host_access(1'b1, TABLE_SHADOW, port, index, 1'b0, value[63:0], rdata, resp, done);
    if (resp !== `ELD_RESP_OKAY) begin
      $error("word 0 write answered %b", resp);
      errors++;
    end
    host_access(1'b1, TABLE_SHADOW, port, index, 1'b1, {32'h0, value[95:64]}, rdata, resp, done);
    if (resp !== `ELD_RESP_OKAY) begin
      $error("word 1 write answered %b", resp);
      errors++;
    end
    model_data[1-model_active[port]][entry(port, index)]  = value;
    model_state[1-model_active[port]][entry(port, index)] = CLEAN;
  endtask

  // Read both words of an entry and check them against the model
  task automatic host_check_entry(logic [2:0] table_select, int port, int index);
    logic [63:0] rdata[2];
    logic [1:0] resp[2];
    int bank;
    int done;
    bank = (table_select == TABLE_ACTIVE) ? model_active[port] : 1 - model_active[port];
    for (int word = 0; word < 2; word++) begin
      host_access(1'b0, table_select, port, index, word[0], '0, rdata[word], resp[word], done);
      if (model_state[bank][entry(port, index)] == DOUBLE) begin
        expect_event(`ELD_SEV_UE, `ELD_IERR_HOST_READ, bank, port, index, 1'b1);
      end else if (model_state[bank][entry(port, index)] == SINGLE) begin
        expect_event(`ELD_SEV_CE, `ELD_IERR_SINGLE_BIT, bank, port, index, 1'b0);
      end
    end
    if (model_state[bank][entry(port, index)] == DOUBLE) begin
      if (resp[0] !== `ELD_RESP_SLVERR || resp[1] !== `ELD_RESP_SLVERR || rdata[0] !== '0 ||
          rdata[1] !== '0) begin
        $error("bad entry %0d/%0d bank %0d read as %h %h resp %b %b", port, index, bank, rdata[1],
               rdata[0], resp[1], resp[0]);
        errors++;
      end
    end else if (resp[0] !== `ELD_RESP_OKAY || resp[1] !== `ELD_RESP_OKAY ||
                 {rdata[1], rdata[0]} !== {32'h0, model_data[bank][entry(
            port, index
        )]}) begin
      $error("entry %0d/%0d bank %0d read as %h %h resp %b, expected %h", port, index, bank,
             rdata[1], rdata[0], resp[0], model_data[bank][entry(port, index)]);
      errors++;
    end
  endtask

  task automatic commit(int port);
    @(negedge clk);
    commit_apply = 8'(1 << port);
    copy_end_cycle[port] = -1;
    @(negedge clk);
    commit_apply = '0;
    model_active[port] = !model_active[port];
    if (active_bank[port] !== model_active[port] || !copy_busy[port]) begin
      $error("commit of port %0d: active %b busy %b", port, active_bank[port], copy_busy[port]);
      errors++;
    end
    model_copy(port);
  endtask

  task automatic wait_copy(int port);
    while (copy_busy[port]) @(negedge clk);
  endtask

  task automatic wait_dba_idle();
    int saved;
    saved = dba_percent;
    dba_percent = 0;
    repeat (6) @(negedge clk);
    dba_percent = saved;
  endtask

  initial begin
    sla_store_wait = 1'b0;
    sla_store_double = 1'b0;
    sla_store_target = '0;
  end

  initial begin
    logic [63:0] rdata;
    logic [1:0] resp;
    int done;
    logic [DATA_W-1:0] value;
    errors = 0;
    cycle = 0;
    rst = 1'b1;
    dba_percent = 0;
    dba_port_only = -1;
    dba_rd_valid = 1'b0;
    dba_rd_port = '0;
    dba_rd_index = '0;
    commit_apply = '0;
    host_req_valid = 1'b0;
    host_req_write = 1'b0;
    host_req_table = '0;
    host_req_port = '0;
    host_req_index = '0;
    host_req_word = 1'b0;
    host_req_wdata = '0;
    host_req_wstrb = '0;
    scrub_enable = 1'b0;
    scrub_interval = 16'd256;
    inject_arm = 1'b0;
    inject_double = 1'b0;
    inject_pending = 1'b0;
    ev_ready = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      model_active[port]   = 1'b0;
      copy_end_cycle[port] = 0;
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int addr = 0; addr < ENTRIES; addr++) begin
        model_data[bank][addr]  = '0;
        model_state[bank][addr] = CLEAN;
      end
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;
    while (!init_done) @(negedge clk);

    // Fill both shadows and read them back
    $display("table_sla: fill the shadow banks");
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < ALLOCS; index++) begin
        host_write_entry(port, index, random_entry());
      end
    end
    for (int index = 0; index < ALLOCS; index += 7) begin
      host_check_entry(TABLE_SHADOW, 1, index);
      host_check_entry(TABLE_ACTIVE, 1, index);
    end
    check_events("fill");

    // Commit under DBA reads, with a host write waiting for the copy-back
    $display("table_sla: commit with a waiting host write");
    inject(1, 0, 3, 1);
    dba_percent = 70;
    repeat (50) @(negedge clk);
    commit(0);
    value = random_entry();
    host_access(1'b1, TABLE_SHADOW, 0, 11, 1'b0, value[63:0], rdata, resp, done);
    if (copy_end_cycle[0] < 0 || done <= copy_end_cycle[0]) begin
      $error("host write answered at %0d, copy-back ended at %0d", done, copy_end_cycle[0]);
      errors++;
    end
    host_access(1'b1, TABLE_SHADOW, 0, 11, 1'b1, {32'h0, value[95:64]}, rdata, resp, done);
    model_data[1-model_active[0]][entry(0, 11)] = value;
    wait_dba_idle();
    for (int index = 0; index < ALLOCS; index++) begin
      host_check_entry(TABLE_SHADOW, 0, index);
    end
    host_check_entry(TABLE_ACTIVE, 0, 3);
    check_events("commit");

    // A host read of the shadow is served while the copy-back runs
    $display("table_sla: host read during the copy-back");
    dba_port_only = 0;
    dba_percent   = 95;
    commit(0);
    host_check_entry(TABLE_SHADOW, 1, 4);
    if (!copy_busy[0]) begin
      $error("host read was held until the copy-back ended");
      errors++;
    end
    wait_copy(0);
    dba_percent   = 0;
    dba_port_only = -1;
    wait_dba_idle();
    check_events("read during copy");

    // Word 1 alone is a read-modify-write of bits 95 to 64
    $display("table_sla: word 1 read-modify-write");
    host_access(1'b1, TABLE_SHADOW, 1, 20, 1'b1, 64'h0000_0000_0123_4567, rdata, resp, done);
    model_data[1-model_active[1]][entry(1, 20)][95:64] = 32'h0123_4567;
    if (resp !== `ELD_RESP_OKAY) begin
      $error("word 1 read-modify-write answered %b", resp);
      errors++;
    end
    host_check_entry(TABLE_SHADOW, 1, 20);
    check_events("word 1");

    // A staged write repairs an entry that holds a double-bit error
    $display("table_sla: staged write repairs a double-bit error");
    inject(1 - model_active[1], 1, 5, 2);
    host_check_entry(TABLE_SHADOW, 1, 5);
    host_access(1'b1, TABLE_SHADOW, 1, 5, 1'b1, 64'h0000_0000_0000_00AA, rdata, resp, done);
    if (resp !== `ELD_RESP_SLVERR) begin
      $error("word 1 read-modify-write of a bad entry answered %b", resp);
      errors++;
    end
    expect_event(`ELD_SEV_UE, `ELD_IERR_RMW_DROPPED, 1 - model_active[1], 1, 5, 1'b0);
    host_write_entry(1, 5, random_entry());
    host_check_entry(TABLE_SHADOW, 1, 5);
    check_events("staged repair");

    // A double-bit error met by the copy-back stays bad through the next commit
    $display("table_sla: double-bit error in the copy-back source");
    inject(1 - model_active[1], 1, 9, 2);
    commit(1);
    wait_copy(1);
    if (sla_raw_read(1 - model_active[1], entry(1, 9)) !== CODE_W'(3)) begin
      $error("shadow entry holds %h, not the forced pattern", sla_raw_read(1 - model_active[1], entry(
                                                                       1, 9)));
      errors++;
    end
    dba_port_only = 1;
    dba_percent   = 100;
    repeat (300) @(negedge clk);
    commit(1);
    repeat (300) @(negedge clk);
    if (!copy_busy[1]) begin
      $error("copy-back ran in cycles the DBA was reading its bank");
      errors++;
    end
    dba_percent = 50;
    wait_copy(1);
    if (sla_raw_read(1 - model_active[1], entry(1, 9)) !== CODE_W'(3)) begin
      $error("shadow entry holds %h after the second commit", sla_raw_read(1 - model_active[1], entry(
                                                                       1, 9)));
      errors++;
    end
    dba_percent   = 0;
    dba_port_only = -1;
    wait_dba_idle();
    host_check_entry(TABLE_ACTIVE, 1, 9);
    check_events("forced pattern");

    // Fault injection flips the next DBA read only
    $display("table_sla: fault injection");
    dba_port_only = 0;
    for (int kind = 0; kind < 2; kind++) begin
      @(negedge clk);
      inject_arm = 1'b1;
      inject_double = kind[0];
      inject_pending = 1'b1;
      inject_pending_double = kind[0];
      @(negedge clk);
      inject_arm  = 1'b0;
      dba_percent = 100;
      repeat (20) @(negedge clk);
      dba_percent = 0;
      wait_dba_idle();
      check_events("fault injection");
    end

    // Random traffic with commits and host writes
    $display("table_sla: random commits under traffic");
    dba_port_only = -1;
    dba_percent   = 60;
    for (int round = 0; round < 6; round++) begin
      int port;
      port = $urandom_range(NUM_PORTS - 1);
      for (int count = 0; count < 10; count++) begin
        host_write_entry(port, $urandom_range(ALLOCS - 1), random_entry());
      end
      wait_dba_idle();
      commit(port);
      wait_copy(port);
      repeat (40) @(negedge clk);
    end
    dba_percent = 0;
    wait_dba_idle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < ALLOCS; index += 5) begin
        host_check_entry(TABLE_SHADOW, port, index);
        host_check_entry(TABLE_ACTIVE, port, index);
      end
    end
    check_events("random");

    $display("table_sla: finished after %0d cycles", cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
