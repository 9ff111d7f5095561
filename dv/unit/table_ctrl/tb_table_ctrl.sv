// Table controller testbench

`include "eld_defs.vh"

module tb_table_ctrl;

  localparam int NUM_PORTS = 2;
  localparam int LOCAL_W = 6;
  localparam int GLOBAL_LOCAL_W = 10;
  localparam int DATA_W = 96;
  localparam int CHECK_W = 8;
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int DEPTH = NUM_PORTS << LOCAL_W;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam logic [63:0] FLAGS = 64'h1_0000;
  localparam logic [1:0] HOST_READ = 2'd0;
  localparam logic [1:0] HOST_WRITE = 2'd1;
  localparam logic [1:0] HOST_RMW = 2'd2;

  // Entry error states
  localparam int CLEAN = 0;
  localparam int SINGLE = 1;
  localparam int DOUBLE = 2;

  typedef struct {
    int                due;
    logic [DATA_W-1:0] data;
    bit                ue;
    bit                check_data;
  } response_t;

  typedef struct {
    logic [1:0]  sev;
    logic [7:0]  ierr;
    logic [63:0] addr;
    bit          covered;
  } event_t;

  logic              clk;
  logic              rst;
  logic              init_done;
  logic              wa_valid;
  logic              wa_ready;
  logic [ADDR_W-1:0] wa_addr;
  logic [DATA_W-1:0] wa_data;
  logic              wb_valid;
  logic              wb_ready;
  logic [ADDR_W-1:0] wb_addr;
  logic [DATA_W-1:0] wb_data;
  logic              rd_valid;
  logic              rd_ready;
  logic [ADDR_W-1:0] rd_addr;
  logic [       1:0] rd_flip;
  logic              rd_rsp_valid;
  logic              rmw_valid;
  logic              rmw_ready;
  logic [ADDR_W-1:0] rmw_addr;
  logic [DATA_W-1:0] rmw_mask;
  logic [DATA_W-1:0] rmw_data;
  logic              rmw_rsp_valid;
  logic              rmw_rsp_dropped;
  logic              host_valid;
  logic              host_ready;
  logic [       1:0] host_op;
  logic [ADDR_W-1:0] host_addr;
  logic [DATA_W-1:0] host_mask;
  logic [DATA_W-1:0] host_data;
  logic              host_rsp_valid;
  logic              host_rsp_ue;
  logic              cw_valid;
  logic              cw_ready;
  logic [ADDR_W-1:0] cw_addr;
  logic [DATA_W-1:0] cw_data;
  logic              cw_poison;
  logic              cr_valid;
  logic              cr_ready;
  logic [ADDR_W-1:0] cr_addr;
  logic              cr_rsp_valid;
  logic [DATA_W-1:0] rsp_data;
  logic              rsp_ue;
  logic              scrub_tick;
  logic              store_valid;
  logic [ADDR_W-1:0] store_addr;
  logic [       1:0] store_flip;
  logic              store_taken;
  logic              ev_valid;
  logic              ev_ready;
  logic [       1:0] ev_sev;
  logic [       7:0] ev_ierr;
  logic [      63:0] ev_addr;
  logic              ev_covered;
  logic              ev_lost;

  eld_table_ctrl #(
      .NUM_PORTS     (NUM_PORTS),
      .LOCAL_W       (LOCAL_W),
      .GLOBAL_LOCAL_W(GLOBAL_LOCAL_W),
      .DATA_W        (DATA_W),
      .CHECK_W       (CHECK_W),
      .EV_ADDR_FLAGS (FLAGS)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .wa_valid       (wa_valid),
      .wa_ready       (wa_ready),
      .wa_addr        (wa_addr),
      .wa_data        (wa_data),
      .wb_valid       (wb_valid),
      .wb_ready       (wb_ready),
      .wb_addr        (wb_addr),
      .wb_data        (wb_data),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_addr        (rd_addr),
      .rd_flip        (rd_flip),
      .rd_rsp_valid   (rd_rsp_valid),
      .rmw_valid      (rmw_valid),
      .rmw_ready      (rmw_ready),
      .rmw_addr       (rmw_addr),
      .rmw_mask       (rmw_mask),
      .rmw_data       (rmw_data),
      .rmw_rsp_valid  (rmw_rsp_valid),
      .rmw_rsp_dropped(rmw_rsp_dropped),
      .host_valid     (host_valid),
      .host_ready     (host_ready),
      .host_op        (host_op),
      .host_addr      (host_addr),
      .host_mask      (host_mask),
      .host_data      (host_data),
      .host_rsp_valid (host_rsp_valid),
      .host_rsp_ue    (host_rsp_ue),
      .cw_valid       (cw_valid),
      .cw_ready       (cw_ready),
      .cw_addr        (cw_addr),
      .cw_data        (cw_data),
      .cw_poison      (cw_poison),
      .cr_valid       (cr_valid),
      .cr_ready       (cr_ready),
      .cr_addr        (cr_addr),
      .cr_rsp_valid   (cr_rsp_valid),
      .rsp_data       (rsp_data),
      .rsp_ue         (rsp_ue),
      .scrub_tick     (scrub_tick),
      .store_valid(store_valid),
      .store_addr(store_addr),
      .store_flip(store_flip),
      .store_taken(store_taken),
      .ev_valid       (ev_valid),
      .ev_ready       (ev_ready),
      .ev_sev         (ev_sev),
      .ev_ierr        (ev_ierr),
      .ev_addr        (ev_addr),
      .ev_covered     (ev_covered),
      .ev_lost        (ev_lost)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Reference model of the table
  logic      [DATA_W-1:0] model_data              [DEPTH];
  int                     model_state             [DEPTH];
  bit                     model_was_single        [DEPTH];
  bit                     model_was_double        [DEPTH];

  response_t              rd_expected             [    $];
  response_t              cr_expected             [    $];
  response_t              host_expected           [    $];
  event_t                 events_expected         [    $];

  // Outstanding read-modify-write
  bit                     rmw_pending;
  bit                     rmw_pending_host;
  int                     rmw_pending_addr;
  bit                     rmw_pending_drop;
  bit                     rmw_pending_overwritten;
  logic      [DATA_W-1:0] rmw_pending_data;
  bit                     host_waiting;

  // Stored error injection: the write that takes it and the state it leaves
  int                     percent_store;
  bit                     rmw_pending_stored;
  int                     rmw_stored_state;
  int                     store_takes             [    5];
  int                     store_forced_skips;
  bit                     scrub_store_armed;
  int                     scrub_store_takes;

  int                     cycle;
  logic                   wa_fire;
  logic                   wb_fire;
  logic                   rd_fire;
  logic                   cw_fire;
  logic                   cr_fire;
  logic                   rmw_fire;
  logic                   host_fire;
  int                     errors;
  bit                     strict_events;
  bit                     random_injection;
  int                     percent_wa;
  int                     percent_wb;
  int                     percent_rd;
  int                     percent_rmw;
  int                     percent_host;
  int                     percent_cw;
  int                     percent_cr;
  int                     percent_ev_ready;
  int                     hot_count;
  int                     rd_accepted;
  int                     scrub_races;
  bit                     race_tracking;
  int                     race_addr;
  int                     rmw_cancels;
  int                     events_seen;

  function automatic logic [DATA_W-1:0] random_data();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] global_address(int addr);
    return FLAGS | (64'(addr >> LOCAL_W) << GLOBAL_LOCAL_W) | 64'(addr % (1 << LOCAL_W));
  endfunction

  // Raw codeword access through the macro models
  function automatic logic [CODE_W-1:0] raw_read(int addr);
    return {
      u_dut.u_ram.g_macros.g_row[0].g_col[1].g_small.u_macro.mem[addr][CODE_W-65:0],
      u_dut.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr]
    };
  endfunction

  task automatic raw_flip(int addr, int position);
    if (position < 64) begin
      u_dut.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position] =
          !u_dut.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position];
    end else begin
      u_dut.u_ram.g_macros.g_row[0].g_col[1].g_small.u_macro.mem[addr][position-64] =
          !u_dut.u_ram.g_macros.g_row[0].g_col[1].g_small.u_macro.mem[addr][position-64];
    end
  endtask

  // Corrupt a clean entry with one or two bit flips
  task automatic inject(int addr, int flips);
    int first;
    int second;
    first = $urandom_range(CODE_W - 1);
    raw_flip(addr, first);
    if (flips == 2) begin
      do second = $urandom_range(CODE_W - 1); while (second == first);
      raw_flip(addr, second);
      model_state[addr] = DOUBLE;
      model_was_double[addr] = 1'b1;
    end else begin
      model_state[addr] = SINGLE;
      model_was_single[addr] = 1'b1;
    end
  endtask

  function automatic bit read_offered(int addr);
    return (rd_valid && int'(rd_addr) == addr) || (cr_valid && int'(cr_addr) == addr) ||
        (host_valid && host_op == HOST_READ && int'(host_addr) == addr);
  endfunction

  function automatic bit busy_address(int addr);
    return (rmw_pending && rmw_pending_addr == addr) || (rd_valid && int'(rd_addr) == addr) ||
        (cr_valid && int'(cr_addr) == addr) || (host_valid && int'(host_addr) == addr) ||
        (rmw_valid && int'(rmw_addr) == addr);
  endfunction

  // Expect the event of one read
  task automatic expect_read_event(int addr, int state, logic [7:0] ue_code, bit covered);
    event_t item;
    if (!strict_events || state == CLEAN) return;
    item.addr = global_address(addr);
    if (state == SINGLE) begin
      item.sev = `ELD_SEV_CE;
      item.ierr = `ELD_IERR_SINGLE_BIT;
      item.covered = 1'b0;
    end else begin
      item.sev = `ELD_SEV_UE;
      item.ierr = ue_code;
      item.covered = covered;
    end
    events_expected.push_back(item);
  endtask

  task automatic model_write(int addr, logic [DATA_W-1:0] data, int state);
    model_data[addr]  = data;
    model_state[addr] = state;
    if (rmw_pending && rmw_pending_addr == addr) begin
      rmw_pending_overwritten = 1'b1;
    end
  endtask

  function automatic response_t read_response(int addr, int state_offset);
    response_t item;
    item.due = cycle + 3;
    item.data = model_data[addr];
    item.ue = (model_state[addr] + state_offset) >= DOUBLE;
    item.check_data = !item.ue;
    return item;
  endfunction

  function automatic int stored_state();
    return (store_flip == 2'b11) ? DOUBLE : SINGLE;
  endfunction

  // A data write to the armed entry takes the stored error
  function automatic bit takes_store(logic [ADDR_W-1:0] addr);
    return store_valid && addr == store_addr;
  endfunction

  task automatic store_taken_by(int client);
    store_takes[client]++;
    store_valid <= 1'b0;
  endtask

  // Apply every accepted request to the model
  task automatic process_accepts();
    begin
      bit took;
      took = 1'b0;
      if (wa_valid && wa_ready) begin
        took = takes_store(wa_addr);
        model_write(int'(wa_addr), wa_data, took ? stored_state() : CLEAN);
        if (took) store_taken_by(0);
      end
      if (wb_valid && wb_ready) begin
        took = takes_store(wb_addr);
        model_write(int'(wb_addr), wb_data, took ? stored_state() : CLEAN);
        if (took) store_taken_by(1);
      end
      if (cw_valid && cw_ready) begin
        // The forced pattern carries no data and leaves the injection armed
        took = takes_store(cw_addr) && !cw_poison;
        if (takes_store(cw_addr) && cw_poison) store_forced_skips++;
        model_write(int'(cw_addr), cw_data, cw_poison ? DOUBLE : took ? stored_state() : CLEAN);
        if (took) store_taken_by(2);
      end
      if (host_valid && host_ready && host_op == HOST_WRITE) begin
        took = takes_store(host_addr);
        if (took) store_taken_by(3);
      end

      // Otherwise only a read-modify-write back to the entry can take it
      if (store_valid && store_taken && !took) begin
        if (rmw_pending && rmw_pending_addr == int'(store_addr) && !rmw_pending_drop &&
            !rmw_pending_overwritten && !rmw_pending_stored) begin
          rmw_pending_stored = 1'b1;
          rmw_stored_state = stored_state();
          store_taken_by(4);
        end else if (scrub_store_armed && !rmw_pending) begin
          // The directed scrubber case has no other writer, so this is the write-back
          scrub_store_takes++;
          store_valid <= 1'b0;
        end else begin
          $error("stored error taken at %0d by no expected write, cycle %0d", store_addr, cycle);
          errors++;
        end
      end else if (store_taken !== took) begin
        $error("stored error taken %b, expected %b, at %0d cycle %0d", store_taken, took,
               store_addr, cycle);
        errors++;
      end

      if (rd_valid && rd_ready) begin
        int offset;
        offset = (rd_flip == 2'b11) ? 2 : (rd_flip == 2'b01) ? 1 : 0;
        rd_expected.push_back(read_response(int'(rd_addr), offset));
        if (offset == 1) model_was_single[rd_addr] = 1'b1;
        if (offset == 2) model_was_double[rd_addr] = 1'b1;
        expect_read_event(int'(rd_addr), model_state[rd_addr] + offset, `ELD_IERR_DOUBLE_BIT, 1'b0);
        rd_accepted++;
      end

      if (cr_valid && cr_ready) begin
        cr_expected.push_back(read_response(int'(cr_addr), 0));
        expect_read_event(int'(cr_addr), model_state[cr_addr], `ELD_IERR_COPY_FORCED, 1'b0);
      end

      if (rmw_valid && rmw_ready) begin
        rmw_pending = 1'b1;
        rmw_pending_host = 1'b0;
        rmw_pending_stored = 1'b0;
        rmw_pending_addr = int'(rmw_addr);
        rmw_pending_drop = (model_state[rmw_addr] == DOUBLE);
        rmw_pending_overwritten = 1'b0;
        rmw_pending_data = (model_data[rmw_addr] & ~rmw_mask) | (rmw_data & rmw_mask);
        expect_read_event(int'(rmw_addr), model_state[rmw_addr], `ELD_IERR_RMW_DROPPED, 1'b0);
      end

      if (host_valid && host_ready) begin
        response_t item;
        host_waiting = 1'b1;
        case (host_op)
          HOST_READ: begin
            item = read_response(int'(host_addr), 0);
            expect_read_event(int'(host_addr), model_state[host_addr], `ELD_IERR_HOST_READ, 1'b1);
          end
          HOST_WRITE: begin
            item.due = cycle + 3;
            item.ue = 1'b0;
            item.check_data = 1'b0;
            model_write(int'(host_addr), host_data, took ? stored_state() : CLEAN);
          end
          default: begin
            rmw_pending = 1'b1;
            rmw_pending_host = 1'b1;
            rmw_pending_stored = 1'b0;
            rmw_pending_addr = int'(host_addr);
            rmw_pending_drop = (model_state[host_addr] == DOUBLE);
            rmw_pending_overwritten = 1'b0;
            rmw_pending_data = (model_data[host_addr] & ~host_mask) | (host_data & host_mask);
            expect_read_event(int'(host_addr), model_state[host_addr], `ELD_IERR_RMW_DROPPED, 1'b0);
            item.due = rmw_pending_drop ? cycle + 3 : -1;
            item.ue = rmw_pending_drop;
            item.check_data = 1'b0;
          end
        endcase
        host_expected.push_back(item);
      end
    end
  endtask

  // Check the responses against the model
  task automatic check_responses();
    begin
      if (rd_expected.size() != 0 && rd_expected[0].due == cycle && !rd_rsp_valid) begin
        $error("DBA response missing at cycle %0d", cycle);
        errors++;
      end
      if (rd_rsp_valid) begin
        if (rd_expected.size() == 0 || rd_expected[0].due != cycle) begin
          $error("unexpected DBA response at cycle %0d", cycle);
          errors++;
        end else begin
          if (rsp_ue !== rd_expected[0].ue ||
              (rd_expected[0].check_data && rsp_data !== rd_expected[0].data)) begin
            $error("DBA response %h ue %b, expected %h ue %b", rsp_data, rsp_ue,
                   rd_expected[0].data, rd_expected[0].ue);
            errors++;
          end
          void'(rd_expected.pop_front());
        end
      end

      if (cr_expected.size() != 0 && cr_expected[0].due == cycle && !cr_rsp_valid) begin
        $error("copy response missing at cycle %0d", cycle);
        errors++;
      end
      if (cr_rsp_valid) begin
        if (cr_expected.size() == 0 || cr_expected[0].due != cycle) begin
          $error("unexpected copy response at cycle %0d", cycle);
          errors++;
        end else begin
          if (rsp_ue !== cr_expected[0].ue ||
              (cr_expected[0].check_data && rsp_data !== cr_expected[0].data)) begin
            $error("copy response %h ue %b, expected %h ue %b", rsp_data, rsp_ue,
                   cr_expected[0].data, cr_expected[0].ue);
            errors++;
          end
          void'(cr_expected.pop_front());
        end
      end

      if (host_rsp_valid) begin
        if (host_expected.size() == 0) begin
          $error("unexpected host response at cycle %0d", cycle);
          errors++;
        end else begin
          if ((host_expected[0].due >= 0 && host_expected[0].due != cycle) ||
              host_rsp_ue !== host_expected[0].ue ||
              (host_expected[0].check_data && rsp_data !== host_expected[0].data)) begin
            $error("host response %h ue %b at %0d, expected %h ue %b at %0d", rsp_data, host_rsp_ue,
                   cycle, host_expected[0].data, host_expected[0].ue, host_expected[0].due);
            errors++;
          end
          void'(host_expected.pop_front());
          host_waiting = 1'b0;
          if (rmw_pending && rmw_pending_host) begin
            if (!rmw_pending_drop && !rmw_pending_overwritten) begin
              model_data[rmw_pending_addr]  = rmw_pending_data;
              model_state[rmw_pending_addr] = rmw_pending_stored ? rmw_stored_state : CLEAN;
            end
            rmw_pending = 1'b0;
          end
        end
      end else if (host_expected.size() != 0 && host_expected[0].due == cycle) begin
        $error("host response missing at cycle %0d", cycle);
        errors++;
      end

      if (rmw_rsp_valid) begin
        if (!rmw_pending || rmw_pending_host) begin
          $error("unexpected read-modify-write response at cycle %0d", cycle);
          errors++;
        end else begin
          if (rmw_rsp_dropped !== rmw_pending_drop) begin
            $error("read-modify-write dropped %b, expected %b", rmw_rsp_dropped, rmw_pending_drop);
            errors++;
          end
          if (!rmw_pending_drop && !rmw_pending_overwritten) begin
            model_data[rmw_pending_addr]  = rmw_pending_data;
            model_state[rmw_pending_addr] = rmw_pending_stored ? rmw_stored_state : CLEAN;
          end
          if (rmw_pending_overwritten) begin
            rmw_cancels++;
          end
          rmw_pending = 1'b0;
        end
      end

      // Compare events in order, or in the scrub phases against the entry history
      if (ev_valid && ev_ready) begin
        events_seen++;
        if (strict_events) begin
          if (events_expected.size() == 0) begin
            $error("unexpected event sev %0d ierr %h addr %h", ev_sev, ev_ierr, ev_addr);
            errors++;
          end else begin
            if (ev_sev !== events_expected[0].sev || ev_ierr !== events_expected[0].ierr ||
                ev_addr !== events_expected[0].addr || ev_covered !== events_expected[0].covered) begin
              $error(
                  "event sev %0d ierr %h addr %h cov %b, expected sev %0d ierr %h addr %h cov %b",
                  ev_sev, ev_ierr, ev_addr, ev_covered, events_expected[0].sev,
                  events_expected[0].ierr, events_expected[0].addr, events_expected[0].covered);
              errors++;
            end
            void'(events_expected.pop_front());
          end
        end else begin
          int addr;
          addr = int'(ev_addr[GLOBAL_LOCAL_W+:3]) * (1 << LOCAL_W) + int'(ev_addr[LOCAL_W-1:0]);
          if (ev_addr !== global_address(
                  addr
              ) || !((ev_sev == `ELD_SEV_CE && ev_ierr == `ELD_IERR_SINGLE_BIT && model_was_single[
                      addr]) || (ev_sev == `ELD_SEV_UE && ev_ierr == `ELD_IERR_DOUBLE_BIT &&
                                 model_was_double[addr]))) begin
            $error("scrub phase event sev %0d ierr %h addr %h does not match the entry history",
                   ev_sev, ev_ierr, ev_addr);
            errors++;
          end
        end
      end
      if (ev_lost) begin
        $error("event lost");
        errors++;
      end

      // Count writes that land on an entry under scrub before its write-back
      if (u_dut.grant_scrub_rd) begin
        race_tracking = 1'b1;
        race_addr = int'(u_dut.ram_addr);
      end else if (race_tracking && u_dut.ram_we && !u_dut.grant_scrub_wb &&
                   int'(u_dut.ram_addr) == race_addr && u_dut.scrub_busy_reg) begin
        scrub_races++;
        race_tracking = 1'b0;
      end
    end
  endtask

  // Score every edge: responses of older requests first, then new requests
  always @(posedge clk) begin
    if (!rst) begin
      check_responses();
      process_accepts();
      cycle = cycle + 1;
    end
    wa_fire   <= wa_valid && wa_ready;
    wb_fire   <= wb_valid && wb_ready;
    rd_fire   <= rd_valid && rd_ready;
    cw_fire   <= cw_valid && cw_ready;
    cr_fire   <= cr_valid && cr_ready;
    rmw_fire  <= rmw_valid && rmw_ready;
    host_fire <= host_valid && host_ready;
  end

  // Offer random requests
  task automatic drive(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      ev_ready = ($urandom_range(99) < percent_ev_ready);
      if (!wa_valid || wa_fire) begin
        wa_valid = ($urandom_range(99) < percent_wa);
        wa_addr  = pick_write_address();
        wa_data  = random_data();
      end
      if (!wb_valid || wb_fire) begin
        wb_valid = ($urandom_range(99) < percent_wb);
        wb_addr  = pick_write_address();
        wb_data  = random_data();
      end
      if (!cw_valid || cw_fire) begin
        cw_valid  = ($urandom_range(99) < percent_cw);
        cw_addr   = pick_write_address();
        cw_data   = random_data();
        // Often send the forced pattern to an armed stored error
        cw_poison = ($urandom_range(9) == 0) ||
            (store_valid && cw_addr == store_addr && $urandom_range(2) == 0);
      end
      if (!rd_valid || rd_fire) begin
        rd_valid = 1'b0;
        if ($urandom_range(99) < percent_rd) begin
          rd_addr = pick_read_address();
          rd_flip = 2'b00;
          if (model_state[rd_addr] == CLEAN && $urandom_range(19) == 0) begin
            rd_flip = ($urandom_range(1) == 1) ? 2'b11 : 2'b01;
          end
          rd_valid = !(rmw_pending && rmw_pending_addr == int'(rd_addr));
        end
      end
      if (!cr_valid || cr_fire) begin
        cr_valid = 1'b0;
        if ($urandom_range(99) < percent_cr) begin
          cr_addr  = pick_read_address();
          cr_valid = !(rmw_pending && rmw_pending_addr == int'(cr_addr)) &&
              !(rmw_valid && rmw_addr == cr_addr);
        end
      end
      if (!rmw_valid || rmw_fire) begin
        rmw_valid = 1'b0;
        if (!rmw_pending && !(host_valid && host_op == HOST_RMW) && $urandom_range(
                99
            ) < percent_rmw) begin
          rmw_addr  = pick_read_address();
          rmw_mask  = random_data() & random_data();
          rmw_data  = random_data();
          rmw_valid = !read_offered(int'(rmw_addr));
        end
      end
      if (!host_valid || host_fire) begin
        host_valid = 1'b0;
        if (!host_waiting && !host_fire && $urandom_range(99) < percent_host) begin
          host_op = 2'($urandom_range(2));
          host_addr = pick_read_address();
          host_mask = random_data();
          host_data = random_data();
          host_valid = !(host_op == HOST_RMW &&
                         (rmw_pending || rmw_valid || read_offered(int'(host_addr)))) &&
              !(host_op == HOST_READ && rmw_pending && rmw_pending_addr == int'(host_addr)) &&
              !(host_op == HOST_READ && rmw_valid && rmw_addr == host_addr);
        end
      end

      // Arm a stored error on a write address now and then
      if (!store_valid && percent_store != 0 && $urandom_range(99) < percent_store) begin
        store_addr  = pick_write_address();
        store_flip  = ($urandom_range(1) == 1) ? 2'b11 : 2'b01;
        store_valid = 1'b1;
      end

      // Corrupt a random idle entry now and then
      if (random_injection && $urandom_range(49) == 0) begin
        int addr;
        addr = $urandom_range(DEPTH - 1);
        if (model_state[addr] == CLEAN && !busy_address(addr)) begin
          inject(addr, $urandom_range(1) + 1);
        end
      end
    end
  endtask

  function automatic logic [ADDR_W-1:0] pick_write_address();
    if (hot_count != 0 && $urandom_range(99) < 70) begin
      return ADDR_W'($urandom_range(hot_count - 1));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [ADDR_W-1:0] pick_read_address();
    if (hot_count != 0 && $urandom_range(99) < 50) begin
      return ADDR_W'($urandom_range(hot_count - 1));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  task automatic set_load(int wa, int wb, int rd, int rmw, int host, int cw, int cr, int ready);
    percent_wa = wa;
    percent_wb = wb;
    percent_rd = rd;
    percent_rmw = rmw;
    percent_host = host;
    percent_cw = cw;
    percent_cr = cr;
    percent_ev_ready = ready;
  endtask

  // Stop offering and let everything finish
  task automatic quiesce();
    set_load(0, 0, 0, 0, 0, 0, 0, 100);
    drive(1);
    while (wa_valid || wb_valid || rd_valid || cr_valid || cw_valid || rmw_valid || host_valid ||
           rmw_pending || host_waiting) begin
      drive(1);
    end
    drive(12);
  endtask

  // Read every entry on the DBA port and check it
  task automatic read_all();
    @(negedge clk);
    for (int addr = 0; addr < DEPTH; addr++) begin
      rd_valid = 1'b1;
      rd_addr  = ADDR_W'(addr);
      rd_flip  = 2'b00;
      do @(negedge clk); while (!rd_fire);
    end
    rd_valid = 1'b0;
    drive(8);
    if (events_expected.size() != 0) begin
      $error("%0d expected events never came", events_expected.size());
      errors++;
      events_expected.delete();
    end
  endtask

  // Rewrite every bad entry through write port A
  task automatic clean_all();
    @(negedge clk);
    for (int addr = 0; addr < DEPTH; addr++) begin
      if (model_state[addr] != CLEAN) begin
        wa_valid = 1'b1;
        wa_addr  = ADDR_W'(addr);
        wa_data  = random_data();
        do @(negedge clk); while (!wa_fire);
      end
    end
    wa_valid = 1'b0;
    drive(4);
  endtask

  task automatic scrub_walk(int cycles, int interval);
    int count;
    count = 0;
    repeat (cycles) begin
      @(negedge clk);
      scrub_tick = (count == 0);
      count = (count + 1) % interval;
      drive_idle_step();
    end
    @(negedge clk);
    scrub_tick = 1'b0;
  endtask

  // Start the entry history of a scrub phase from the current state
  task automatic mark_history();
    for (int addr = 0; addr < DEPTH; addr++) begin
      model_was_single[addr] = (model_state[addr] == SINGLE);
      model_was_double[addr] = (model_state[addr] == DOUBLE);
    end
  endtask

  task automatic drive_idle_step();
    ev_ready = 1'b1;
  endtask

  // Write one entry through port A and wait until the write is done
  task automatic write_entry(int addr, logic [DATA_W-1:0] data);
    @(negedge clk);
    wa_valid = 1'b1;
    wa_addr  = ADDR_W'(addr);
    wa_data  = data;
    do @(negedge clk); while (!wa_fire);
    wa_valid = 1'b0;
    drive(4);
  endtask

  // Read one entry on the DBA port; the scoreboard checks the answer and its event
  task automatic read_entry(int addr);
    @(negedge clk);
    rd_valid = 1'b1;
    rd_addr  = ADDR_W'(addr);
    rd_flip  = 2'b00;
    do @(negedge clk); while (!rd_fire);
    rd_valid = 1'b0;
    drive(8);
  endtask

  // Scrub a quiet table for one whole walk at interval 5; with race set, write the entry
  // through port A in the cycle after the scrubber reads it
  task automatic scrub_pass(int addr, bit race, logic [DATA_W-1:0] race_data);
    int count;
    bit seen;
    count = 0;
    seen  = 1'b0;
    for (int step = 0; step < 5 * DEPTH + 20; step++) begin
      @(negedge clk);
      if (race && !seen && u_dut.grant_scrub_rd && int'(u_dut.ram_addr) == addr) begin
        seen = 1'b1;
        scrub_tick = 1'b0;
        @(negedge clk);
        wa_valid = 1'b1;
        wa_addr  = ADDR_W'(addr);
        wa_data  = race_data;
        @(negedge clk);
        if (!wa_fire) begin
          $error("race write at %0d not taken in the cycle after the scrub read", addr);
          errors++;
        end
        wa_valid = 1'b0;
        step += 2;
      end
      scrub_tick = (step < 5 * DEPTH) && (count == 0);
      count = (count + 1) % 5;
      ev_ready = 1'b1;
    end
    @(negedge clk);
    scrub_tick = 1'b0;
    drive(12);
    if (race && !seen) begin
      $error("the scrubber never read entry %0d", addr);
      errors++;
    end
  endtask

  // A stored error (kind 3 or 4) armed on an entry whose only write is the scrubber's
  // write-back. The write-back stores the corrected data with data bit 0 (and bit 1 for a
  // double) flipped under the check bits of the data as written, so the entry then holds a
  // real single or double error. With race set, a port A write lands between the scrub read
  // and its write-back, cancels the write-back and takes the injection instead.
  task automatic scrub_store_case(int addr, bit double, bit race);
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] race_data;
    logic [CODE_W-1:0] clean;
    logic [CODE_W-1:0] stored;
    logic [CODE_W-1:0] expected;
    logic [CODE_W-1:0] flips;
    int spare;
    int takes_before;
    string kind;
    kind = double ? "double" : "single";
    if (race) kind = {kind, " error, write-back cancelled by a write,"};
    else kind = {kind, " error"};
    $display("table_ctrl: scrubber and a stored %s at %0d", kind, addr);
    quiesce();
    random_injection = 1'b0;
    strict_events = 1'b1;
    flips = double ? CODE_W'(3) : CODE_W'(1);

    // Clean codewords of the data to be written: the entry's own and, for the race, that of
    // the racing write through a spare entry
    data = random_data();
    race_data = random_data();
    spare = (addr + DEPTH / 2) % DEPTH;
    write_entry(addr, data);
    stored = raw_read(addr);
    clean  = stored;
    if (race) begin
      write_entry(spare, race_data);
      clean = raw_read(spare);
    end
    if (stored[DATA_W-1:0] !== data || clean[DATA_W-1:0] !== (race ? race_data : data)) begin
      $error("entry %0d does not hold its data in the low codeword bits", addr);
      errors++;
    end
    expected = clean ^ flips;

    // Plant a single error away from data bits 0 and 1, then arm the stored error
    raw_flip(addr, 2 + $urandom_range(DATA_W - 3));
    model_state[addr] = SINGLE;
    @(negedge clk);
    store_addr = ADDR_W'(addr);
    store_flip = double ? 2'b11 : 2'b01;
    store_valid = 1'b1;
    scrub_store_armed = !race;
    scrub_store_takes = 0;
    takes_before = store_takes[0];

    // One walk: the scrub read finds the single error and records a CE
    expect_read_event(addr, SINGLE, `ELD_IERR_SINGLE_BIT, 1'b0);
    scrub_pass(addr, race, race_data);
    scrub_store_armed = 1'b0;
    if (store_valid) begin
      $error("stored error at %0d still armed after a walk", addr);
      errors++;
      @(negedge clk);
      store_valid = 1'b0;
    end
    if (race ? (store_takes[0] != takes_before + 1 || scrub_store_takes != 0) :
        (scrub_store_takes != 1)) begin
      $error("stored error at %0d taken %0d times by the scrubber and %0d by port A", addr,
             scrub_store_takes, store_takes[0] - takes_before);
      errors++;
    end
    if (raw_read(addr) !== expected) begin
      $error("entry %0d holds %h after the walk, expected %h", addr, raw_read(addr), expected);
      errors++;
    end
    if (events_expected.size() != 0) begin
      $error("%0d expected events never came in the first walk", events_expected.size());
      errors++;
      events_expected.delete();
    end

    $display("table_ctrl:   taken by the scrubber's write-back %0d, by port A %0d",
             scrub_store_takes, store_takes[0] - takes_before);

    // The entry now holds a real error: the DBA read gets the data as written and a CE, or
    // a UE
    model_data[addr]  = race ? race_data : data;
    model_state[addr] = double ? DOUBLE : SINGLE;
    read_entry(addr);

    // The next walk repairs a single error and leaves a double one, reporting each
    expect_read_event(addr, model_state[addr], `ELD_IERR_DOUBLE_BIT, 1'b0);
    scrub_pass(addr, 1'b0, '0);
    if (raw_read(addr) !== (double ? expected : clean)) begin
      $error("entry %0d holds %h after the second walk, expected %h", addr, raw_read(addr),
             double ? expected : clean);
      errors++;
    end
    if (!double) model_state[addr] = CLEAN;
    if (events_expected.size() != 0) begin
      $error("%0d expected events never came in the second walk", events_expected.size());
      errors++;
      events_expected.delete();
    end
    read_entry(addr);
    clean_all();
  endtask

  initial begin
    store_valid = 1'b0;
    store_addr = '0;
    store_flip = 2'b00;
    percent_store = 0;
    rmw_pending_stored = 1'b0;
    store_forced_skips = 0;
    scrub_store_armed = 1'b0;
    scrub_store_takes = 0;
    for (int client = 0; client < 5; client++) store_takes[client] = 0;
  end

  initial begin
    int walk_ticks;
    errors = 0;
    cycle = 0;
    rd_accepted = 0;
    scrub_races = 0;
    rmw_cancels = 0;
    events_seen = 0;
    hot_count = 0;
    strict_events = 1'b1;
    random_injection = 1'b1;
    rmw_pending = 1'b0;
    host_waiting = 1'b0;
    rst = 1'b1;
    {wa_valid, wb_valid, rd_valid, rmw_valid, host_valid, cw_valid, cr_valid} = '0;
    wa_addr = '0;
    wb_addr = '0;
    rd_addr = '0;
    rmw_addr = '0;
    host_addr = '0;
    cw_addr = '0;
    cr_addr = '0;
    wa_data = '0;
    wb_data = '0;
    rmw_data = '0;
    rmw_mask = '0;
    host_data = '0;
    host_mask = '0;
    host_op = HOST_READ;
    cw_data = '0;
    cw_poison = 1'b0;
    rd_flip = 2'b00;
    scrub_tick = 1'b0;
    ev_ready = 1'b1;
    for (int addr = 0; addr < DEPTH; addr++) begin
      model_data[addr] = '0;
      model_state[addr] = CLEAN;
      model_was_single[addr] = 1'b0;
      model_was_double[addr] = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst = 1'b0;

    // Initialization takes one cycle an entry and holds every client off
    $display("table_ctrl: initialization");
    rd_valid = 1'b1;
    wa_valid = 1'b1;
    wa_addr  = ADDR_W'(5);
    wa_data  = random_data();
    for (int step = 1; step < DEPTH; step++) begin
      @(negedge clk);
      if (init_done || rd_ready || wa_ready || rd_fire || wa_fire) begin
        $error("client accepted or init_done at initialization cycle %0d", step);
        errors++;
      end
    end
    @(negedge clk);
    if (!init_done) begin
      $error("init_done low after %0d cycles", DEPTH);
      errors++;
    end
    for (int addr = 0; addr < DEPTH; addr++) begin
      if (raw_read(addr) !== '0) begin
        $error("entry %0d holds %h after initialization", addr, raw_read(addr));
        errors++;
      end
    end
    rd_valid = 1'b0;
    drive(1);
    quiesce();

    // Back-to-back DBA reads run at one a cycle
    $display("table_ctrl: DBA read throughput");
    rd_accepted = 0;
    set_load(0, 0, 100, 0, 0, 0, 0, 100);
    drive(200);
    quiesce();
    if (rd_accepted < 199) begin
      $error("%0d DBA reads accepted in 200 cycles", rd_accepted);
      errors++;
    end

    // Random traffic with injected errors
    for (int phase = 0; phase < 6; phase++) begin
      case (phase)
        0: set_load(20, 20, 50, 10, 30, 10, 20, 100);
        1: set_load(50, 50, 80, 20, 50, 30, 50, 60);
        2: set_load(5, 5, 30, 40, 60, 5, 30, 90);
        3: set_load(10, 10, 20, 20, 80, 40, 60, 30);
        4: set_load(60, 0, 0, 30, 40, 0, 0, 100);
        default: set_load(30, 30, 30, 30, 30, 30, 30, 80);
      endcase
      $display("table_ctrl: random phase %0d", phase);
      drive(3000);
    end
    quiesce();
    $display("table_ctrl: read back every entry");
    read_all();

    // Stored errors from every writer, then read by every reader. A double
    // error stays until rewritten, so the hot entries answer many reads with
    // events, and the events are always taken to keep the queue from filling.
    hot_count = 8;
    percent_store = 20;
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: set_load(20, 20, 50, 20, 40, 20, 30, 100);
        1: set_load(5, 5, 30, 50, 60, 30, 40, 100);
        2: set_load(40, 40, 20, 30, 30, 40, 20, 100);
        default: set_load(10, 10, 60, 60, 80, 10, 60, 100);
      endcase
      $display("table_ctrl: stored error phase %0d", phase);
      drive(4000);
    end
    quiesce();
    percent_store = 0;
    @(negedge clk);
    store_valid = 1'b0;
    hot_count = 0;
    $display("table_ctrl: stored errors taken by write A %0d, B %0d, copy %0d, host %0d,",
             store_takes[0], store_takes[1], store_takes[2], store_takes[3]);
    $display("table_ctrl: read-modify-write back %0d; forced patterns passed over %0d",
             store_takes[4], store_forced_skips);
    for (int client = 0; client < 5; client++) begin
      if (store_takes[client] == 0) begin
        $error("no stored error was taken by write client %0d", client);
        errors++;
      end
    end
    if (store_forced_skips == 0) begin
      $error("no forced pattern met an armed stored error");
      errors++;
    end
    $display("table_ctrl: read back every entry after stored errors");
    read_all();
    if (events_expected.size() != 0) begin
      $error("%0d expected events never came", events_expected.size());
      errors++;
    end

    // Scrub a quiet table: singles are repaired once, the double stays
    $display("table_ctrl: scrubber repair");
    random_injection = 1'b0;
    mark_history();
    for (int addr = 3; addr < DEPTH; addr += 11) begin
      if (model_state[addr] == CLEAN) begin
        inject(addr, (addr == 25) ? 2 : 1);
      end
    end
    strict_events = 1'b0;
    events_seen   = 0;
    scrub_walk(3 * DEPTH * 2, 3);
    drive(20);
    strict_events = 1'b1;
    for (int addr = 0; addr < DEPTH; addr++) begin
      if (model_state[addr] == SINGLE) begin
        model_state[addr] = CLEAN;
      end
    end
    if (events_seen == 0) begin
      $error("scrubber recorded nothing");
      errors++;
    end
    $display("table_ctrl: read back after scrubbing");
    read_all();
    if (events_expected.size() != 0) begin
      $error("%0d expected events never came after scrubbing", events_expected.size());
      errors++;
    end

    // Race writes against scrub write-backs on a few hot entries
    $display("table_ctrl: scrubber write-back race");
    clean_all();
    hot_count = 6;
    for (int round = 0; round < 40; round++) begin
      quiesce();
      strict_events = 1'b1;
      // Rewrite the hot entries, since the scrubber may not have reached them
      @(negedge clk);
      for (int addr = 0; addr < hot_count; addr++) begin
        wa_valid = 1'b1;
        wa_addr  = ADDR_W'(addr);
        wa_data  = random_data();
        do @(negedge clk); while (!wa_fire);
      end
      wa_valid = 1'b0;
      quiesce();
      for (int addr = 0; addr < hot_count; addr++) begin
        inject(addr, 1);
      end
      mark_history();
      strict_events = 1'b0;
      set_load(25, 0, 60, 0, 0, 0, 0, 100);
      fork
        drive(300);
        begin
          repeat (300) begin
            @(negedge clk);
            scrub_tick = 1'b1;
          end
          scrub_tick = 1'b0;
        end
      join
      scrub_tick = 1'b0;
      quiesce();

      // Read the hot entries back before the next round rewrites them
      @(negedge clk);
      for (int addr = 0; addr < hot_count; addr++) begin
        rd_valid = 1'b1;
        rd_addr  = ADDR_W'(addr);
        rd_flip  = 2'b00;
        do @(negedge clk); while (!rd_fire);
      end
      rd_valid = 1'b0;
      drive(8);
      strict_events = 1'b1;
    end
    hot_count = 0;
    clean_all();
    strict_events = 1'b1;
    read_all();
    $display("table_ctrl: %0d writes raced a scrub write-back", scrub_races);
    if (scrub_races == 0) begin
      $error("the race never happened, so the cancellation was not exercised");
      errors++;
    end
    $display("table_ctrl: %0d read-modify-writes overtaken by a write", rmw_cancels);

    // A scrubber write-back that takes a stored error, and one that a write cancels
    scrub_store_case(37, 1'b0, 1'b0);
    scrub_store_case(90, 1'b1, 1'b0);
    scrub_store_case(12, 1'b0, 1'b1);
    scrub_store_case(101, 1'b1, 1'b1);

    // Reset in mid-traffic and initialize again
    $display("table_ctrl: reset under traffic");
    set_load(30, 30, 30, 0, 0, 30, 30, 50);
    drive(50);
    @(negedge clk);
    rst = 1'b1;
    {wa_valid, wb_valid, rd_valid, rmw_valid, host_valid, cw_valid, cr_valid} = '0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    rd_expected.delete();
    cr_expected.delete();
    host_expected.delete();
    events_expected.delete();
    for (int addr = 0; addr < DEPTH; addr++) begin
      model_data[addr]  = '0;
      model_state[addr] = CLEAN;
    end
    rmw_pending  = 1'b0;
    host_waiting = 1'b0;
    while (!init_done) @(negedge clk);
    rd_valid = 1'b1;
    rd_addr  = ADDR_W'(7);
    @(negedge clk);
    if (!rd_fire) begin
      $error("DBA read not accepted in the first cycle after initialization");
      errors++;
    end
    rd_valid = 1'b0;
    quiesce();
    read_all();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
