// Scrubber testbench for the SLA banks and the DBA state table

`include "eld_defs.vh"

module tb_table_scrub_dba;

  localparam string BENCH = "table_scrub_dba";
  localparam int NUM_PORTS = 2;
  localparam int ALLOCS = 64;
  localparam int ENTRIES = NUM_PORTS * ALLOCS;
  localparam int SLA_W = `ELD_SLA_DATA_W;
  localparam int STATE_W = `ELD_STATE_DATA_W;
  localparam int STATE_CODE_W = STATE_W + `ELD_STATE_CHECK_W;
  localparam int MAX_W = 256;
  localparam int STATE_BASE = 2 * ENTRIES;
  localparam int UNITS = 3 * ENTRIES;
  localparam int HOT = 4;
  localparam logic [2:0] TABLE_SHADOW = 3'd0;
  localparam logic [2:0] TABLE_STATE = 3'd3;
  localparam logic [1:0] OKAY = `ELD_RESP_OKAY;
  localparam logic [1:0] SLVERR = `ELD_RESP_SLVERR;
  localparam logic [1:0] DECERR = `ELD_RESP_DECERR;

  // Events may trail the change of the entry that caused them by this many cycles
  localparam int GRACE = 48;

  // Entry states
  localparam int CLEAN = 0;
  localparam int SINGLE = 1;
  localparam int DOUBLE = 2;

  // Tables
  localparam int SLA = 0;
  localparam int STATE = 1;

  typedef struct {
    int               due;
    logic [MAX_W-1:0] data;
    bit               ue;
  } response_t;

  logic               clk;
  logic               rst;
  logic               scrub_enable;
  logic [       15:0] scrub_interval;

  // SLA table ports
  logic               sla_init_done;
  logic               sla_rd_valid;
  logic               sla_rd_ready;
  logic [        2:0] sla_rd_port;
  logic [        9:0] sla_rd_index;
  logic               sla_rsp_valid;
  logic [  SLA_W-1:0] sla_rsp_data;
  logic               sla_rsp_ue;
  logic [        7:0] commit_apply;
  logic [        7:0] active_bank;
  logic [        7:0] copy_busy;
  logic               sla_host_valid;
  logic               sla_host_ready;
  logic [        2:0] sla_host_port;
  logic [        9:0] sla_host_index;
  logic               sla_host_word;
  logic [       63:0] sla_host_wdata;
  logic               sla_host_rsp_valid;
  logic [       63:0] sla_host_rsp_rdata;
  logic [        1:0] sla_host_rsp_resp;
  logic               sla_ev_valid;
  logic [        3:0] sla_ev_record;
  logic [        1:0] sla_ev_sev;
  logic [        7:0] sla_ev_ierr;
  logic [       63:0] sla_ev_addr;
  logic               sla_ev_covered;
  logic [        1:0] sla_ev_lost;

  // State table ports
  logic               st_init_done;
  logic               st_rd_valid;
  logic               st_rd_ready;
  logic [        2:0] st_rd_port;
  logic [        9:0] st_rd_index;
  logic               st_rsp_valid;
  logic [STATE_W-1:0] st_rsp_data;
  logic               st_rsp_ue;
  logic               st_wr_valid;
  logic               st_store_wait;
  logic               st_store_double;
  logic [       16:0] st_store_target;
  logic               st_store_taken;
  logic               st_wr_ready;
  logic [        2:0] st_wr_port;
  logic [        9:0] st_wr_index;
  logic [STATE_W-1:0] st_wr_data;
  logic               st_host_valid;
  logic               st_host_write;
  logic [        2:0] st_host_port;
  logic [        9:0] st_host_index;
  logic               st_host_word;
  logic               st_host_high;
  logic [       63:0] st_host_wdata;
  logic               st_host_rsp_valid;
  logic [       63:0] st_host_rsp_rdata;
  logic [        1:0] st_host_rsp_resp;
  logic               st_host_ready;
  logic               st_ev_valid;
  logic [        3:0] st_ev_record;
  logic [        1:0] st_ev_sev;
  logic [        7:0] st_ev_ierr;
  logic [       63:0] st_ev_addr;
  logic               st_ev_covered;
  logic [        1:0] st_ev_lost;

  eld_table_sla #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (32),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_sla (
      .clk           (clk),
      .rst           (rst),
      .init_done     (sla_init_done),
      .dba_rd_valid  (sla_rd_valid),
      .dba_rd_ready  (sla_rd_ready),
      .dba_rd_port   (sla_rd_port),
      .dba_rd_index  (sla_rd_index),
      .dba_rsp_valid (sla_rsp_valid),
      .dba_rsp_data  (sla_rsp_data),
      .dba_rsp_ue    (sla_rsp_ue),
      .commit_apply  (commit_apply),
      .active_bank   (active_bank),
      .copy_busy     (copy_busy),
      .host_req_valid(sla_host_valid),
      .host_req_ready(sla_host_ready),
      .host_req_write(1'b1),
      .host_req_table(TABLE_SHADOW),
      .host_req_port (sla_host_port),
      .host_req_index(sla_host_index),
      .host_req_word (sla_host_word),
      .host_req_wdata(sla_host_wdata),
      .host_req_wstrb(8'hFF),
      .host_rsp_valid(sla_host_rsp_valid),
      .host_rsp_rdata(sla_host_rsp_rdata),
      .host_rsp_resp (sla_host_rsp_resp),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .inject_arm    (1'b0),
      .inject_double (1'b0),
      .store_wait(1'b0),
      .store_double(1'b0),
      .store_target(17'd0),
      .store_taken(),
      .ev_valid      (sla_ev_valid),
      .ev_ready      (1'b1),
      .ev_record     (sla_ev_record),
      .ev_sev        (sla_ev_sev),
      .ev_ierr       (sla_ev_ierr),
      .ev_addr       (sla_ev_addr),
      .ev_covered    (sla_ev_covered),
      .ev_lost       (sla_ev_lost)
  );

  eld_table_state #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (32),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_state (
      .clk           (clk),
      .rst           (rst),
      .init_done     (st_init_done),
      .dba_rd_valid  (st_rd_valid),
      .dba_rd_ready  (st_rd_ready),
      .dba_rd_port   (st_rd_port),
      .dba_rd_index  (st_rd_index),
      .dba_rsp_valid (st_rsp_valid),
      .dba_rsp_data  (st_rsp_data),
      .dba_rsp_ue    (st_rsp_ue),
      .dba_wr_valid  (st_wr_valid),
      .dba_wr_ready  (st_wr_ready),
      .dba_wr_port   (st_wr_port),
      .dba_wr_index  (st_wr_index),
      .dba_wr_data   (st_wr_data),
      .host_req_valid(st_host_valid),
      .host_req_ready(st_host_ready),
      .host_req_write(st_host_write),
      .host_req_table(TABLE_STATE),
      .host_req_port (st_host_port),
      .host_req_index(st_host_index),
      .host_req_word (st_host_word),
      .host_req_high (st_host_high),
      .host_req_wdata(st_host_wdata),
      .host_req_wstrb(8'hFF),
      .host_rsp_valid(st_host_rsp_valid),
      .host_rsp_rdata(st_host_rsp_rdata),
      .host_rsp_resp (st_host_rsp_resp),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .inject_arm    (1'b0),
      .inject_double (1'b0),
      .store_wait(st_store_wait),
      .store_double(st_store_double),
      .store_target(st_store_target),
      .store_taken(st_store_taken),
      .ev_valid      (st_ev_valid),
      .ev_ready      (1'b1),
      .ev_record     (st_ev_record),
      .ev_sev        (st_ev_sev),
      .ev_ierr       (st_ev_ierr),
      .ev_addr       (st_ev_addr),
      .ev_covered    (st_ev_covered),
      .ev_lost       (st_ev_lost)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Reference model, one codeword per unit: SLA bank 0, SLA bank 1, then the state entries
  logic      [MAX_W-1:0] model_data      [    UNITS];
  int                    model_state     [    UNITS];
  logic      [MAX_W-1:0] model_code      [    UNITS];
  logic      [MAX_W-1:0] model_bad       [    UNITS];
  int                    read_at         [    UNITS];
  bit                    model_forced    [    UNITS];
  int                    left_state_at   [    UNITS] [3];
  int                    changed_at      [    UNITS];
  bit                    ce_seen         [    UNITS];
  bit                    ue_seen         [    UNITS];
  int                    need_ce_since   [    UNITS];
  bit                    copy_stale      [    UNITS];
  bit                    forced_due      [    UNITS];
  bit                    model_active    [NUM_PORTS];
  int                    copy_end        [NUM_PORTS];

  response_t             sla_expected    [        $];
  response_t             st_expected     [        $];
  int                    visit_cycle     [        2] [$];
  int                    visit_unit      [        2] [$];

  int                    cycle;
  int                    errors;
  bit                    idle_monitor;
  bit                    host_busy;
  int                    host_unit;
  bit                    commit_quiet;
  int                    percent_rd;
  int                    percent_wr;
  int                    percent_plant;
  int                    corrected       [        2];
  int                    doubles_reported[        2];
  int                    forced_reported;
  int                    host_ue_due     [    UNITS];
  int                    host_ce_due     [    UNITS];
  int                    host_ue_reported;
  int                    races           [        2];
  bit                    manual_writes;
  logic      [MAX_W-1:0] host_unit_data;
  bit                    sla_rd_fire;
  bit                    st_rd_fire;
  bit                    st_wr_fire;
  bit                    sla_host_fire;
  bit                    st_host_fire;

  function automatic int table_of(int unit);
    return (unit < STATE_BASE) ? SLA : STATE;
  endfunction

  function automatic int width_of(int unit);
    return (unit < STATE_BASE) ? SLA_W : STATE_W;
  endfunction

  function automatic int sla_unit(int bank, int port, int index);
    return bank * ENTRIES + port * ALLOCS + index;
  endfunction

  function automatic int state_unit(int port, int index);
    return STATE_BASE + port * ALLOCS + index;
  endfunction

  function automatic int port_of(int unit);
    return (unit % ENTRIES) / ALLOCS;
  endfunction

  function automatic int index_of(int unit);
    return unit % ALLOCS;
  endfunction

  // Record address of a unit: the global index, with the bank in bit 16 for the SLA table
  function automatic logic [63:0] address_of(int unit);
    logic [63:0] addr;
    addr = (64'(port_of(unit)) << 10) | 64'(index_of(unit));
    if (unit < ENTRIES) return addr;
    if (unit < STATE_BASE) return addr | (64'd1 << 16);
    return addr;
  endfunction

  // Check bits of a width: the smallest r with 2**r >= width + r + 1 Hamming bits, and the
  // overall parity
  function automatic int check_of(int width);
    int r;
    r = 1;
    while ((1 << r) < width + r + 1) r++;
    return r + 1;
  endfunction

  // Reference SECDED: Hamming bit j at position 2**j, data bits at the other positions in
  // order, then the overall parity, stored as {parity, hamming, data}
  function automatic logic [MAX_W-1:0] encode(logic [MAX_W-1:0] data, int width);
    logic [MAX_W-1:0] code;
    int sum;
    int index;
    int check_w;
    bit parity;
    check_w = check_of(width);
    code  = '0;
    sum   = 0;
    index = 0;
    for (int position = 1; index < width; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) sum ^= position;
        code[index] = data[index];
        index++;
      end
    end
    for (int j = 0; j < check_w - 1; j++) code[width+j] = sum[j];
    parity = 1'b0;
    for (int i = 0; i < width + check_w - 1; i++) parity ^= code[i];
    code[width+check_w-1] = parity;
    return code;
  endfunction

  // Kind of a stored codeword: CLEAN, SINGLE or DOUBLE
  function automatic int classify(logic [MAX_W-1:0] code, int width);
    int sum;
    int index;
    int check_w;
    bit parity;
    check_w = check_of(width);
    sum = 0;
    index = 0;
    parity = 1'b0;
    for (int position = 1; index < width; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (code[index]) sum ^= position;
        index++;
      end
    end
    for (int j = 0; j < check_w - 1; j++) if (code[width+j]) sum ^= (1 << j);
    for (int i = 0; i < width + check_w; i++) parity ^= code[i];
    if (parity) return SINGLE;
    return (sum == 0) ? CLEAN : DOUBLE;
  endfunction

  `include "eld_tb_sla_ram.svh"

  // Stored codeword of a unit through the macro models
  function automatic logic [MAX_W-1:0] raw_read(int unit);
    int addr;
    addr = unit % ENTRIES;
    if (unit < STATE_BASE) return MAX_W'(sla_raw_read(unit / ENTRIES, addr));
    return MAX_W'({
      u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[3].g_small.u_macro.mem[addr][STATE_CODE_W-193:0],
      u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[2].g_small.u_macro.mem[addr],
      u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[1].g_small.u_macro.mem[addr],
      u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr]
    });
  endfunction

  task automatic raw_flip(int unit, int position);
    int addr;
    addr = unit % ENTRIES;
    if (unit < STATE_BASE) begin
      sla_raw_flip(unit / ENTRIES, addr, position);
    end else begin
      case (position / 64)
        0:
        u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position%64] =
            !u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position%64];
        1:
        u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[1].g_small.u_macro.mem[addr][position%64] =
            !u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[1].g_small.u_macro.mem[addr][position%64];
        2:
        u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[2].g_small.u_macro.mem[addr][position%64] =
            !u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[2].g_small.u_macro.mem[addr][position%64];
        default:
        u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[3].g_small.u_macro.mem[addr][position%64] =
            !u_state.u_ctrl.u_ram.g_macros.g_row[0].g_col[3].g_small.u_macro.mem[addr][position%64];
      endcase
    end
  endtask

  // Note when the unit left each state, so that an event of a read made before a change, or
  // before several quick changes, is still allowed
  task automatic set_state(int unit, int state);
    left_state_at[unit][model_state[unit]] = cycle;
    changed_at[unit] = cycle;
    model_state[unit] = state;
  endtask

  // Corrupt a clean codeword with one or two flips
  task automatic plant(int unit, int flips);
    int first;
    int second;
    int code_w;
    code_w = width_of(unit) + check_of(width_of(unit));
    first  = $urandom_range(code_w - 1);
    raw_flip(unit, first);
    if (flips == 2) begin
      do second = $urandom_range(code_w - 1); while (second == first);
      raw_flip(unit, second);
      model_bad[unit] = raw_read(unit);
    end
    model_forced[unit] = 1'b0;
    ce_seen[unit] = 1'b0;
    ue_seen[unit] = 1'b0;
    set_state(unit, (flips == 2) ? DOUBLE : SINGLE);
  endtask

  // A write of fresh data; a write that meets a reported, uncorrected single error races the
  // scrubber's write-back
  task automatic model_write(int unit, logic [MAX_W-1:0] data);
    if (model_state[unit] == SINGLE && ce_seen[unit]) races[table_of(unit)]++;
    model_data[unit] = data;
    model_code[unit] = encode(data, width_of(unit));
    model_forced[unit] = 1'b0;
    need_ce_since[unit] = -1;
    set_state(unit, CLEAN);
  endtask

  function automatic logic [MAX_W-1:0] random_data(int width);
    logic [MAX_W-1:0] value;
    value = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
             $urandom()};
    for (int i = width; i < MAX_W; i++) value[i] = 1'b0;
    if (width == SLA_W) value[95:90] = '0;
    return value;
  endfunction

  function automatic int pick_index();
    return ($urandom_range(99) < 50) ? $urandom_range(HOT - 1) : $urandom_range(ALLOCS - 1);
  endfunction

  // Whether an event of this kind may come from the unit now
  function automatic bit event_allowed(int unit, int kind);
    if (model_state[unit] == kind || cycle - left_state_at[unit][kind] <= GRACE) return 1'b1;
    if (table_of(
            unit
        ) == SLA && copy_stale[unit] && (copy_busy[port_of(
            unit
        )] || cycle - copy_end[port_of(
            unit
        )] <= GRACE)) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic take_event(int table_id, logic [3:0] record, logic [1:0] sev, logic [7:0] ierr,
                            logic [63:0] addr, logic covered);
    int unit;
    int port;
    int index;
    port  = int'(addr[12:10]);
    index = int'(addr[9:0]);
    if (record !== 4'((table_id == SLA) ? `ELD_REC_SLA : `ELD_REC_STATE) ||
        covered !== (ierr == `ELD_IERR_HOST_READ) ||
        port >= NUM_PORTS || index >= ALLOCS || addr[63:17] !== '0 || addr[15:13] !== '0 ||
        (table_id == STATE && addr[16])) begin
      $error("table %0d event record %0d sev %0d ierr %h addr %h covered %b at cycle %0d",
             table_id, record, sev, ierr, addr, covered, cycle);
      errors++;
      return;
    end
    unit = (table_id == SLA) ? sla_unit(int'(addr[16]), port, index) : state_unit(port, index);
    if (sev == `ELD_SEV_CE && ierr == `ELD_IERR_SINGLE_BIT && event_allowed(unit, SINGLE)) begin
      ce_seen[unit] = 1'b1;
      need_ce_since[unit] = -1;
      if (host_ce_due[unit] > 0) host_ce_due[unit]--;
    end else if (sev == `ELD_SEV_UE && ierr == `ELD_IERR_DOUBLE_BIT && event_allowed(
            unit, DOUBLE
        )) begin
      ue_seen[unit] = 1'b1;
      doubles_reported[table_id]++;
    end else if (sev == `ELD_SEV_UE && ierr == `ELD_IERR_COPY_FORCED && table_id == SLA &&
                 forced_due[unit]) begin
      forced_due[unit] = 1'b0;
      forced_reported++;
    end else if (sev == `ELD_SEV_UE && ierr == `ELD_IERR_HOST_READ && table_id == STATE &&
                 host_ue_due[unit] > 0) begin
      host_ue_due[unit]--;
      host_ue_reported++;
    end else begin
      $error("table %0d unexpected event sev %0d ierr %h addr %h at cycle %0d (unit %0d state %0d)",
             table_id, sev, ierr, addr, cycle, unit, model_state[unit]);
      errors++;
    end
  endtask

  task automatic check_response(string name, ref response_t queue[$], input logic valid,
                                input logic [MAX_W-1:0] data, input logic ue);
    if (valid) begin
      if (queue.size() == 0 || queue[0].due != cycle) begin
        $error("%s: unexpected response at cycle %0d", name, cycle);
        errors++;
      end else begin
        if (ue !== queue[0].ue || (!queue[0].ue && data !== queue[0].data)) begin
          $error("%s: response %h ue %b, expected %h ue %b at cycle %0d", name, data, ue,
                 queue[0].data, queue[0].ue, cycle);
          errors++;
        end
        void'(queue.pop_front());
      end
    end else if (queue.size() != 0 && queue[0].due <= cycle) begin
      $error("%s: response missing at cycle %0d", name, cycle);
      errors++;
      void'(queue.pop_front());
    end
  endtask

  function automatic response_t read_response(int unit);
    response_t item;
    item.due  = cycle + `ELD_TABLE_RD_LATENCY;
    item.data = model_data[unit];
    item.ue   = (model_state[unit] == DOUBLE);
    return item;
  endfunction

  // A RAM read that no client was given, counted while nothing else uses the tables
  task automatic count_visit(int table_id, int unit);
    if (!idle_monitor) return;
    if (!scrub_enable) begin
      $error("table %0d read unit %0d with the scrubber disabled at cycle %0d", table_id, unit,
             cycle);
      errors++;
    end
    visit_cycle[table_id].push_back(cycle);
    visit_unit[table_id].push_back(unit);
  endtask

  // Score every edge: corrections in the RAM, responses, requests, events
  always @(posedge clk) begin
    if (!rst && sla_init_done && st_init_done) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (model_state[unit] == SINGLE && raw_read(unit) === model_code[unit]) begin
          set_state(unit, CLEAN);
          corrected[table_of(unit)]++;
          if (!ce_seen[unit]) need_ce_since[unit] = cycle;
        end
        if (need_ce_since[unit] >= 0 && cycle - need_ce_since[unit] > GRACE) begin
          $error("unit %0d corrected in the RAM with no CE event", unit);
          errors++;
          need_ce_since[unit] = -1;
        end
      end

      check_response("SLA DBA", sla_expected, sla_rsp_valid, MAX_W'(sla_rsp_data), sla_rsp_ue);
      check_response("state DBA", st_expected, st_rsp_valid, MAX_W'(st_rsp_data), st_rsp_ue);
      if (sla_host_rsp_valid && sla_host_rsp_resp !== `ELD_RESP_OKAY) begin
        $error("SLA host write answered %b at cycle %0d", sla_host_rsp_resp, cycle);
        errors++;
      end

      // Idle walks: every RAM read is the scrubber's
      if (u_sla.g_bank[0].u_ctrl.u_ram.en && !u_sla.g_bank[0].u_ctrl.u_ram.we)
        count_visit(SLA, sla_unit(0, 0, 0) + int'(u_sla.g_bank[0].u_ctrl.u_ram.addr));
      if (u_sla.g_bank[1].u_ctrl.u_ram.en && !u_sla.g_bank[1].u_ctrl.u_ram.we)
        count_visit(SLA, sla_unit(1, 0, 0) + int'(u_sla.g_bank[1].u_ctrl.u_ram.addr));
      if (u_state.u_ctrl.u_ram.en && !u_state.u_ctrl.u_ram.we)
        count_visit(STATE, STATE_BASE + int'(u_state.u_ctrl.u_ram.addr));

      if (sla_rd_valid && sla_rd_ready) begin
        int unit;
        unit = sla_unit(model_active[sla_rd_port], int'(sla_rd_port), int'(sla_rd_index));
        sla_expected.push_back(read_response(unit));
        read_at[unit] = cycle;
      end
      if (st_rd_valid && st_rd_ready) begin
        int unit;
        unit = state_unit(int'(st_rd_port), int'(st_rd_index));
        st_expected.push_back(read_response(unit));
        read_at[unit] = cycle;
      end
      if (sla_host_valid && sla_host_ready && sla_host_word) begin
        model_write(sla_unit(!model_active[sla_host_port], int'(sla_host_port), int'(sla_host_index)
                    ), host_unit_data);
      end
      if (st_wr_valid && st_wr_ready) begin
        model_write(state_unit(int'(st_wr_port), int'(st_wr_index)), MAX_W'(st_wr_data));
      end

      if (sla_ev_valid) begin
        take_event(SLA, sla_ev_record, sla_ev_sev, sla_ev_ierr, sla_ev_addr, sla_ev_covered);
      end
      if (st_ev_valid) begin
        take_event(STATE, st_ev_record, st_ev_sev, st_ev_ierr, st_ev_addr, st_ev_covered);
      end
      if (sla_ev_lost != 0 || st_ev_lost != 0) begin
        $error("event lost at cycle %0d", cycle);
        errors++;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (active_bank[port] !== model_active[port]) begin
          $error("port %0d active bank %b, expected %b", port, active_bank[port],
                 model_active[port]);
          errors++;
        end
        if (copy_end[port] < 0 && !copy_busy[port]) copy_end[port] = cycle;
      end
      cycle = cycle + 1;
    end
    sla_rd_fire <= sla_rd_valid && sla_rd_ready;
    sla_host_fire <= sla_host_valid && sla_host_ready;
    st_rd_fire <= st_rd_valid && st_rd_ready;
    st_wr_fire <= st_wr_valid && st_wr_ready;
    st_host_fire <= st_host_valid && st_host_ready;
  end

  // A unit that a request in flight may still touch
  function automatic bit busy_unit(int unit);
    int port;
    int index;
    port  = port_of(unit);
    index = index_of(unit);
    if (cycle - changed_at[unit] <= 8 || cycle - read_at[unit] <= 8) return 1'b1;
    if (table_of(unit) == SLA) begin
      if (copy_busy[port] || commit_quiet) return 1'b1;
      if (host_busy && host_unit == unit) return 1'b1;
      return sla_rd_valid && int'(sla_rd_port) == port && int'(sla_rd_index) == index;
    end
    return (st_rd_valid && int'(st_rd_port) == port && int'(st_rd_index) == index) ||
        (st_wr_valid && int'(st_wr_port) == port && int'(st_wr_index) == index);
  endfunction

  // DBA traffic and planted errors, one step per cycle
  always @(negedge clk) begin
    if (!rst) begin
      if (!sla_rd_valid || sla_rd_fire) begin
        sla_rd_valid = !commit_quiet && ($urandom_range(99) < percent_rd);
        sla_rd_port  = 3'($urandom_range(NUM_PORTS - 1));
        sla_rd_index = 10'(pick_index());
      end
      if (!manual_writes && (!st_wr_valid || st_wr_fire)) begin
        int port;
        int index;
        port = $urandom_range(NUM_PORTS - 1);
        index = pick_index();
        st_wr_valid = ($urandom_range(99) < percent_wr);
        st_wr_port = 3'(port);
        st_wr_index = 10'(index);
        st_wr_data = STATE_W'(random_data(STATE_W));
      end
      if (!st_rd_valid || st_rd_fire) begin
        int port;
        int index;
        port = $urandom_range(NUM_PORTS - 1);
        index = pick_index();
        st_rd_valid = ($urandom_range(99) < percent_rd) &&
            !(st_wr_valid && int'(st_wr_port) == port && int'(st_wr_index) == index) &&
            (cycle - changed_at[state_unit(port, index)] > 8 ||
             model_state[state_unit(port, index)] != CLEAN);
        st_rd_port = 3'(port);
        st_rd_index = 10'(index);
      end
      if ($urandom_range(99) < percent_plant) begin
        int unit;
        case ($urandom_range(
            2
        ))
          0: unit = sla_unit(0, $urandom_range(NUM_PORTS - 1), pick_index());
          1: unit = sla_unit(1, $urandom_range(NUM_PORTS - 1), pick_index());
          default: unit = state_unit($urandom_range(NUM_PORTS - 1), pick_index());
        endcase
        if (model_state[unit] == CLEAN && !busy_unit(unit)) begin
          plant(unit, ($urandom_range(3) == 0) ? 2 : 1);
        end
      end
    end
  end

  // Host writes of whole shadow entries through the staging register
  task automatic host_access(int port, int index, bit word, logic [63:0] wdata);
    @(negedge clk);
    sla_host_valid = 1'b1;
    sla_host_port  = 3'(port);
    sla_host_index = 10'(index);
    sla_host_word  = word;
    sla_host_wdata = wdata;
    do @(negedge clk); while (!sla_host_fire);
    sla_host_valid = 1'b0;
    while (!sla_host_rsp_valid) @(negedge clk);
  endtask

  task automatic host_write(int port, int index);
    host_unit_data = random_data(SLA_W);
    host_busy = 1'b1;
    host_unit = sla_unit(!model_active[port], port, index);
    host_access(port, index, 1'b0, host_unit_data[63:0]);
    host_access(port, index, 1'b1, {32'h0, host_unit_data[95:64]});
    host_busy = 1'b0;
  endtask

  // Flip a port's active bank and model the copy-back into the new shadow bank
  task automatic commit(int port);
    int source;
    while (copy_busy[port]) @(negedge clk);
    commit_quiet = 1'b1;
    repeat (6) @(negedge clk);
    commit_apply   = 8'(1 << port);
    copy_end[port] = -1;
    @(negedge clk);
    commit_apply = '0;
    model_active[port] = !model_active[port];
    source = model_active[port];
    for (int index = 0; index < ALLOCS; index++) begin
      int from;
      int to;
      from = sla_unit(source, port, index);
      to = sla_unit(1 - source, port, index);
      copy_stale[to] = (model_state[to] != CLEAN);
      if (model_state[from] == DOUBLE) begin
        forced_due[from] = 1'b1;
        model_write(to, model_data[from]);
        model_forced[to] = 1'b1;
        set_state(to, DOUBLE);
      end else begin
        model_write(to, model_data[from]);
      end
    end
    commit_quiet = 1'b0;
  endtask

  task automatic set_load(int rd, int wr, int plant_rate);
    percent_rd = rd;
    percent_wr = wr;
    percent_plant = plant_rate;
  endtask

  task automatic quiesce();
    set_load(0, 0, 0);
    do
      @(negedge clk);
    while (sla_rd_valid || st_rd_valid || st_wr_valid || host_busy || copy_busy[0] || copy_busy[1]);
    repeat (16) @(negedge clk);
  endtask

  task automatic stop_scrub();
    @(negedge clk);
    scrub_enable = 1'b0;
    repeat (16) @(negedge clk);
    idle_monitor = 1'b0;
    repeat (48) @(negedge clk);
  endtask

  // Compare every stored codeword with the model
  task automatic check_ram(string step);
    int bad;
    bad = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      logic [MAX_W-1:0] good;
      logic [MAX_W-1:0] seen;
      good = model_code[unit];
      seen = raw_read(unit);
      case (model_state[unit])
        CLEAN: begin
          if (seen !== good) begin
            if (bad++ < 10) $error("%s: unit %0d holds %h, expected %h", step, unit, seen, good);
            errors++;
          end
        end
        SINGLE: begin
          if ($countones(seen ^ good) != 1) begin
            if (bad++ < 10)
              $error("%s: unit %0d holds %h, expected one flip of %h", step, unit, seen, good);
            errors++;
          end
        end
        default: begin
          if (model_forced[unit] ? classify(
                  seen, width_of(unit)
              ) != DOUBLE : seen !== model_bad[unit]) begin
            if (bad++ < 10) $error("%s: uncorrectable unit %0d holds %h", step, unit, seen);
            errors++;
          end
        end
      endcase
    end
    for (int unit = 0; unit < UNITS; unit++) begin
      if (forced_due[unit]) begin
        $error("%s: unit %0d copied with a double-bit error and no COPY_FORCED event", step, unit);
        errors++;
        forced_due[unit] = 1'b0;
      end
    end
  endtask

  // Check the pacing of the scrub reads of an idle table
  `include "eld_tb_scrub_visits.svh"

  // Idle walk: plant errors everywhere, enable, and check pacing, repair and reporting
  task automatic idle_walk(int interval, string step);
    int enable_cycle;
    int singles[2];
    int doubles[2];
    int codewords[2];
    codewords[SLA]   = 2 * ENTRIES;
    codewords[STATE] = ENTRIES;
    for (int t = 0; t < 2; t++) begin
      singles[t] = 0;
      doubles[t] = 0;
      corrected[t] = 0;
      doubles_reported[t] = 0;
      visit_cycle[t].delete();
      visit_unit[t].delete();
    end
    for (int unit = 0; unit < UNITS; unit++) begin
      if (model_state[unit] == CLEAN) plant(unit, ($urandom_range(7) == 0) ? 2 : 1);
      else ue_seen[unit] = 1'b0;
      if (model_state[unit] == SINGLE) singles[table_of(unit)]++;
      if (model_state[unit] == DOUBLE) doubles[table_of(unit)]++;
    end
    $display("table_scrub_dba: %s: SLA %0d single and %0d double, state %0d and %0d, interval %0d",
             step, singles[SLA], doubles[SLA], singles[STATE], doubles[STATE], interval);
    @(negedge clk);
    scrub_interval = 16'(interval);
    scrub_enable   = 1'b1;
    idle_monitor   = 1'b1;
    enable_cycle   = cycle;
    repeat (codewords[SLA] * interval + 4 * interval + 16) @(negedge clk);
    stop_scrub();
    check_visits(SLA, codewords[SLA], interval, enable_cycle, step);
    check_visits(STATE, codewords[STATE], interval, enable_cycle, step);
    for (int unit = 0; unit < UNITS; unit++) begin
      if (model_state[unit] == SINGLE) begin
        $error("%s: unit %0d still holds its single error after a whole walk", step, unit);
        errors++;
      end
      if (model_state[unit] == DOUBLE && !ue_seen[unit]) begin
        $error("%s: double-error unit %0d was never reported", step, unit);
        errors++;
      end
    end
    check_ram(step);
    $display("table_scrub_dba: %s: corrected SLA %0d state %0d, double reports SLA %0d state %0d",
             step, corrected[SLA], corrected[STATE], doubles_reported[SLA],
             doubles_reported[STATE]);
    for (int t = 0; t < 2; t++) begin
      if (corrected[t] != singles[t]) begin
        $error("%s: table %0d: %0d corrections for %0d single errors", step, t, corrected[t],
               singles[t]);
        errors++;
      end
    end
  endtask

  // Stand in for the state record: the wait ends with the table's taken pulse
  always @(posedge clk) begin
    if (!rst && st_store_taken) begin
      if (!st_store_wait) begin
        $error("state stored error taken with no wait");
        errors++;
      end
      st_store_wait <= 1'b0;
    end
  end

  // A DBA state write-back takes a stored error armed on its entry; the
  // codeword is checked against this testbench's own encoder
  task automatic state_stored_error(int port, int index, bit double);
    int unit;
    logic [STATE_W-1:0] data;
    logic [MAX_W-1:0] expected;
    unit = state_unit(port, index);
    data = STATE_W'(random_data(STATE_W));
    manual_writes = 1'b1;
    @(negedge clk);
    st_store_target = {1'b0, 16'((port << 10) | index)};
    st_store_double = double;
    st_store_wait = 1'b1;
    repeat (4) @(negedge clk);
    st_wr_valid = 1'b1;
    st_wr_port  = 3'(port);
    st_wr_index = 10'(index);
    st_wr_data  = data;
    do @(negedge clk); while (!st_wr_fire);
    st_wr_valid = 1'b0;
    manual_writes = 1'b0;
    repeat (4) @(negedge clk);
    expected = encode(MAX_W'(data), STATE_W) ^ MAX_W'(double ? 2'b11 : 2'b01);
    if (st_store_wait || raw_read(unit) !== expected) begin
      $error("state entry %0d/%0d: wait %b, holds %h, expected %h", port, index, st_store_wait,
             raw_read(unit), expected);
      errors++;
    end
    if (double) model_bad[unit] = raw_read(unit);
    ce_seen[unit] = 1'b0;
    ue_seen[unit] = 1'b0;
    set_state(unit, double ? DOUBLE : SINGLE);
  endtask

  // One host access to a state entry through either window. Word w of the entry is bits
  // 64w+63:64w, zero filled above the entry: words 0 and 1 at 0x60000, 2 and 3 at 0xE0000.
  task automatic state_host_access(int port, int index, int word, bit write);
    int unit;
    logic [1:0] resp;
    logic [63:0] data;
    string access;
    access = write ? "write" : "read";
    unit = (port < NUM_PORTS && index < ALLOCS) ? state_unit(port, index) : -1;
    data = '0;
    if (unit < 0) begin
      resp = DECERR;
    end else if (write || model_state[unit] == DOUBLE) begin
      resp = SLVERR;
      if (!write) host_ue_due[unit]++;
    end else begin
      resp = OKAY;
      data = model_data[unit][64*word+:64];
      if (model_state[unit] == SINGLE) host_ce_due[unit]++;
    end
    @(negedge clk);
    st_host_valid = 1'b1;
    st_host_write = write;
    st_host_port  = 3'(port);
    st_host_index = 10'(index);
    st_host_word  = word[0];
    st_host_high  = word[1];
    st_host_wdata = {$urandom(), $urandom()};
    do @(negedge clk); while (!st_host_fire);
    st_host_valid = 1'b0;
    while (!st_host_rsp_valid) @(negedge clk);
    if (st_host_rsp_resp !== resp || st_host_rsp_rdata !== data) begin
      $error("state host %s %0d/%0d word %0d: %h resp %0d, expected %h resp %0d", access, port,
             index, word, st_host_rsp_rdata, st_host_rsp_resp, data, resp);
      errors++;
    end
  endtask

  // Host reads of every word of clean, single-error and double-error state entries, and the
  // refused accesses
  task automatic state_host_reads();
    int reads;
    host_ue_reported = 0;
    reads = 0;
    for (int round = 0; round < 3; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int index = (round == 2) ? 1 : 0; index < ALLOCS; index += 3) begin
          int unit;
          unit = state_unit(port, index);
          if (round != 0 && model_state[unit] == CLEAN) plant(unit, round);
          for (int word = 0; word < 4; word++) state_host_access(port, index, word, 1'b0);
          reads += 4;
        end
      end
    end
    for (int word = 0; word < 4; word++) begin
      state_host_access($urandom_range(NUM_PORTS - 1), pick_index(), word, 1'b1);
      state_host_access(NUM_PORTS, pick_index(), word, 1'b0);
      state_host_access($urandom_range(NUM_PORTS - 1), ALLOCS + $urandom_range(1023 - ALLOCS),
                        word, 1'b0);
      state_host_access(7, 1023, word, 1'b0);
    end
    repeat (GRACE) @(negedge clk);
    for (int unit = STATE_BASE; unit < UNITS; unit++) begin
      if (host_ue_due[unit] != 0 || host_ce_due[unit] != 0) begin
        $error("state unit %0d: %0d HOST_READ and %0d CE events missing after host reads", unit,
               host_ue_due[unit], host_ce_due[unit]);
        errors++;
        host_ue_due[unit] = 0;
        host_ce_due[unit] = 0;
      end
    end
    $display("table_scrub_dba: %0d host reads of state words, %0d HOST_READ events", reads,
             host_ue_reported);
  endtask

  // Rewrite every entry: the SLA shadow banks through the host and commits, the state by the DBA
  task automatic rewrite_all();
    manual_writes = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int index = 0; index < ALLOCS; index++) host_write(port, index);
        commit(port);
        while (copy_busy[port]) @(negedge clk);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < ALLOCS; index++) begin
        @(negedge clk);
        st_wr_valid = 1'b1;
        st_wr_port  = 3'(port);
        st_wr_index = 10'(index);
        st_wr_data  = STATE_W'(random_data(STATE_W));
        do @(negedge clk); while (!st_wr_fire);
        st_wr_valid = 1'b0;
      end
    end
    manual_writes = 1'b0;
    quiesce();
  endtask

  initial begin
    st_store_wait = 1'b0;
    st_store_double = 1'b0;
    st_store_target = '0;
  end

  initial begin
    errors = 0;
    cycle = 0;
    idle_monitor = 1'b0;
    host_busy = 1'b0;
    host_unit = -1;
    commit_quiet = 1'b0;
    forced_reported = 0;
    manual_writes = 1'b0;
    races[SLA] = 0;
    races[STATE] = 0;
    rst = 1'b1;
    scrub_enable = 1'b0;
    scrub_interval = 16'd5;
    commit_apply = '0;
    {sla_rd_valid, st_rd_valid, st_wr_valid, sla_host_valid} = '0;
    sla_rd_port = '0;
    sla_rd_index = '0;
    st_rd_port = '0;
    st_rd_index = '0;
    st_wr_port = '0;
    st_wr_index = '0;
    st_wr_data = '0;
    sla_host_port = '0;
    sla_host_index = '0;
    sla_host_word = 1'b0;
    sla_host_wdata = '0;
    st_host_valid = 1'b0;
    st_host_write = 1'b0;
    st_host_port = '0;
    st_host_index = '0;
    st_host_word = 1'b0;
    st_host_high = 1'b0;
    st_host_wdata = '0;
    set_load(0, 0, 0);
    for (int unit = 0; unit < UNITS; unit++) begin
      model_data[unit] = '0;
      model_code[unit] = encode('0, width_of(unit));
      read_at[unit] = -1000;
      model_state[unit] = CLEAN;
      for (int state = CLEAN; state <= DOUBLE; state++) left_state_at[unit][state] = -1000;
      changed_at[unit] = -1000;
      model_forced[unit] = 1'b0;
      need_ce_since[unit] = -1;
      copy_stale[unit] = 1'b0;
      forced_due[unit] = 1'b0;
      host_ue_due[unit] = 0;
      host_ce_due[unit] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      model_active[port] = 1'b0;
      copy_end[port] = -1000;
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;
    while (!sla_init_done || !st_init_done) @(negedge clk);
    repeat (8) @(negedge clk);

    // Fresh data everywhere, which also checks the reference encoder against the tables
    $display("table_scrub_dba: writing every entry");
    rewrite_all();
    check_ram("fresh data");

    // Nothing is scrubbed while disabled
    $display("table_scrub_dba: scrubber disabled");
    for (int unit = 0; unit < UNITS; unit += 5) plant(unit, (unit % 3 == 0) ? 2 : 1);
    idle_monitor   = 1'b1;
    scrub_interval = 16'd5;
    repeat (4 * UNITS) @(negedge clk);
    idle_monitor = 1'b0;
    if (visit_cycle[SLA].size() != 0 || visit_cycle[STATE].size() != 0) begin
      $error("tables read %0d and %0d times with the scrubber disabled", visit_cycle[SLA].size(),
             visit_cycle[STATE].size());
      errors++;
    end
    check_ram("disabled");

    // Idle walks over both SLA banks and the state table
    idle_walk(5, "idle walk, interval 5");
    rewrite_all();
    idle_walk(9, "idle walk, interval 9");

    // DBA reads and pass-2 writes, host writes and commits, errors planted mostly in hot entries
    for (int phase = 0; phase < 4; phase++) begin
      int interval;
      interval = (phase == 0) ? 5 : (phase == 1) ? 6 : (phase == 2) ? 8 : 7;
      rewrite_all();
      @(negedge clk);
      scrub_interval = 16'(interval);
      scrub_enable   = 1'b1;
      case (phase)
        0: set_load(30, 20, 10);
        1: set_load(60, 40, 15);
        2: set_load(10, 10, 8);
        default: set_load(40, 30, 20);
      endcase
      $display("table_scrub_dba: traffic phase %0d, interval %0d", phase, interval);
      for (int step = 0; step < 60; step++) begin
        int port;
        port = $urandom_range(NUM_PORTS - 1);
        if (step % 15 == 14) begin
          commit(port);
        end else begin
          host_write(port, pick_index());
        end
        repeat ($urandom_range(40)) @(negedge clk);
      end
      quiesce();
      // An idle stretch lets the walk reach every planted error
      idle_monitor = 1'b0;
      repeat (2 * ENTRIES * (interval + 5) * 2 + 64) @(negedge clk);
      stop_scrub();
      for (int unit = 0; unit < UNITS; unit++) begin
        if (model_state[unit] == SINGLE) begin
          $error("traffic phase %0d: unit %0d still holds its single error", phase, unit);
          errors++;
        end
        if (model_state[unit] == DOUBLE && !model_forced[unit] && !ue_seen[unit]) begin
          $error("traffic phase %0d: double-error unit %0d was never reported", phase, unit);
          errors++;
        end
      end
      check_ram($sformatf("traffic phase %0d", phase));
      $display("table_scrub_dba: traffic phase %0d: corrected SLA %0d state %0d", phase,
               corrected[SLA], corrected[STATE]);
    end
    // Stored errors in the state table, repaired or reported by a walk
    $display("table_scrub_dba: stored errors in the state table");
    rewrite_all();
    state_stored_error(1, 3, 1'b0);
    state_stored_error(0, 5, 1'b1);
    state_stored_error(1, 40, 1'b0);
    @(negedge clk);
    scrub_interval = 16'd5;
    scrub_enable   = 1'b1;
    repeat (2 * ENTRIES * 10 * 2 + 64) @(negedge clk);
    stop_scrub();
    if (model_state[state_unit(1, 3)] != CLEAN || model_state[state_unit(1, 40)] != CLEAN ||
        !ue_seen[state_unit(0, 5)]) begin
      $error("stored state errors: singles %0d %0d, double reported %b",
             model_state[state_unit(1, 3)], model_state[state_unit(1, 40)],
             ue_seen[state_unit(0, 5)]);
      errors++;
    end
    check_ram("stored state errors");

    // Host reads through both state windows on a quiet table
    $display("table_scrub_dba: host reads of the state table");
    state_host_reads();
    check_ram("state host reads");

    $display(
        "table_scrub_dba: writes that met a reported single error: SLA %0d, state %0d; COPY_FORCED %0d",
        races[SLA], races[STATE], forced_reported);
    if (races[SLA] == 0 || races[STATE] == 0) begin
      $error("a write never met a reported single error on one table");
      errors++;
    end
    if (forced_reported == 0) begin
      $error("no commit copied a double-bit error");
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
