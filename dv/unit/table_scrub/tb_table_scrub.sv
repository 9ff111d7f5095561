// Table scrubber testbench

`include "eld_defs.vh"

module tb_table_scrub;

  localparam string BENCH = "table_scrub";
  localparam int NUM_PORTS = 2;
  localparam int ONUS = 32;
  localparam int ALLOCS = 64;
  localparam int DATA_W = 32;
  localparam int HAMMING_W = 6;
  localparam int CODE_W = DATA_W + HAMMING_W + 1;
  localparam int ONU_ENTRIES = NUM_PORTS * ONUS;
  localparam int REPORT_ENTRIES = NUM_PORTS * ALLOCS;
  localparam int REPORT_BASE = ONU_ENTRIES;
  localparam int UNITS = ONU_ENTRIES + 2 * REPORT_ENTRIES;
  localparam int HOT = 4;
  localparam logic [2:0] TABLE_REPORT = 3'd2;
  localparam logic [2:0] TABLE_ONU = 3'd4;
  localparam logic [31:0] EQD_MASK = 32'h0003_FFFF;

  // Codeword states
  localparam int CLEAN = 0;
  localparam int SINGLE = 1;
  localparam int DOUBLE = 2;

  // Tables, also the index of each RAM for the scrub monitor
  localparam int ONU = 0;
  localparam int REPORT = 1;

  typedef struct {
    int          table_id;
    logic [1:0]  sev;
    logic [7:0]  ierr;
    logic [63:0] addr;
    bit          covered;
    int          due;
  } event_t;

  typedef struct {
    int          due;
    logic [31:0] data;
    bit          ue;
    bit          read;
  } response_t;

  logic        clk;
  logic        onu_store_wait;
  logic        onu_store_double;
  logic [16:0] onu_store_target;
  logic        onu_store_taken;
  logic        rep_store_wait;
  logic        rep_store_double;
  logic [16:0] rep_store_target;
  logic        rep_store_taken;
  logic        rst;
  logic        scrub_enable;
  logic [15:0] scrub_interval;

  // ONU table ports
  logic        onu_init_done;
  logic        onu_rd_valid;
  logic        onu_rd_ready;
  logic [ 2:0] onu_rd_port;
  logic [ 7:0] onu_rd_onu;
  logic        onu_rsp_valid;
  logic [31:0] onu_rsp_data;
  logic        onu_rsp_ue;
  logic        rmw_valid;
  logic        rmw_ready;
  logic [ 2:0] rmw_port;
  logic [ 7:0] rmw_onu;
  logic [17:0] rmw_eqd;
  logic        rmw_rsp_valid;
  logic        rmw_rsp_dropped;
  logic        onu_host_valid;
  logic        onu_host_ready;
  logic        onu_host_write;
  logic [ 2:0] onu_host_port;
  logic [ 9:0] onu_host_index;
  logic [63:0] onu_host_wdata;
  logic        onu_host_rsp_valid;
  logic [63:0] onu_host_rsp_rdata;
  logic [ 1:0] onu_host_rsp_resp;
  logic        onu_ev_valid;
  logic [ 3:0] onu_ev_record;
  logic [ 1:0] onu_ev_sev;
  logic [ 7:0] onu_ev_ierr;
  logic [63:0] onu_ev_addr;
  logic        onu_ev_covered;
  logic [ 1:0] onu_ev_lost;

  // Report table ports
  logic        rep_init_done;
  logic        rep_rd_valid;
  logic        rep_rd_ready;
  logic [ 2:0] rep_rd_port;
  logic [ 9:0] rep_rd_index;
  logic        rep_rd_slot;
  logic        rep_rsp_valid;
  logic [31:0] rep_rsp_data;
  logic        rep_rsp_ue;
  logic        ing_valid;
  logic        ing_ready;
  logic [ 2:0] ing_port;
  logic [ 9:0] ing_index;
  logic        ing_slot;
  logic [31:0] ing_data;
  logic        rep_host_valid;
  logic        rep_host_ready;
  logic [ 2:0] rep_host_port;
  logic [ 9:0] rep_host_index;
  logic        rep_host_word;
  logic        rep_host_rsp_valid;
  logic [63:0] rep_host_rsp_rdata;
  logic [ 1:0] rep_host_rsp_resp;
  logic        rep_ev_valid;
  logic [ 3:0] rep_ev_record;
  logic [ 1:0] rep_ev_sev;
  logic [ 7:0] rep_ev_ierr;
  logic [63:0] rep_ev_addr;
  logic        rep_ev_covered;
  logic [ 1:0] rep_ev_lost;

  eld_table_onu #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_onu (
      .clk            (clk),
      .rst            (rst),
      .init_done      (onu_init_done),
      .dba_rd_valid   (onu_rd_valid),
      .dba_rd_ready   (onu_rd_ready),
      .dba_rd_port    (onu_rd_port),
      .dba_rd_onu     (onu_rd_onu),
      .dba_rsp_valid  (onu_rsp_valid),
      .dba_rsp_data   (onu_rsp_data),
      .dba_rsp_ue     (onu_rsp_ue),
      .rmw_valid      (rmw_valid),
      .rmw_ready      (rmw_ready),
      .rmw_port       (rmw_port),
      .rmw_onu        (rmw_onu),
      .rmw_eqd        (rmw_eqd),
      .rmw_rsp_valid  (rmw_rsp_valid),
      .rmw_rsp_dropped(rmw_rsp_dropped),
      .host_req_valid (onu_host_valid),
      .host_req_ready (onu_host_ready),
      .host_req_write (onu_host_write),
      .host_req_table (TABLE_ONU),
      .host_req_port  (onu_host_port),
      .host_req_index (onu_host_index),
      .host_req_word  (1'b0),
      .host_req_wdata (onu_host_wdata),
      .host_req_wstrb (8'hFF),
      .host_rsp_valid (onu_host_rsp_valid),
      .host_rsp_rdata (onu_host_rsp_rdata),
      .host_rsp_resp  (onu_host_rsp_resp),
      .scrub_enable   (scrub_enable),
      .scrub_interval (scrub_interval),
      .inject_arm     (1'b0),
      .inject_double  (1'b0),
      .store_wait(onu_store_wait),
      .store_double(onu_store_double),
      .store_target(onu_store_target),
      .store_taken(onu_store_taken),
      .ev_valid       (onu_ev_valid),
      .ev_ready       (1'b1),
      .ev_record      (onu_ev_record),
      .ev_sev         (onu_ev_sev),
      .ev_ierr        (onu_ev_ierr),
      .ev_addr        (onu_ev_addr),
      .ev_covered     (onu_ev_covered),
      .ev_lost        (onu_ev_lost)
  );

  eld_table_report #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_report (
      .clk           (clk),
      .rst           (rst),
      .init_done     (rep_init_done),
      .dba_rd_valid  (rep_rd_valid),
      .dba_rd_ready  (rep_rd_ready),
      .dba_rd_port   (rep_rd_port),
      .dba_rd_index  (rep_rd_index),
      .dba_rd_slot   (rep_rd_slot),
      .dba_rsp_valid (rep_rsp_valid),
      .dba_rsp_data  (rep_rsp_data),
      .dba_rsp_ue    (rep_rsp_ue),
      .ing_wr_valid  (ing_valid),
      .ing_wr_ready  (ing_ready),
      .ing_wr_port   (ing_port),
      .ing_wr_index  (ing_index),
      .ing_wr_slot   (ing_slot),
      .ing_wr_data   (ing_data),
      .host_req_valid(rep_host_valid),
      .host_req_ready(rep_host_ready),
      .host_req_write(1'b0),
      .host_req_table(TABLE_REPORT),
      .host_req_port (rep_host_port),
      .host_req_index(rep_host_index),
      .host_req_word (rep_host_word),
      .host_req_wdata(64'h0),
      .host_req_wstrb(8'h00),
      .host_rsp_valid(rep_host_rsp_valid),
      .host_rsp_rdata(rep_host_rsp_rdata),
      .host_rsp_resp (rep_host_rsp_resp),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .inject_arm    (1'b0),
      .inject_double (1'b0),
      .store_wait(rep_store_wait),
      .store_double(rep_store_double),
      .store_target(rep_store_target),
      .store_taken(rep_store_taken),
      .ev_valid      (rep_ev_valid),
      .ev_ready      (1'b1),
      .ev_record     (rep_ev_record),
      .ev_sev        (rep_ev_sev),
      .ev_ierr       (rep_ev_ierr),
      .ev_addr       (rep_ev_addr),
      .ev_covered    (rep_ev_covered),
      .ev_lost       (rep_ev_lost)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Reference model, one codeword per unit: ONU entries, then report slot 0 and slot 1
  logic      [DATA_W-1:0] model_data       [ UNITS];
  int                     model_state      [ UNITS];
  logic      [CODE_W-1:0] model_bad_code   [ UNITS];
  bit                     scrub_open       [ UNITS];
  int                     position_of      [CODE_W];

  event_t                 events_expected  [     $];
  response_t              onu_rd_expected  [     $];
  response_t              rep_rd_expected  [     $];
  response_t              onu_host_expected[     $];
  response_t              rep_host_expected[     $];

  // Report slots that a DBA read will empty, until settled
  int                     clear_unit       [     $];
  int                     clear_opened     [     $];
  bit                     clear_done       [     $];
  int                     clears_seen;

  // Scrub reads seen per table, as cycle and unit
  int                     visit_cycle      [     2] [$];
  int                     visit_unit       [     2] [$];

  int                     cycle;
  int                     errors;
  bit                     monitor_on;
  int                     percent_rd;
  int                     percent_host;
  int                     percent_rmw;
  int                     percent_ing;
  int                     percent_plant;
  int                     races            [     2];
  int                     scrub_corrected  [     2];
  int                     scrub_doubles    [     2];

  // Stored error injection per table: the target unit, its state and origin
  int                     percent_store;
  int                     store_unit       [     2];
  int                     store_state      [     2];
  int                     store_takes      [     2];
  bit                     stored_origin    [ UNITS];
  int                     stored_races;

  // Outstanding drift update
  bit                     rmw_pending;
  int                     rmw_pending_unit;
  bit                     rmw_pending_drop;
  logic      [DATA_W-1:0] rmw_pending_data;
  int                     rmw_due;

  bit                     onu_host_waiting;
  bit                     rep_host_waiting;
  bit                     onu_rd_fire;
  bit                     rmw_fire;
  bit                     onu_host_fire;
  bit                     rep_rd_fire;
  bit                     ing_fire;
  bit                     rep_host_fire;

  // Reference encoder: Hamming bit j at position 2**j, data bits at the other
  // positions in order, then the overall parity, stored as {check, data}
  task automatic build_positions();
    int index = 0;
    for (int position = 1; position <= DATA_W + HAMMING_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        position_of[index] = position;
        index++;
      end
    end
    for (int j = 0; j < HAMMING_W; j++) position_of[DATA_W+j] = 1 << j;
    position_of[CODE_W-1] = 0;
  endtask

  function automatic logic [CODE_W-1:0] encode(logic [DATA_W-1:0] data);
    logic [CODE_W-1:0] code;
    int sum = 0;
    code = '0;
    code[DATA_W-1:0] = data;
    for (int i = 0; i < DATA_W; i++) if (data[i]) sum ^= position_of[i];
    for (int j = 0; j < HAMMING_W; j++) code[DATA_W+j] = sum[j];
    code[CODE_W-1] = ^code[CODE_W-2:0];
    return code;
  endfunction

  function automatic int table_of(int unit);
    return (unit < REPORT_BASE) ? ONU : REPORT;
  endfunction

  function automatic int onu_unit(logic [2:0] port, logic [7:0] onu);
    return int'(port) * ONUS + int'(onu[4:0]);
  endfunction

  function automatic int report_unit(logic slot, logic [2:0] port, logic [9:0] index);
    return REPORT_BASE + int'(slot) * REPORT_ENTRIES + int'(port) * ALLOCS + int'(index[5:0]);
  endfunction

  // Global index of the entry, as the error record takes it
  function automatic logic [63:0] global_index(int unit);
    int entry;
    if (unit < REPORT_BASE) begin
      return (64'(unit / ONUS) << 8) | 64'(unit % ONUS);
    end
    entry = (unit - REPORT_BASE) % REPORT_ENTRIES;
    return (64'(entry / ALLOCS) << 10) | 64'(entry % ALLOCS);
  endfunction

  `include "eld_tb_report_ram.svh"

  // Stored codeword of a unit, through the behavioural RAM or the macro model
  function automatic logic [CODE_W-1:0] raw_read(int unit);
    int entry;
    if (unit < REPORT_BASE) return u_onu.u_ctrl.u_ram.g_flops.mem[unit];
    entry = (unit - REPORT_BASE) % REPORT_ENTRIES;
    return report_raw_read((unit < REPORT_BASE + REPORT_ENTRIES) ? 0 : 1, entry);
  endfunction

  task automatic raw_flip(int unit, int position);
    int entry;
    if (unit < REPORT_BASE) begin
      u_onu.u_ctrl.u_ram.g_flops.mem[unit][position] = !u_onu.u_ctrl.u_ram.g_flops.mem[unit][position];
      return;
    end
    entry = (unit - REPORT_BASE) % REPORT_ENTRIES;
    report_raw_flip((unit < REPORT_BASE + REPORT_ENTRIES) ? 0 : 1, entry, position);
  endtask

  // Corrupt a clean codeword with one or two flips
  task automatic plant(int unit, int flips);
    int first;
    int second;
    first = $urandom_range(CODE_W - 1);
    raw_flip(unit, first);
    model_state[unit] = SINGLE;
    if (flips == 2) begin
      do second = $urandom_range(CODE_W - 1); while (second == first);
      raw_flip(unit, second);
      model_state[unit] = DOUBLE;
      model_bad_code[unit] = raw_read(unit);
    end
  endtask

  task automatic expect_event(int unit, logic [1:0] sev, logic [7:0] ierr, bit covered);
    event_t item;
    item.table_id = table_of(unit);
    item.sev = sev;
    item.ierr = ierr;
    item.addr = global_index(unit);
    item.covered = covered;
    item.due = cycle + 40;
    events_expected.push_back(item);
  endtask

  // Expect the event of a functional read
  task automatic expect_read_event(int unit, logic [7:0] ue_code, bit covered);
    if (model_state[unit] == SINGLE) begin
      expect_event(unit, `ELD_SEV_CE, `ELD_IERR_SINGLE_BIT, 1'b0);
    end else if (model_state[unit] == DOUBLE) begin
      expect_event(unit, `ELD_SEV_UE, ue_code, covered);
    end
  endtask

  task automatic model_write(int unit, logic [DATA_W-1:0] data);
    if (scrub_open[unit]) begin
      races[table_of(unit)]++;
      if (stored_origin[unit]) stored_races++;
    end
    stored_origin[unit] = 1'b0;
    model_data[unit]  = data;
    model_state[unit] = CLEAN;
    scrub_open[unit]  = 1'b0;
  endtask

  // A DBA read of the report table empties the slot, whatever it holds
  function automatic bit clear_open(int unit);
    foreach (clear_unit[i]) if (clear_unit[i] == unit) return 1'b1;
    return 1'b0;
  endfunction

  task automatic open_clear(int unit);
    clear_unit.push_back(unit);
    clear_opened.push_back(cycle);
    clear_done.push_back(1'b0);
  endtask

  task automatic take_clear(int unit);
    int found;
    found = -1;
    foreach (clear_unit[i]) begin
      if (found < 0 && clear_unit[i] == unit && !clear_done[i]) found = i;
    end
    if (found < 0) begin
      $error("report slot clear of unit %0d that no read asked for, cycle %0d", unit, cycle);
      errors++;
    end else begin
      clear_done[found] = 1'b1;
      clears_seen++;
    end
    model_write(unit, '0);
  endtask

  // Settle the clears whose time has passed
  task automatic settle_clears();
    while (clear_unit.size() != 0 && cycle - clear_opened[0] >= 64) begin
      if (!clear_done[0]) begin
        $error("report slot of unit %0d not emptied after its read", clear_unit[0]);
        errors++;
      end
      void'(clear_unit.pop_front());
      void'(clear_opened.pop_front());
      void'(clear_done.pop_front());
    end
  endtask

  function automatic response_t read_response(int unit);
    response_t item;
    item.due  = cycle + `ELD_TABLE_RD_LATENCY;
    item.data = model_data[unit];
    item.ue   = (model_state[unit] == DOUBLE);
    item.read = 1'b1;
    return item;
  endfunction

  // A scrub read of a single error is open until the codeword holds the
  // corrected data again; a write to the entry closes it as well
  task automatic close_corrected();
    for (int unit = 0; unit < UNITS; unit++) begin
      if (scrub_open[unit] && raw_read(unit) === encode(model_data[unit])) begin
        scrub_open[unit]  = 1'b0;
        model_state[unit] = CLEAN;
        scrub_corrected[table_of(unit)]++;
      end
    end
  endtask

  // A RAM read that no client was given is a scrub read
  task automatic scrub_read(int unit);
    int table_id;
    table_id = table_of(unit);
    visit_cycle[table_id].push_back(cycle);
    visit_unit[table_id].push_back(unit);
    if (!monitor_on) begin
      $error("scrub read of unit %0d while the scrubber is disabled, cycle %0d", unit, cycle);
      errors++;
    end
    if (scrub_open[unit]) begin
      $error("unit %0d scrubbed again before its corrected write-back", unit);
      errors++;
    end
    // A drift update already written back holds fresh data
    if (rmw_pending && rmw_pending_unit == unit && raw_read(
            unit
        ) === encode(
            rmw_pending_data
        )) begin
      return;
    end
    if (model_state[unit] == SINGLE) begin
      expect_event(unit, `ELD_SEV_CE, `ELD_IERR_SINGLE_BIT, 1'b0);
      scrub_open[unit] = 1'b1;
    end else if (model_state[unit] == DOUBLE) begin
      expect_event(unit, `ELD_SEV_UE, `ELD_IERR_DOUBLE_BIT, 1'b0);
      scrub_doubles[table_id]++;
    end
  endtask

  task automatic take_event(int table_id, logic [3:0] record, logic [1:0] sev, logic [7:0] ierr,
                            logic [63:0] addr, logic covered);
    int found;
    if (record !== ((table_id == ONU) ? 4'(`ELD_REC_ONU) : 4'(`ELD_REC_REPORT))) begin
      $error("table %0d event on record %0d", table_id, record);
      errors++;
    end
    found = -1;
    foreach (events_expected[i]) begin
      if (found < 0 && events_expected[i].table_id == table_id && events_expected[i].sev == sev &&
          events_expected[i].ierr == ierr && events_expected[i].addr == addr &&
          events_expected[i].covered == covered) begin
        found = i;
      end
    end
    if (found < 0) begin
      $error("table %0d unexpected event sev %0d ierr %h addr %h covered %b at cycle %0d",
             table_id, sev, ierr, addr, covered, cycle);
      errors++;
    end else begin
      events_expected.delete(found);
    end
  endtask

  task automatic check_response(string name, ref response_t queue[$], input logic valid,
                                input logic [31:0] data, input logic ue, input bit strict_due);
    if (valid) begin
      if (queue.size() == 0 || (strict_due && queue[0].due != cycle)) begin
        $error("%s: unexpected response at cycle %0d", name, cycle);
        errors++;
      end else begin
        if (ue !== queue[0].ue || (!queue[0].ue && queue[0].read && data !== queue[0].data)) begin
          $error("%s: response %h ue %b, expected %h ue %b at cycle %0d", name, data, ue,
                 queue[0].data, queue[0].ue, cycle);
          errors++;
        end
        void'(queue.pop_front());
      end
    end else if (queue.size() != 0 && queue[0].due <= cycle - (strict_due ? 0 : 8)) begin
      $error("%s: response missing at cycle %0d", name, cycle);
      errors++;
      void'(queue.pop_front());
    end
  endtask

  // Score every edge: the RAM state first, then responses, then new requests
  always @(posedge clk) begin
    if (!rst && onu_init_done && rep_init_done) begin
      close_corrected();
      if (onu_store_taken) begin
        if (!onu_store_wait) begin
          $error("ONU stored error taken with no wait at cycle %0d", cycle);
          errors++;
        end
        onu_store_wait <= 1'b0;
        store_taken(ONU);
      end
      if (rep_store_taken) begin
        if (!rep_store_wait) begin
          $error("report stored error taken with no wait at cycle %0d", cycle);
          errors++;
        end
        rep_store_wait <= 1'b0;
        store_taken(REPORT);
      end

      // The scrubber takes only cycles that no client is offered
      if (!onu_rd_ready) begin
        $error("ONU DBA read refused at cycle %0d", cycle);
        errors++;
      end
      if (rmw_valid && !onu_rd_valid && !rmw_pending && !rmw_ready) begin
        $error("drift update refused in a free cycle %0d", cycle);
        errors++;
      end
      if (onu_host_valid && !onu_host_waiting && !onu_rd_valid && !rmw_valid && !rmw_pending &&
          !onu_host_ready) begin
        $error("ONU host request refused in a free cycle %0d", cycle);
        errors++;
      end
      if (!ing_ready) begin
        $error("ingest write refused at cycle %0d", cycle);
        errors++;
      end
      // A DBA read also waits for room among the open clears and for a clear's write
      if (rep_rd_valid && (rep_rd_ready !== !((ing_valid && ing_slot == rep_rd_slot) ||
                                              !u_report.u_slots.clear_room ||
                                              (u_report.u_slots.clear_wb_valid && u_report.u_slots.head_slot == rep_rd_slot)))) begin
        $error("report DBA read ready %b at cycle %0d", rep_rd_ready, cycle);
        errors++;
      end
      if (rep_host_valid && !rep_host_waiting &&
          (rep_host_ready !== !((ing_valid && ing_slot == rep_host_word) ||
                                (u_report.u_slots.clear_wb_valid && u_report.u_slots.head_slot == rep_host_word) ||
                                (rep_rd_valid && u_report.u_slots.clear_room && rep_rd_slot == rep_host_word)))) begin
        $error("report host ready %b at cycle %0d", rep_host_ready, cycle);
        errors++;
      end

      // Responses
      check_response("ONU DBA", onu_rd_expected, onu_rsp_valid, onu_rsp_data, onu_rsp_ue, 1'b1);
      check_response("report DBA", rep_rd_expected, rep_rsp_valid, rep_rsp_data, rep_rsp_ue, 1'b1);
      if (onu_host_rsp_valid) begin
        if (onu_host_expected.size() != 0 && onu_host_expected[0].read && !onu_host_expected[0].ue &&
            onu_host_rsp_rdata[63:32] !== '0) begin
          $error("ONU host read upper word %h", onu_host_rsp_rdata[63:32]);
          errors++;
        end
        onu_host_waiting = 1'b0;
      end
      check_response("ONU host", onu_host_expected, onu_host_rsp_valid, onu_host_rsp_rdata[31:0],
                     onu_host_rsp_resp == `ELD_RESP_SLVERR, 1'b0);
      if (onu_host_rsp_valid && onu_host_rsp_resp != `ELD_RESP_OKAY &&
          onu_host_rsp_resp != `ELD_RESP_SLVERR) begin
        $error("ONU host response %b", onu_host_rsp_resp);
        errors++;
      end
      if (onu_host_rsp_valid && onu_host_rsp_resp == `ELD_RESP_SLVERR && onu_host_rsp_rdata !== '0) begin
        $error("ONU host SLVERR with data %h", onu_host_rsp_rdata);
        errors++;
      end
      if (rep_host_rsp_valid) begin
        rep_host_waiting = 1'b0;
        if (rep_host_rsp_resp == `ELD_RESP_SLVERR && rep_host_rsp_rdata !== '0) begin
          $error("report host SLVERR with data %h", rep_host_rsp_rdata);
          errors++;
        end
        if (rep_host_rsp_resp == `ELD_RESP_OKAY && rep_host_rsp_rdata[63:32] !== '0) begin
          $error("report host read upper word %h", rep_host_rsp_rdata[63:32]);
          errors++;
        end
      end
      check_response("report host", rep_host_expected, rep_host_rsp_valid, rep_host_rsp_rdata[31:0],
                     rep_host_rsp_resp == `ELD_RESP_SLVERR, 1'b0);

      if (rmw_rsp_valid) begin
        if (!rmw_pending) begin
          $error("unexpected drift response at cycle %0d", cycle);
          errors++;
        end else begin
          if (rmw_rsp_dropped !== rmw_pending_drop) begin
            $error("drift update dropped %b, expected %b", rmw_rsp_dropped, rmw_pending_drop);
            errors++;
          end
          if (!rmw_pending_drop) begin
            model_write(rmw_pending_unit, rmw_pending_data);
          end
          rmw_pending = 1'b0;
        end
      end else if (rmw_pending && cycle > rmw_due) begin
        $error("drift response missing at cycle %0d", cycle);
        errors++;
        rmw_pending = 1'b0;
      end

      // Scrub reads, seen at the RAM ports against the client grants
      if (u_onu.u_ctrl.u_ram.en && !u_onu.u_ctrl.u_ram.we &&
          !(onu_rd_valid && onu_rd_ready) && !(rmw_valid && rmw_ready) &&
          !(onu_host_valid && onu_host_ready)) begin
        scrub_read(int'(u_onu.u_ctrl.u_ram.addr));
      end
      if (u_report.u_slots.g_slot[0].u_ctrl.u_ram.en && !u_report.u_slots.g_slot[0].u_ctrl.u_ram.we &&
          !(rep_rd_valid && rep_rd_ready && rep_rd_slot == 1'b0) &&
          !(rep_host_valid && rep_host_ready && rep_host_word == 1'b0)) begin
        scrub_read(REPORT_BASE + int'(u_report.u_slots.g_slot[0].u_ctrl.u_ram.addr));
      end
      if (u_report.u_slots.g_slot[1].u_ctrl.u_ram.en && !u_report.u_slots.g_slot[1].u_ctrl.u_ram.we &&
          !(rep_rd_valid && rep_rd_ready && rep_rd_slot == 1'b1) &&
          !(rep_host_valid && rep_host_ready && rep_host_word == 1'b1)) begin
        scrub_read(REPORT_BASE + REPORT_ENTRIES + int'(u_report.u_slots.g_slot[1].u_ctrl.u_ram.addr));
      end

      // Accepted requests, reads before writes of the same cycle do not mix
      if (onu_rd_valid && onu_rd_ready) begin
        int unit;
        unit = onu_unit(onu_rd_port, onu_rd_onu);
        onu_rd_expected.push_back(read_response(unit));
        expect_read_event(unit, `ELD_IERR_DOUBLE_BIT, 1'b0);
      end
      if (rmw_valid && rmw_ready) begin
        int unit;
        unit = onu_unit(rmw_port, rmw_onu);
        rmw_pending = 1'b1;
        rmw_pending_unit = unit;
        rmw_pending_drop = (model_state[unit] == DOUBLE);
        rmw_pending_data = (model_data[unit] & ~EQD_MASK) | {14'h0, rmw_eqd};
        rmw_due = cycle + 400;
        expect_read_event(unit, `ELD_IERR_RMW_DROPPED, 1'b0);
      end
      if (onu_host_valid && onu_host_ready) begin
        int unit;
        response_t item;
        unit = onu_unit(onu_host_port, onu_host_index[7:0]);
        onu_host_waiting = 1'b1;
        if (onu_host_write) begin
          item.due  = cycle + `ELD_TABLE_RD_LATENCY;
          item.ue   = 1'b0;
          item.read = 1'b0;
          item.data = '0;
          model_write(unit, onu_host_wdata[31:0]);
        end else begin
          item = read_response(unit);
          expect_read_event(unit, `ELD_IERR_HOST_READ, 1'b1);
        end
        onu_host_expected.push_back(item);
      end
      if (ing_valid && ing_ready) begin
        model_write(report_unit(ing_slot, ing_port, ing_index), ing_data);
      end
      if (u_report.u_slots.clear_wb_fire) begin
        take_clear(REPORT_BASE + int'(u_report.u_slots.head_slot) * REPORT_ENTRIES +
                   int'(u_report.u_slots.clear_addr_reg[u_report.u_slots.clear_head_reg]));
      end
      settle_clears();
      if (rep_rd_valid && rep_rd_ready) begin
        int unit;
        unit = report_unit(rep_rd_slot, rep_rd_port, rep_rd_index);
        rep_rd_expected.push_back(read_response(unit));
        expect_read_event(unit, `ELD_IERR_DOUBLE_BIT, 1'b0);
        open_clear(unit);
      end
      if (rep_host_valid && rep_host_ready) begin
        int unit;
        unit = report_unit(rep_host_word, rep_host_port, rep_host_index);
        rep_host_expected.push_back(read_response(unit));
        expect_read_event(unit, `ELD_IERR_HOST_READ, 1'b1);
        rep_host_waiting = 1'b1;
      end

      // Events
      if (onu_ev_valid) begin
        take_event(ONU, onu_ev_record, onu_ev_sev, onu_ev_ierr, onu_ev_addr, onu_ev_covered);
      end
      if (rep_ev_valid) begin
        take_event(REPORT, rep_ev_record, rep_ev_sev, rep_ev_ierr, rep_ev_addr, rep_ev_covered);
      end
      if (onu_ev_lost != 0 || rep_ev_lost != 0) begin
        $error("event lost at cycle %0d", cycle);
        errors++;
      end
      foreach (events_expected[i]) begin
        if (events_expected[i].due == cycle) begin
          $error("table %0d event sev %0d ierr %h addr %h never came", events_expected[i].table_id,
                 events_expected[i].sev, events_expected[i].ierr, events_expected[i].addr);
          errors++;
        end
      end
      cycle = cycle + 1;
    end
    onu_rd_fire   <= onu_rd_valid && onu_rd_ready;
    rmw_fire      <= rmw_valid && rmw_ready;
    onu_host_fire <= onu_host_valid && onu_host_ready;
    rep_rd_fire   <= rep_rd_valid && rep_rd_ready;
    ing_fire      <= ing_valid && ing_ready;
    rep_host_fire <= rep_host_valid && rep_host_ready;
  end

  // Stand in for the error records: arm a stored error on a unit, and end
  // the wait with the table's taken pulse
  task automatic arm_store(int unit, bit double);
    int entry;
    int table_id;
    table_id = table_of(unit);
    store_unit[table_id] = unit;
    store_state[table_id] = double ? DOUBLE : SINGLE;
    if (table_id == ONU) begin
      onu_store_target = 17'(global_index(unit));
      onu_store_double = double;
      onu_store_wait = 1'b1;
    end else begin
      entry = unit - REPORT_BASE;
      rep_store_target = {1'(entry / REPORT_ENTRIES), 16'(global_index(unit))};
      rep_store_double = double;
      rep_store_wait = 1'b1;
    end
  endtask

  function automatic bit store_waiting(int unit);
    return (unit < REPORT_BASE) ? (onu_store_wait && store_unit[ONU] == unit) :
        (rep_store_wait && store_unit[REPORT] == unit);
  endfunction

  // The write that took it is in the model already; the entry now holds the
  // written data with data bit 0, or bits 0 and 1, flipped
  task automatic store_taken(int table_id);
    int unit;
    unit = store_unit[table_id];
    store_takes[table_id]++;
    if (scrub_open[unit]) begin
      $error("stored error taken by unit %0d with a scrub open", unit);
      errors++;
    end
    model_state[unit] = store_state[table_id];
    model_bad_code[unit] = encode(model_data[unit]) ^ CODE_W'(2'b11);
    stored_origin[unit] = 1'b1;
  endtask

  // Pick an ONU unit or a report entry, often a hot one
  function automatic int pick_entry(int entries);
    return ($urandom_range(99) < 50) ? $urandom_range(HOT - 1) : $urandom_range(entries - 1);
  endfunction

  // A unit that a request or a write-back may still touch
  function automatic bit busy_unit(int unit);
    if (scrub_open[unit] || clear_open(unit)) return 1'b1;
    if (store_waiting(unit)) return 1'b1;
    if (rmw_pending && rmw_pending_unit == unit) return 1'b1;
    if (unit < REPORT_BASE) begin
      return (onu_rd_valid && onu_unit(onu_rd_port, onu_rd_onu) == unit) ||
          (rmw_valid && onu_unit(rmw_port, rmw_onu) == unit) ||
          (onu_host_valid && onu_unit(onu_host_port, onu_host_index[7:0]) == unit);
    end
    return (ing_valid && report_unit(
        ing_slot, ing_port, ing_index
    ) == unit) || (rep_rd_valid && report_unit(
        rep_rd_slot, rep_rd_port, rep_rd_index
    ) == unit) || (rep_host_valid && report_unit(
        rep_host_word, rep_host_port, rep_host_index
    ) == unit);
  endfunction

  task automatic drive(int cycles);
    repeat (cycles) begin
      @(negedge clk);

      // ONU table: DBA reads, drift updates and host accesses
      if (!onu_rd_valid || onu_rd_fire) begin
        int entry;
        entry = pick_entry(ONU_ENTRIES);
        onu_rd_valid = 1'b0;
        onu_rd_port = 3'(entry / ONUS);
        onu_rd_onu = 8'(entry % ONUS);
        if ($urandom_range(99) < percent_rd && !(rmw_pending && rmw_pending_unit == entry)) begin
          onu_rd_valid = 1'b1;
        end
      end
      if (!rmw_valid || rmw_fire) begin
        int entry;
        entry = pick_entry(ONU_ENTRIES);
        rmw_valid = 1'b0;
        rmw_port = 3'(entry / ONUS);
        rmw_onu = 8'(entry % ONUS);
        rmw_eqd = 18'($urandom());
        if (!rmw_pending && !rmw_fire && !store_waiting(entry) && $urandom_range(
                99
            ) < percent_rmw && !(onu_rd_valid && onu_unit(
                onu_rd_port, onu_rd_onu
            ) == entry) && !(onu_host_valid && onu_unit(
                onu_host_port, onu_host_index[7:0]
            ) == entry)) begin
          rmw_valid = 1'b1;
        end
      end
      if (!onu_host_valid || onu_host_fire) begin
        int entry;
        entry = pick_entry(ONU_ENTRIES);
        onu_host_valid = 1'b0;
        onu_host_port = 3'(entry / ONUS);
        onu_host_index = 10'(entry % ONUS);
        onu_host_write = ($urandom_range(1) == 1);
        onu_host_wdata = {$urandom(), $urandom()};
        if (!onu_host_waiting && !onu_host_fire && $urandom_range(
                99
            ) < percent_host && !(rmw_pending && rmw_pending_unit == entry) &&
                !(rmw_valid && onu_unit(
                rmw_port, rmw_onu
            ) == entry)) begin
          onu_host_valid = 1'b1;
        end
      end

      // Report table: ingest writes, DBA reads and host reads
      if (!ing_valid || ing_fire) begin
        int entry;
        entry = pick_entry(REPORT_ENTRIES);
        ing_port = 3'(entry / ALLOCS);
        ing_index = 10'(entry % ALLOCS);
        ing_slot = 1'($urandom_range(1));
        ing_data = $urandom();
        ing_valid = ($urandom_range(99) < percent_ing) &&
            !clear_open(report_unit(ing_slot, ing_port, ing_index));
      end
      if (!rep_rd_valid || rep_rd_fire) begin
        int entry;
        entry = pick_entry(REPORT_ENTRIES);
        rep_rd_port = 3'(entry / ALLOCS);
        rep_rd_index = 10'(entry % ALLOCS);
        rep_rd_slot = 1'($urandom_range(1));
        rep_rd_valid = ($urandom_range(99) < percent_rd) &&
            !clear_open(report_unit(rep_rd_slot, rep_rd_port, rep_rd_index));
      end
      if (!rep_host_valid || rep_host_fire) begin
        int entry;
        entry = pick_entry(REPORT_ENTRIES);
        rep_host_port = 3'(entry / ALLOCS);
        rep_host_index = 10'(entry % ALLOCS);
        rep_host_word = 1'($urandom_range(1));
        rep_host_valid = !rep_host_waiting && !rep_host_fire && ($urandom_range(99) < percent_host) &&
            !clear_open(report_unit(rep_host_word, rep_host_port, rep_host_index));
      end

      // Arm a stored error on an idle clean codeword now and then
      if (percent_store != 0 && $urandom_range(99) < percent_store) begin
        int unit;
        unit = ($urandom_range(1) == 0) ? pick_entry(ONU_ENTRIES) :
            REPORT_BASE + int'($urandom_range(1)) * REPORT_ENTRIES + pick_entry(REPORT_ENTRIES);
        if (!((unit < REPORT_BASE) ? onu_store_wait : rep_store_wait) &&
            model_state[unit] == CLEAN && !busy_unit(unit) &&
            !(rmw_valid && onu_unit(rmw_port, rmw_onu) == unit)) begin
          arm_store(unit, $urandom_range(3) == 0);
        end
      end

      // Corrupt an idle clean codeword now and then, mostly a hot one
      if ($urandom_range(99) < percent_plant) begin
        int unit;
        case ($urandom_range(
            2
        ))
          0: unit = pick_entry(ONU_ENTRIES);
          1: unit = REPORT_BASE + pick_entry(REPORT_ENTRIES);
          default: unit = REPORT_BASE + REPORT_ENTRIES + pick_entry(REPORT_ENTRIES);
        endcase
        if (model_state[unit] == CLEAN && !busy_unit(unit)) begin
          plant(unit, ($urandom_range(3) == 0) ? 2 : 1);
        end
      end
    end
  endtask

  task automatic set_load(int rd, int host, int rmw, int ing, int plant_rate);
    percent_rd = rd;
    percent_host = host;
    percent_rmw = rmw;
    percent_ing = ing;
    percent_plant = plant_rate;
  endtask

  task automatic quiesce();
    set_load(0, 0, 0, 0, 0);
    drive(1);
    while (onu_rd_valid || rmw_valid || onu_host_valid || ing_valid || rep_rd_valid ||
           rep_host_valid || rmw_pending || onu_host_waiting || rep_host_waiting ||
           clear_unit.size() != 0) begin
      drive(1);
    end
    drive(16);
  endtask

  // Stop the scrubber and let its last read and write-back finish
  task automatic stop_scrub();
    @(negedge clk);
    scrub_enable = 1'b0;
    drive(16);
    monitor_on = 1'b0;
    drive(48);
  endtask

  // Compare every stored codeword with the model
  task automatic check_ram(string step);
    for (int unit = 0; unit < UNITS; unit++) begin
      logic [CODE_W-1:0] good;
      logic [CODE_W-1:0] seen;
      good = encode(model_data[unit]);
      seen = raw_read(unit);
      if (scrub_open[unit]) begin
        $error("%s: unit %0d never got its corrected write-back", step, unit);
        errors++;
      end
      case (model_state[unit])
        CLEAN: begin
          if (seen !== good) begin
            $error("%s: unit %0d holds %h, expected %h", step, unit, seen, good);
            errors++;
          end
        end
        SINGLE: begin
          if ($countones(seen ^ good) != 1) begin
            $error("%s: unit %0d holds %h, expected one flip of %h", step, unit, seen, good);
            errors++;
          end
        end
        default: begin
          if (seen !== model_bad_code[unit]) begin
            $error("%s: double-error unit %0d holds %h, left as %h", step, unit, seen,
                   model_bad_code[unit]);
            errors++;
          end
        end
      endcase
    end
    if (events_expected.size() != 0) begin
      $error("%s: %0d expected events outstanding", step, events_expected.size());
      errors++;
      events_expected.delete();
    end
  endtask

  // Rewrite every entry with fresh data through the hardware writers and the host
  task automatic rewrite_all();
    @(negedge clk);
    for (int entry = 0; entry < ONU_ENTRIES; entry++) begin
      onu_host_valid = 1'b1;
      onu_host_write = 1'b1;
      onu_host_port  = 3'(entry / ONUS);
      onu_host_index = 10'(entry % ONUS);
      onu_host_wdata = {$urandom(), $urandom()};
      do @(negedge clk); while (!onu_host_fire);
      onu_host_valid = 1'b0;
      while (onu_host_waiting) @(negedge clk);
    end
    for (int slot = 0; slot < 2; slot++) begin
      for (int entry = 0; entry < REPORT_ENTRIES; entry++) begin
        ing_valid = 1'b1;
        ing_slot  = 1'(slot);
        ing_port  = 3'(entry / ALLOCS);
        ing_index = 10'(entry % ALLOCS);
        ing_data  = $urandom();
        do @(negedge clk); while (!ing_fire);
      end
    end
    ing_valid = 1'b0;
    quiesce();
  endtask

  // Check the pacing of the scrub reads of an idle table
  `include "eld_tb_scrub_visits.svh"

  // Idle walk: plant errors, enable and check the pacing, repair and reporting
  task automatic idle_walk(int interval, string step, bit plant_all = 1'b1);
    int enable_cycle;
    int singles;
    int doubles;
    int codewords[2];
    codewords[ONU] = ONU_ENTRIES;
    codewords[REPORT] = 2 * REPORT_ENTRIES;
    singles = 0;
    doubles = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      if (plant_all && model_state[unit] == CLEAN) begin
        plant(unit, ($urandom_range(7) == 0) ? 2 : 1);
      end
      if (model_state[unit] == SINGLE) singles++;
      if (model_state[unit] == DOUBLE) doubles++;
    end
    $display("table_scrub: %s: %0d single and %0d double errors, interval %0d", step, singles,
             doubles, interval);
    for (int t = 0; t < 2; t++) begin
      visit_cycle[t].delete();
      visit_unit[t].delete();
      scrub_corrected[t] = 0;
      scrub_doubles[t]   = 0;
    end
    @(negedge clk);
    scrub_interval = 16'(interval);
    scrub_enable = 1'b1;
    monitor_on = 1'b1;
    enable_cycle = cycle;
    // The report table has twice as many codewords, so it sets the time
    drive(codewords[REPORT] * interval + 4 * interval);
    stop_scrub();
    check_visits(ONU, codewords[ONU], interval, enable_cycle, step);
    check_visits(REPORT, codewords[REPORT], interval, enable_cycle, step);
    // Every single error was met and corrected, every double left and reported
    for (int unit = 0; unit < UNITS; unit++) begin
      if (model_state[unit] == SINGLE) begin
        $error("%s: unit %0d still holds its single error after a whole walk", step, unit);
        errors++;
      end
    end
    check_ram(step);
    $display("table_scrub: %s: corrected %0d and %0d, doubles reported %0d and %0d times", step,
             scrub_corrected[ONU], scrub_corrected[REPORT], scrub_doubles[ONU],
             scrub_doubles[REPORT]);
    if (scrub_corrected[ONU] + scrub_corrected[REPORT] != singles) begin
      $error("%s: %0d corrections for %0d single errors", step,
             scrub_corrected[ONU] + scrub_corrected[REPORT], singles);
      errors++;
    end
    if (scrub_doubles[ONU] + scrub_doubles[REPORT] < doubles) begin
      $error("%s: %0d double-error reports for %0d double errors", step,
             scrub_doubles[ONU] + scrub_doubles[REPORT], doubles);
      errors++;
    end
  endtask

  // One write of a unit: a host write of an ONU entry or an ingest write of a report slot
  task automatic write_unit(int unit);
    int entry;
    if (unit < REPORT_BASE) begin
      onu_host_valid = 1'b1;
      onu_host_write = 1'b1;
      onu_host_port  = 3'(unit / ONUS);
      onu_host_index = 10'(unit % ONUS);
      onu_host_wdata = {$urandom(), $urandom()};
      do @(negedge clk); while (!onu_host_fire);
      onu_host_valid = 1'b0;
      while (onu_host_waiting) @(negedge clk);
    end else begin
      entry = (unit - REPORT_BASE) % REPORT_ENTRIES;
      ing_valid = 1'b1;
      ing_slot  = 1'((unit - REPORT_BASE) / REPORT_ENTRIES);
      ing_port  = 3'(entry / ALLOCS);
      ing_index = 10'(entry % ALLOCS);
      ing_data  = $urandom();
      do @(negedge clk); while (!ing_fire);
      ing_valid = 1'b0;
    end
  endtask

  // A write that meets the scrub of a stored single cancels its write-back,
  // so the entry then holds the new write, clean
  task automatic stored_race();
    int units[3];
    int races_before;
    units[0] = 5;
    units[1] = REPORT_BASE + 7;
    units[2] = REPORT_BASE + REPORT_ENTRIES + 9;
    races_before = stored_races;
    $display("table_scrub: writes against the scrub of stored singles");
    scrub_interval = 16'd5;
    foreach (units[i]) begin
      @(negedge clk);
      arm_store(units[i], 1'b0);
      repeat (4) @(negedge clk);
      write_unit(units[i]);
      repeat (3) @(negedge clk);
      if (model_state[units[i]] != SINGLE) begin
        $error("unit %0d holds no stored single", units[i]);
        errors++;
      end
    end
    @(negedge clk);
    scrub_enable = 1'b1;
    monitor_on = 1'b1;
    foreach (units[i]) begin
      int waited;
      waited = 0;
      while (!scrub_open[units[i]] && waited < 4 * UNITS * 5) begin
        @(negedge clk);
        waited++;
      end
      write_unit(units[i]);
    end
    stop_scrub();
    check_ram("writes against stored-error scrubs");
    if (stored_races - races_before != 3) begin
      $error("%0d writes met the scrub of a stored single, expected 3", stored_races - races_before);
      errors++;
    end
  endtask

  // Store errors through the table writers only: each host write of an ONU
  // entry and each ingest write of a report slot in the list takes an armed
  // injection, and a walk then repairs the singles and reports the doubles
  task automatic stored_walk(int interval, string step);
    int count;
    count = 0;
    // Reload the disabled scrubber's count with this interval
    scrub_interval = 16'(interval);
    for (int unit = 0; unit < UNITS; unit += 3) begin
      int entry;
      @(negedge clk);
      arm_store(unit, (unit % 4) == 0);
      // A write right at the start of the wait may miss it
      repeat (4) @(negedge clk);
      write_unit(unit);
      repeat (3) @(negedge clk);
      if (onu_store_wait || rep_store_wait) begin
        $error("%s: the write of unit %0d did not take its stored error", step, unit);
        errors++;
        onu_store_wait = 1'b0;
        rep_store_wait = 1'b0;
      end
      count++;
    end
    $display("table_scrub: %s: %0d stored errors written", step, count);
    check_ram(step);
    idle_walk(interval, step, 1'b0);
  endtask

  initial begin
    onu_store_wait = 1'b0;
    onu_store_double = 1'b0;
    onu_store_target = '0;
    rep_store_wait = 1'b0;
    rep_store_double = 1'b0;
    rep_store_target = '0;
    percent_store = 0;
    stored_races = 0;
    store_unit[ONU] = -1;
    store_unit[REPORT] = -1;
    store_takes[ONU] = 0;
    store_takes[REPORT] = 0;
    for (int unit = 0; unit < UNITS; unit++) stored_origin[unit] = 1'b0;
  end

  initial begin
    errors = 0;
    clears_seen = 0;
    cycle = 0;
    monitor_on = 1'b0;
    rmw_pending = 1'b0;
    onu_host_waiting = 1'b0;
    rep_host_waiting = 1'b0;
    races[ONU] = 0;
    races[REPORT] = 0;
    build_positions();
    rst = 1'b1;
    scrub_enable = 1'b1;
    scrub_interval = 16'd5;
    {onu_rd_valid, rmw_valid, onu_host_valid, ing_valid, rep_rd_valid, rep_host_valid} = '0;
    onu_rd_port = '0;
    onu_rd_onu = '0;
    rmw_port = '0;
    rmw_onu = '0;
    rmw_eqd = '0;
    onu_host_write = 1'b0;
    onu_host_port = '0;
    onu_host_index = '0;
    onu_host_wdata = '0;
    rep_rd_port = '0;
    rep_rd_index = '0;
    rep_rd_slot = 1'b0;
    ing_port = '0;
    ing_index = '0;
    ing_slot = 1'b0;
    ing_data = '0;
    rep_host_port = '0;
    rep_host_index = '0;
    rep_host_word = 1'b0;
    set_load(0, 0, 0, 0, 0);
    for (int unit = 0; unit < UNITS; unit++) begin
      model_data[unit]  = '0;
      model_state[unit] = CLEAN;
      scrub_open[unit]  = 1'b0;
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Initialization first, with the scrubber enabled from reset
    $display("table_scrub: initialization with the scrubber enabled");
    monitor_on = 1'b1;
    while (!onu_init_done || !rep_init_done) @(negedge clk);
    drive(64);
    stop_scrub();
    check_ram("initialization");
    for (int t = 0; t < 2; t++) begin
      $display("table_scrub: table %0d scrubbed %0d codewords after initialization", t,
               visit_cycle[t].size());
      if (visit_cycle[t].size() == 0) begin
        $error("table %0d was not scrubbed after initialization", t);
        errors++;
      end
      visit_cycle[t].delete();
      visit_unit[t].delete();
    end

    // Nothing is scrubbed while disabled
    $display("table_scrub: scrubber disabled");
    rewrite_all();
    for (int unit = 0; unit < UNITS; unit += 5) plant(unit, (unit % 3 == 0) ? 2 : 1);
    scrub_interval = 16'd5;
    drive(4 * UNITS);
    for (int t = 0; t < 2; t++) begin
      if (visit_cycle[t].size() != 0) begin
        $error("table %0d scrubbed %0d times while disabled", t, visit_cycle[t].size());
        errors++;
      end
    end
    check_ram("disabled");

    // Idle walks at a few intervals
    idle_walk(6, "idle walk, interval 6");
    idle_walk(11, "idle walk, interval 11");

    // Stored errors, made by the writers, then repaired or reported by a walk
    rewrite_all();
    stored_walk(7, "stored errors, interval 7");
    rewrite_all();
    stored_race();

    // Racing traffic, with errors planted mostly into a few hot entries
    // The register block raises every interval to at least 5
    for (int phase = 0; phase < 6; phase++) begin
      int interval;
      interval = (phase == 0) ? 5 : (phase == 1) ? 6 : (phase == 2) ? 8 : (phase == 3) ? 5 :
          (phase == 4) ? 7 : 5;
      rewrite_all();
      @(negedge clk);
      scrub_interval = 16'(interval);
      scrub_enable = 1'b1;
      monitor_on = 1'b1;
      case (phase)
        0: set_load(30, 20, 15, 20, 10);
        1: set_load(60, 30, 20, 40, 15);
        2: set_load(10, 40, 10, 10, 8);
        // Stored errors only, armed often on the hot entries
        5: set_load(30, 40, 10, 40, 0);
        default: set_load(40, 40, 20, 30, 20);
      endcase
      $display("table_scrub: traffic phase %0d, interval %0d", phase, interval);
      percent_store = (phase == 5) ? 60 : 5;
      drive(12000);
      percent_store = 0;
      quiesce();
      // An idle stretch lets the walk reach every planted error
      drive(2 * REPORT_ENTRIES * interval * 4 + 64);
      stop_scrub();
      check_ram($sformatf("traffic phase %0d", phase));
    end
    $display("table_scrub: writes that met an open scrub: ONU %0d, report %0d", races[ONU],
             races[REPORT]);
    if (races[ONU] == 0 || races[REPORT] == 0) begin
      $error("a write never met an open scrub on one table");
      errors++;
    end
    $display("table_scrub: report slots emptied after a DBA read: %0d", clears_seen);
    if (clears_seen == 0) begin
      $error("no DBA read emptied a report slot");
      errors++;
    end
    $display("table_scrub: stored errors taken: ONU %0d, report %0d", store_takes[ONU],
             store_takes[REPORT]);
    $display("table_scrub: writes that met the scrub of a stored error: %0d", stored_races);
    if (store_takes[ONU] == 0 || store_takes[REPORT] == 0) begin
      $error("stored errors not taken on one table");
      errors++;
    end

    // The shortest interval with a given rate, with a write-back on every read
    rewrite_all();
    idle_walk(5, "idle walk, interval 5");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
