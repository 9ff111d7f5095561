// Error record unit testbench

`include "eld_defs.vh"

module tb_err;

  localparam int CHANNELS = 4;
  localparam int RECORDS = `ELD_NUM_RECORDS;
  localparam int PORT_RECORDS = `ELD_REC_SLA;
  localparam int TABLES = RECORDS - PORT_RECORDS;

  // Register indices
  localparam int IDX_FR = 0;
  localparam int IDX_CTLR = 1;
  localparam int IDX_STATUS = 2;
  localparam int IDX_ADDR = 3;
  localparam int IDX_MISC0 = 4;
  localparam int IDX_MISC1 = 5;
  localparam int IDX_PFGCTL = 6;
  localparam int IDX_PFGCDN = 7;

  // Class counters of a port record's MISC1
  localparam int CLASSES = 6;

  typedef struct {
    int          rec;
    logic [1:0]  sev;
    logic [7:0]  ierr;
    logic [63:0] addr;
    logic        covered;
  } event_t;

  logic                   clk;
  logic                   rst;
  logic [   CHANNELS-1:0] ev_valid;
  logic [   CHANNELS-1:0] ev_ready;
  logic [ 4*CHANNELS-1:0] ev_record;
  logic [ 2*CHANNELS-1:0] ev_sev;
  logic [ 8*CHANNELS-1:0] ev_ierr;
  logic [64*CHANNELS-1:0] ev_addr;
  logic [   CHANNELS-1:0] ev_covered;
  logic                   rec_req_valid;
  logic                   rec_req_write;
  logic [            3:0] rec_req_record;
  logic [            2:0] rec_req_offset;
  logic [           63:0] rec_req_wdata;
  logic [            7:0] rec_req_wstrb;
  logic                   rec_rsp_valid;
  logic [           63:0] rec_rsp_rdata;
  logic [    RECORDS-1:0] errgsr;
  logic                   irq_fhi;
  logic                   irq_eri;
  logic                   irq_cri;
  logic [     TABLES-1:0] inject_arm;
  logic [     TABLES-1:0] inject_double;
  logic [     TABLES-1:0] store_wait;
  logic [     TABLES-1:0] store_double;
  logic [  17*TABLES-1:0] store_target;
  logic [     TABLES-1:0] store_taken;

  eld_err_records #(
      .NUM_EVENT_CHANNELS(CHANNELS)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev_record     (ev_record),
      .ev_sev        (ev_sev),
      .ev_ierr       (ev_ierr),
      .ev_addr       (ev_addr),
      .ev_covered    (ev_covered),
      .rec_req_valid (rec_req_valid),
      .rec_req_write (rec_req_write),
      .rec_req_record(rec_req_record),
      .rec_req_offset(rec_req_offset),
      .rec_req_wdata (rec_req_wdata),
      .rec_req_wstrb (rec_req_wstrb),
      .rec_rsp_valid (rec_rsp_valid),
      .rec_rsp_rdata (rec_rsp_rdata),
      .errgsr        (errgsr),
      .irq_fhi       (irq_fhi),
      .irq_eri       (irq_eri),
      .irq_cri       (irq_cri),
      .inject_arm    (inject_arm),
      .inject_double(inject_double),
      .store_wait(store_wait),
      .store_double(store_double),
      .store_target(store_target),
      .store_taken(store_taken)
  );

  initial clk = 1'b0;

  bit take_enable = 1'b1;

  // Answer a waiting stored injection now and then, as a table write would
  always @(negedge clk) begin
    for (int t = 0; t < TABLES; t++) begin
      store_taken[t] <= take_enable && store_wait[t] && ($urandom_range(15) == 0);
    end
  end
  always #1 clk = !clk;

  // ------------------------------------------------------------------
  // Reference model of the records, written from the specification
  // ------------------------------------------------------------------
  logic   [ 9:0] m_ctlr          [RECORDS];
  logic          m_av            [RECORDS];
  logic          m_v             [RECORDS];
  logic          m_ue            [RECORDS];
  logic          m_of            [RECORDS];
  logic          m_mv            [RECORDS];
  logic          m_ce            [RECORDS];
  logic          m_de            [RECORDS];
  logic   [ 1:0] m_uet           [RECORDS];
  logic          m_ci            [RECORDS];
  logic   [ 7:0] m_ierr          [RECORDS];
  logic   [ 7:0] m_serr          [RECORDS];
  logic   [63:0] m_addr          [RECORDS];
  logic   [ 7:0] m_count         [RECORDS];
  logic          m_ofo           [RECORDS];
  logic   [ 7:0] m_class         [RECORDS] [CLASSES];
  logic          m_armed         [RECORDS];
  logic   [ 2:0] m_kind          [RECORDS];
  logic   [31:0] m_cdn           [RECORDS];
  logic   [31:0] m_countdown     [RECORDS];
  logic          m_pending       [RECORDS];
  logic   [16:0] m_target        [RECORDS];

  // Event pipeline of the model: offered, merged, applied
  event_t        stage_a         [      $];
  event_t        stage_b         [      $];

  // Registered outputs of the model
  logic          m_irq_fhi;
  logic          m_irq_eri;
  logic          m_irq_cri;
  logic   [TABLES-1:0] m_inject_arm;
  logic   [TABLES-1:0] m_inject_double;
  logic          m_rsp_valid;
  logic   [63:0] m_rsp_rdata;

  int            errors;
  int            checks;
  int            events_offered;
  logic   [63:0] last_read;

  function automatic bit is_port(int r);
    return r < PORT_RECORDS;
  endfunction

  function automatic logic [7:0] serr_of(int r);
    case (r)
      `ELD_REC_SLA: return `ELD_SERR_SLA;
      `ELD_REC_REPORT: return `ELD_SERR_REPORT;
      `ELD_REC_STATE: return `ELD_SERR_STATE;
      `ELD_REC_ONU: return `ELD_SERR_ONU;
      `ELD_REC_HINT: return `ELD_SERR_HINT;
      default: return `ELD_SERR_PORT;
    endcase
  endfunction

  function automatic logic [31:0] m_status(int r);
    logic [31:0] s;
    s = 32'd0;
    s[31] = m_av[r];
    s[30] = m_v[r];
    s[29] = m_ue[r];
    s[27] = m_of[r];
    s[26] = m_mv[r];
    s[25:24] = m_ce[r] ? 2'b10 : 2'b00;
    s[23] = m_de[r];
    s[21:20] = m_uet[r];
    s[19] = m_ci[r];
    s[15:8] = m_ierr[r];
    s[7:0] = m_serr[r];
    return s;
  endfunction

  function automatic logic [63:0] m_read(int r, int index);
    logic [63:0] d;
    d = 64'd0;
    case (index)
      IDX_FR: d = is_port(r) ? 64'h3AD : 64'h1AD;
      IDX_CTLR: d = {54'd0, m_ctlr[r]};
      IDX_STATUS: d = {32'd0, m_status(r)};
      IDX_ADDR: d = m_addr[r];
      IDX_MISC0: begin
        d[39:32] = m_count[r];
        d[47] = m_ofo[r];
      end
      IDX_MISC1: begin
        if (is_port(r)) begin
          for (int k = 0; k < CLASSES; k++) d[8*k+:8] = m_class[r][k];
        end else begin
          d[16:0] = m_target[r];
        end
      end
      IDX_PFGCTL: d = {59'd0, m_pending[r], m_kind[r], m_armed[r]};
      default: d = {32'd0, m_cdn[r]};
    endcase
    return d;
  endfunction

  function automatic int rank_of(logic [1:0] sev);
    return int'(sev);
  endfunction

  function automatic int m_recorded_rank(int r);
    if (m_ci[r]) return 3;
    if (m_ue[r]) return 2;
    if (m_de[r]) return 1;
    if (m_ce[r]) return 0;
    return -1;
  endfunction

  // One event, recorded as the specification's Recording section states
  function automatic void m_record(event_t e);
    int r;
    r = e.rec;
    if (e.sev == `ELD_SEV_CE) begin
      if (m_count[r] == 8'd255) m_ofo[r] = 1'b1;
      m_count[r] = m_count[r] + 8'd1;
      if (is_port(r) && e.ierr >= `ELD_IERR_MISSING && e.ierr <= `ELD_IERR_RATE_MISMATCH) begin
        if (m_class[r][e.ierr-8'h10] != 8'hFF) begin
          m_class[r][e.ierr-8'h10] = m_class[r][e.ierr-8'h10] + 8'd1;
        end
      end
    end
    if (!m_ctlr[r][0]) return;
    if (!m_v[r]) begin
      m_v[r] = 1'b1;
      m_mv[r] = 1'b1;
      m_av[r] = 1'b1;
      m_of[r] = 1'b0;
      m_ierr[r] = e.ierr;
      m_serr[r] = serr_of(r);
      m_addr[r] = e.addr;
      m_uet[r] = (e.sev == `ELD_SEV_UE && !e.covered) ? 2'b00 : 2'b01;
    end else begin
      m_of[r] = 1'b1;
      m_mv[r] = 1'b1;
      if (rank_of(e.sev) > m_recorded_rank(r)) begin
        m_ierr[r] = e.ierr;
        m_serr[r] = serr_of(r);
        m_addr[r] = e.addr;
        m_av[r]   = 1'b1;
      end
      if (e.sev == `ELD_SEV_UE && !e.covered) m_uet[r] = 2'b00;
    end
    case (e.sev)
      `ELD_SEV_CE: m_ce[r] = 1'b1;
      `ELD_SEV_DE: m_de[r] = 1'b1;
      `ELD_SEV_UE: m_ue[r] = 1'b1;
      default: m_ci[r] = 1'b1;
    endcase
  endfunction

  function automatic logic [63:0] strobe_merge(logic [63:0] old, logic [63:0] data,
                                               logic [7:0] strb);
    logic [63:0] d;
    for (int b = 0; b < 8; b++) d[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return d;
  endfunction

  // One register write, as the Register map and Clearing sections state
  function automatic void m_write(int r, int index, logic [63:0] data, logic [7:0] strb);
    logic [63:0] m;
    logic [63:0] w;
    bit ignored;
    m = strobe_merge(m_read(r, index), data, strb);
    case (index)
      IDX_CTLR: m_ctlr[r] = m[9:0] & 10'h30D;
      IDX_STATUS: begin
        w = strobe_merge(64'd0, data, strb);
        ignored = (m_v[r] && !w[30]) || (m_ue[r] && !w[29]) || (m_de[r] && !w[23]) ||
                  (m_of[r] && !w[27]) || (m_ci[r] && !w[19]) || (m_ce[r] && !w[25]);
        if (!ignored) begin
          if (w[31]) m_av[r] = 1'b0;
          if (w[29]) m_ue[r] = 1'b0;
          if (w[27]) m_of[r] = 1'b0;
          if (w[26]) m_mv[r] = 1'b0;
          if (w[25]) m_ce[r] = 1'b0;
          if (w[23]) m_de[r] = 1'b0;
          if (w[21]) m_uet[r][1] = 1'b0;
          if (w[20]) m_uet[r][0] = 1'b0;
          if (w[19]) m_ci[r] = 1'b0;
          if (w[30]) begin
            m_v[r] = 1'b0;
            m_ierr[r] = 8'd0;
            m_serr[r] = 8'd0;
            m_uet[r] = 2'b00;
          end
        end
      end
      IDX_ADDR: m_addr[r] = m;
      IDX_MISC0: begin
        m_count[r] = m[39:32];
        m_ofo[r]   = m[47];
      end
      IDX_MISC1: begin
        if (is_port(r)) for (int k = 0; k < CLASSES; k++) m_class[r][k] = m[8*k+:8];
        else m_target[r] = m[16:0];
      end
      IDX_PFGCTL: begin
        m_pending[r] = 0;
        m_kind[r] = m[3:1];
        if (strb[0]) begin
          m_armed[r] = data[0];
          if (data[0]) m_countdown[r] = m_cdn[r];
        end
      end
      IDX_PFGCDN: m_cdn[r] = m[31:0];
      default: ;
    endcase
  endfunction

  function automatic void m_reset();
    for (int r = 0; r < RECORDS; r++) begin
      m_ctlr[r] = 10'h30D;
      m_av[r] = 0;
      m_v[r] = 0;
      m_ue[r] = 0;
      m_of[r] = 0;
      m_mv[r] = 0;
      m_ce[r] = 0;
      m_de[r] = 0;
      m_uet[r] = 0;
      m_ci[r] = 0;
      m_ierr[r] = 0;
      m_serr[r] = 0;
      m_addr[r] = 0;
      m_count[r] = 0;
      m_ofo[r] = 0;
      for (int k = 0; k < CLASSES; k++) m_class[r][k] = 0;
      m_armed[r] = 0;
      m_kind[r] = 0;
      m_cdn[r] = 0;
      m_countdown[r] = 0;
      m_pending[r] = 0;
      m_target[r] = 0;
    end
    stage_a.delete();
    stage_b.delete();
    m_irq_fhi = 0;
    m_irq_eri = 0;
    m_irq_cri = 0;
    m_inject_arm = 0;
    m_inject_double = 0;
    m_rsp_valid = 0;
  endfunction

  function automatic void fail(string what);
    $error("%s", what);
    errors++;
  endfunction

  // Advance the model by one clock edge and compare the outputs
  always @(posedge clk) begin
    bit fire[RECORDS];
    bit fhi;
    bit eri;
    bit cri;
    logic [63:0] read_value;
    event_t pending[$];
    event_t e;
    if (rst) begin
      m_reset();
    end else begin
      // Compare registered outputs
      checks++;
      if ({irq_fhi, irq_eri, irq_cri} !== {m_irq_fhi, m_irq_eri, m_irq_cri}) begin
        fail($sformatf(
             "irq fhi/eri/cri %b%b%b, expected %b%b%b",
             irq_fhi,
             irq_eri,
             irq_cri,
             m_irq_fhi,
             m_irq_eri,
             m_irq_cri
             ));
      end
      for (int r = 0; r < RECORDS; r++) begin
        if (errgsr[r] !== m_v[r])
          fail($sformatf("ERRGSR bit %0d is %b, expected %b", r, errgsr[r], m_v[r]));
      end
      if (inject_arm !== m_inject_arm || (inject_arm & inject_double) !==
          (m_inject_arm & m_inject_double)) begin
        fail($sformatf(
             "inject_arm %b double %b, expected %b %b",
             inject_arm,
             inject_double,
             m_inject_arm,
             m_inject_double
             ));
      end
      for (int t = 0; t < TABLES; t++) begin
        if (store_wait[t] !== m_pending[PORT_RECORDS+t] ||
            store_target[17*t+:17] !== m_target[PORT_RECORDS+t] ||
            (store_wait[t] && store_double[t] !== (m_kind[PORT_RECORDS+t] == 4))) begin
          fail($sformatf(
               "table %0d store wait %b double %b target %h, expected %b %b %h",
               t,
               store_wait[t],
               store_double[t],
               store_target[17*t+:17],
               m_pending[PORT_RECORDS+t],
               m_kind[PORT_RECORDS+t] == 4,
               m_target[PORT_RECORDS+t]
               ));
        end
      end
      if (rec_rsp_valid !== m_rsp_valid) begin
        fail($sformatf("rec_rsp_valid %b, expected %b", rec_rsp_valid, m_rsp_valid));
      end else if (m_rsp_valid && rec_rsp_rdata !== m_rsp_rdata) begin
        fail($sformatf("record read %h, expected %h", rec_rsp_rdata, m_rsp_rdata));
      end
      if (ev_ready !== {CHANNELS{1'b1}}) fail("ev_ready low outside reset");

      // Interrupt conditions from the state before the edge
      fhi = 0;
      eri = 0;
      cri = 0;
      for (int r = 0; r < RECORDS; r++) begin
        fhi |= (m_v[r] && (m_ue[r] || m_de[r]) && m_ctlr[r][3]) || (m_ofo[r] && m_ctlr[r][8]);
        eri |= m_v[r] && m_ue[r] && m_uet[r] == 2'b00 && m_ctlr[r][2];
        cri |= m_ci[r] && m_ctlr[r][9];
      end
      m_irq_fhi   = fhi;
      m_irq_eri   = eri;
      m_irq_cri   = cri;

      // Reads see the state before the edge
      m_rsp_valid = rec_req_valid;
      if (rec_req_valid && !rec_req_write) begin
        read_value  = m_read(rec_req_record, rec_req_offset);
        m_rsp_rdata = read_value;
      end else begin
        m_rsp_rdata = 64'd0;
      end

      // Countdown, then the register write, then the events
      for (int r = 0; r < RECORDS; r++) begin
        fire[r] = m_armed[r] && m_countdown[r] == 0;
        if (m_armed[r]) begin
          if (fire[r]) m_armed[r] = 0;
          else m_countdown[r] = m_countdown[r] - 1;
        end
      end
      // A table's taken write ends the wait, and a fire of kind 3 or 4 starts one
      for (int t = 0; t < TABLES; t++) begin
        if (store_taken[t]) m_pending[PORT_RECORDS+t] = 0;
        if (fire[PORT_RECORDS+t] && (m_kind[PORT_RECORDS+t] == 3 || m_kind[PORT_RECORDS+t] == 4))
          m_pending[PORT_RECORDS+t] = 1;
      end
      if (rec_req_valid && rec_req_write) begin
        m_write(rec_req_record, rec_req_offset, rec_req_wdata, rec_req_wstrb);
      end
      foreach (stage_b[i]) m_record(stage_b[i]);

      // Move the pipeline and add this edge's offers and injections
      stage_b = stage_a;
      pending.delete();
      for (int c = 0; c < CHANNELS; c++) begin
        if (ev_valid[c]) begin
          e.rec = ev_record[4*c+:4];
          e.sev = ev_sev[2*c+:2];
          e.ierr = ev_ierr[8*c+:8];
          e.addr = ev_addr[64*c+:64];
          e.covered = ev_covered[c];
          pending.push_back(e);
        end
      end
      m_inject_arm = 0;
      m_inject_double = 0;
      for (int r = 0; r < RECORDS; r++) begin
        if (fire[r] && is_port(r) && m_kind[r] >= 1 && m_kind[r] <= 4) begin
          e.rec = r;
          e.sev = (m_kind[r] == 1) ? `ELD_SEV_CE : (m_kind[r] == 2) ? `ELD_SEV_UE :
                  (m_kind[r] == 3) ? `ELD_SEV_DE : `ELD_SEV_CI;
          e.ierr = `ELD_IERR_INJECTED;
          e.addr = 64'd0;
          e.covered = 1'b0;
          pending.push_back(e);
        end
        if (fire[r] && !is_port(r) && (m_kind[r] == 1 || m_kind[r] == 2)) begin
          m_inject_arm[r-PORT_RECORDS] = 1'b1;
          m_inject_double[r-PORT_RECORDS] = (m_kind[r] == 2);
        end
      end
      // Injected events of one edge follow the channels in lane order
      stage_a = pending;
    end
  end

  // ------------------------------------------------------------------
  // Drivers
  // ------------------------------------------------------------------
  task automatic idle_inputs();
    ev_valid = '0;
    rec_req_valid = 1'b0;
    rec_req_write = 1'b0;
  endtask

  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  // Put one event on a channel for the coming edge
  task automatic put_event(int c, int rec, logic [1:0] sev, logic [7:0] ierr,
                           logic [63:0] addr = 64'd0, logic covered = 1'b0);
    ev_valid[c] = 1'b1;
    ev_record[4*c+:4] = rec[3:0];
    ev_sev[2*c+:2] = sev;
    ev_ierr[8*c+:8] = ierr;
    ev_addr[64*c+:64] = addr;
    ev_covered[c] = covered;
    events_offered++;
  endtask

  task automatic put_write(int rec, int index, logic [63:0] data, logic [7:0] strb = 8'hFF);
    rec_req_valid  = 1'b1;
    rec_req_write  = 1'b1;
    rec_req_record = rec[3:0];
    rec_req_offset = index[2:0];
    rec_req_wdata  = data;
    rec_req_wstrb  = strb;
  endtask

  task automatic put_read(int rec, int index);
    rec_req_valid  = 1'b1;
    rec_req_write  = 1'b0;
    rec_req_record = rec[3:0];
    rec_req_offset = index[2:0];
    rec_req_wdata  = $urandom();
    rec_req_wstrb  = $urandom();
  endtask

  task automatic one_event(int rec, logic [1:0] sev, logic [7:0] ierr, logic [63:0] addr = 0,
                           logic covered = 0);
    put_event($urandom_range(CHANNELS - 1), rec, sev, ierr, addr, covered);
    step();
  endtask

  task automatic write_reg(int rec, int index, logic [63:0] data, logic [7:0] strb = 8'hFF);
    put_write(rec, index, data, strb);
    step();
  endtask

  task automatic read_reg(int rec, int index, output logic [63:0] data);
    put_read(rec, index);
    step();
    data = rec_rsp_rdata;
    last_read = data;
  endtask

  // Let the pipeline drain and compare every register of every record
  task automatic check_all(string label);
    logic [63:0] data;
    int start_errors;
    start_errors = errors;
    step(4);
    for (int r = 0; r < RECORDS; r++) begin
      for (int i = 0; i < 8; i++) read_reg(r, i, data);
    end
    step(2);
    if (errors != start_errors) $display("  %s: %0d mismatches", label, errors - start_errors);
    else $display("  %s: all records match", label);
  endtask

  task automatic clear_record(int rec);
    logic [63:0] data;
    step(3);
    read_reg(rec, IDX_STATUS, data);
    write_reg(rec, IDX_STATUS, data);
  endtask

  task automatic clear_all();
    logic [63:0] data;
    step(3);
    for (int r = 0; r < RECORDS; r++) begin
      read_reg(r, IDX_STATUS, data);
      write_reg(r, IDX_STATUS, data);
      write_reg(r, IDX_MISC0, 64'd0);
      write_reg(r, IDX_ADDR, 64'd0);
      if (is_port(r)) write_reg(r, IDX_MISC1, 64'd0);
      write_reg(r, IDX_CTLR, 64'h30D);
    end
  endtask

  function automatic logic [7:0] random_code(int rec, logic [1:0] sev);
    logic [7:0] port_ce[12] = '{
        8'h01,
        8'h02,
        8'h03,
        8'h04,
        8'h05,
        8'h06,
        8'h10,
        8'h11,
        8'h12,
        8'h13,
        8'h14,
        8'h15
    };
    if (rec >= PORT_RECORDS) return (sev == `ELD_SEV_CE) ? 8'h01 : 8'($urandom_range(5, 2));
    case (sev)
      `ELD_SEV_CE: return port_ce[$urandom_range(11)];
      `ELD_SEV_DE: return 8'h20;
      `ELD_SEV_UE: return 8'($urandom_range(8'h36, 8'h30));
      default: return 8'h40;
    endcase
  endfunction

  function automatic logic [63:0] random_addr();
    return {$urandom(), $urandom()};
  endfunction

  // ------------------------------------------------------------------
  // Scenarios
  // ------------------------------------------------------------------
  task automatic test_reset_values();
    logic [63:0] data;
    $display("reset values");
    check_all("reset values");
    // Thirteen records: eight ports, then the SLA, report, state, ONU and hint tables
    if (RECORDS != 13 || TABLES != 5) fail($sformatf("%0d records, %0d tables", RECORDS, TABLES));
    for (int r = 0; r < 13; r++) begin
      read_reg(r, IDX_FR, data);
      if (data !== ((r < 8) ? 64'h3AD : 64'h1AD)) fail($sformatf("record %0d FR %h", r, data));
    end
  endtask

  // The hint table's record records with source 6 and arms the hint table
  task automatic test_hint_record();
    logic [63:0] data;
    $display("hint table record");
    one_event(12, `ELD_SEV_UE, 8'h02, 64'h1_1405);
    step(4);
    read_reg(12, IDX_STATUS, data);
    if (data[7:0] !== 8'd6 || data[15:8] !== 8'h02 || !data[30] || !data[29]) begin
      fail($sformatf("hint record STATUS %h", data));
    end
    read_reg(12, IDX_ADDR, data);
    if (data !== 64'h1_1405) fail($sformatf("hint record ADDR %h", data));
    if (errgsr !== 13'h1000) fail($sformatf("ERRGSR %h after a hint table error", errgsr));
    clear_record(12);

    // Kind 4 waits for the target {slot 1, port 5, local 5} on the fifth vector
    write_reg(12, IDX_MISC1, 64'hFFFF_FFFF_FFFF_5405);
    read_reg(12, IDX_MISC1, data);
    if (data !== 64'h1_5405) fail($sformatf("hint record MISC1 %h", data));
    write_reg(12, IDX_PFGCDN, 64'd3);
    write_reg(12, IDX_PFGCTL, 64'h9);
    take_enable = 1'b0;
    step(8);
    read_reg(12, IDX_PFGCTL, data);
    if (data !== 64'h18) fail($sformatf("hint record PFGCTL %h", data));
    if (!store_wait[4]) fail("no wait on the hint table's vector");
    if (store_target[84:68] !== 17'h1_5405 || !store_double[4]) begin
      fail($sformatf("hint target %h double %b", store_target[84:68], store_double[4]));
    end
    write_reg(12, IDX_PFGCTL, 64'h0);
    step(2);
    if (store_wait[4]) fail("PFGCTL write left the hint wait");
    take_enable = 1'b1;

    // Kinds 1 and 2 pulse the hint table's arm
    write_reg(12, IDX_PFGCDN, 64'd0);
    write_reg(12, IDX_PFGCTL, 64'h5);
    step(4);
    write_reg(12, IDX_PFGCTL, 64'h3);
    step(4);
    check_all("hint table record");
    clear_all();
  endtask

  task automatic test_severities();
    $display("every severity on every record");
    for (int r = 0; r < RECORDS; r++) begin
      for (int s = 0; s < 4; s++) begin
        one_event(r, 2'(s), random_code(r, 2'(s)), random_addr(), s == 2 ? 1'($urandom) : 1'b0);
        step(4);
        if (!errgsr[r]) fail($sformatf("record %0d not valid after severity %0d", r, s));
        clear_record(r);
      end
    end
    check_all("severities");
  endtask

  task automatic test_replacement();
    logic [1:0] order[4][4] = '{
        '{`ELD_SEV_CE, `ELD_SEV_DE, `ELD_SEV_UE, `ELD_SEV_CI},
        '{`ELD_SEV_CI, `ELD_SEV_UE, `ELD_SEV_DE, `ELD_SEV_CE},
        '{`ELD_SEV_DE, `ELD_SEV_CE, `ELD_SEV_CI, `ELD_SEV_UE},
        '{`ELD_SEV_UE, `ELD_SEV_UE, `ELD_SEV_CE, `ELD_SEV_DE}
    };
    $display("replacement and overflow");
    for (int r = 0; r < RECORDS; r += 3) begin
      for (int o = 0; o < 4; o++) begin
        for (int i = 0; i < 4; i++) begin
          one_event(r, order[o][i], random_code(r, order[o][i]), random_addr(), 1'($urandom));
          step(i);
        end
        check_all($sformatf("record %0d order %0d", r, o));
        clear_record(r);
      end
    end
  endtask

  task automatic test_ce_counter();
    $display("CE counter wrap and OFO, class counters");
    // Count past 255 with recording disabled, then enabled
    write_reg(3, IDX_CTLR, 64'h30C);
    for (int i = 0; i < 250; i++) one_event(3, `ELD_SEV_CE, 8'h01);
    check_all("250 CEs with ED clear");
    write_reg(3, IDX_CTLR, 64'h30D);
    for (int i = 0; i < 10; i++) begin
      put_event(0, 3, `ELD_SEV_CE, 8'h10 + 8'(i % 5));
      if (i % 2 == 0) put_event(2, 3, `ELD_SEV_CE, 8'h11, random_addr());
      step();
    end
    check_all("wrap with OFO");
    // Saturate a class counter
    for (int i = 0; i < 140; i++) begin
      put_event(0, 5, `ELD_SEV_CE, `ELD_IERR_LATE, random_addr());
      put_event(1, 5, `ELD_SEV_CE, `ELD_IERR_EARLY, random_addr());
      put_event(3, 5, `ELD_SEV_CE, `ELD_IERR_LATE, random_addr());
      step();
    end
    check_all("class counters saturate");
    // Table records keep no class counters
    for (int i = 0; i < 3; i++) one_event(9, `ELD_SEV_CE, 8'h12);
    write_reg(9, IDX_MISC1, 64'hFFFF_FFFF_FFFF);
    check_all("table record MISC1");
    clear_all();
  endtask

  // Read a port record's MISC1 and compare the rate mismatch counter with a count
  task automatic expect_rate_count(int rec, logic [7:0] count, string label);
    logic [63:0] data;
    step(4);
    read_reg(rec, IDX_MISC1, data);
    if (data[47:40] !== count || data[63:48] !== 16'd0) begin
      fail($sformatf("%s: record %0d MISC1 %h, rate mismatch counter expected %0d", label, rec, data,
                     count));
    end
  endtask

  task automatic test_rate_mismatch();
    logic [63:0] data;
    $display("rate mismatch class counter");
    // Count single events and four channels in one cycle
    for (int i = 0; i < 3; i++) one_event(2, `ELD_SEV_CE, `ELD_IERR_RATE_MISMATCH, random_addr());
    expect_rate_count(2, 8'd3, "three events");
    for (int c = 0; c < CHANNELS; c++) put_event(c, 2, `ELD_SEV_CE, `ELD_IERR_RATE_MISMATCH);
    step();
    expect_rate_count(2, 8'd7, "four in one cycle");
    // Other classes and other severities of the code leave it alone
    put_event(0, 2, `ELD_SEV_CE, `ELD_IERR_LATE);
    put_event(1, 2, `ELD_SEV_CE, `ELD_IERR_MISSING);
    put_event(2, 2, `ELD_SEV_DE, `ELD_IERR_RATE_MISMATCH);
    put_event(3, 2, `ELD_SEV_UE, `ELD_IERR_RATE_MISMATCH);
    step();
    one_event(2, `ELD_SEV_CE, `ELD_IERR_RPT_CLAMP);
    expect_rate_count(2, 8'd7, "other codes and severities");
    check_all("rate mismatch counted");
    // Count with recording disabled and beside a recorded error
    write_reg(2, IDX_CTLR, 64'h30C);
    for (int i = 0; i < 5; i++) one_event(2, `ELD_SEV_CE, `ELD_IERR_RATE_MISMATCH);
    write_reg(2, IDX_CTLR, 64'h30D);
    expect_rate_count(2, 8'd12, "ED clear");
    // Saturate at 255 with every channel, then hold
    for (int i = 0; i < 70; i++) begin
      for (int c = 0; c < CHANNELS; c++) put_event(c, 6, `ELD_SEV_CE, `ELD_IERR_RATE_MISMATCH);
      step();
    end
    expect_rate_count(6, 8'hFF, "saturate");
    one_event(6, `ELD_SEV_CE, `ELD_IERR_RATE_MISMATCH);
    expect_rate_count(6, 8'hFF, "hold at 255");
    check_all("rate mismatch saturates");
    // Write and read back bits 47:40 whole and by byte strobe
    write_reg(4, IDX_MISC1, 64'hFFFF_A5C3_0102_0304);
    expect_rate_count(4, 8'hA5, "write all bytes");
    read_reg(4, IDX_MISC1, data);
    if (data !== 64'h0000_A5C3_0102_0304) fail($sformatf("MISC1 read back %h", data));
    write_reg(4, IDX_MISC1, 64'h0000_7E00_0000_0000, 8'h20);
    read_reg(4, IDX_MISC1, data);
    if (data !== 64'h0000_7EC3_0102_0304) fail($sformatf("MISC1 byte 5 write read back %h", data));
    write_reg(4, IDX_MISC1, 64'h0000_0000_FFFF_FFFF, 8'hDF);
    expect_rate_count(4, 8'h7E, "byte 5 kept without its strobe");
    // Count on from a written value up to saturation
    write_reg(4, IDX_MISC1, 64'h0000_FD00_0000_0000);
    for (int i = 0; i < 4; i++) one_event(4, `ELD_SEV_CE, `ELD_IERR_RATE_MISMATCH);
    expect_rate_count(4, 8'hFF, "count on from 253");
    // A write in the cycle of an event takes the event on top
    for (int c = 0; c < 2; c++) put_event(c, 5, `ELD_SEV_CE, `ELD_IERR_RATE_MISMATCH);
    put_write(5, IDX_MISC1, 64'h0000_1000_0000_0000);
    step();
    expect_rate_count(5, 8'h12, "write with events");
    // Table records keep no class counters
    one_event(10, `ELD_SEV_CE, `ELD_IERR_RATE_MISMATCH);
    write_reg(10, IDX_MISC1, 64'hFFFF_FFFF_FFFF_FFFF);
    check_all("rate mismatch write and read-back");
    clear_all();
  endtask

  task automatic test_uet_and_irq();
    $display("UET and interrupts");
    one_event(1, `ELD_SEV_UE, `ELD_IERR_BUF_OVERFLOW, random_addr(), 1'b1);
    check_all("covered UE");
    one_event(1, `ELD_SEV_UE, `ELD_IERR_ALLOC_DROPPED, random_addr(), 1'b0);
    check_all("uncovered UE after covered");
    one_event(2, `ELD_SEV_CE, 8'h01);
    one_event(2, `ELD_SEV_UE, `ELD_IERR_BUF_OVERFLOW, random_addr(), 1'b1);
    check_all("covered UE after CE");
    one_event(4, `ELD_SEV_CI, `ELD_IERR_ROGUE, random_addr());
    one_event(6, `ELD_SEV_DE, `ELD_IERR_POISONED, random_addr());
    // Walk every interrupt enable combination
    for (int c = 0; c < 32; c++) begin
      logic [9:0] ctlr;
      ctlr = {c[4], c[3], 4'b0, c[2], c[1], 1'b0, c[0]};
      for (int r = 0; r < RECORDS; r++) write_reg(r, IDX_CTLR, {54'd0, ctlr}, 8'h03);
      step(3);
    end
    check_all("interrupt enables");
    // Byte strobes on CTLR keep the other byte
    write_reg(0, IDX_CTLR, 64'h0, 8'h02);
    write_reg(1, IDX_CTLR, 64'hFFFF_FFFF_FFFF_FFFF, 8'h01);
    check_all("CTLR strobes");
    clear_all();
  endtask

  task automatic test_clear_rules();
    logic [63:0] data;
    $display("clear rules");
    one_event(7, `ELD_SEV_UE, `ELD_IERR_MAP_WITHHELD, random_addr());
    one_event(7, `ELD_SEV_CE, 8'h02);
    step(4);
    read_reg(7, IDX_STATUS, data);
    // A write with a 0 in a set syndrome bit is ignored whole
    write_reg(7, IDX_STATUS, data & ~(64'd1 << 29));
    write_reg(7, IDX_STATUS, data & ~(64'd1 << 27));
    write_reg(7, IDX_STATUS, data & ~(64'd1 << 25));
    write_reg(7, IDX_STATUS, data & ~(64'd1 << 30));
    check_all("ignored writes");
    // A strobe that drops the byte with V acts as a zero there
    write_reg(7, IDX_STATUS, 64'hFFFF_FFFF, 8'hF7);
    check_all("partial strobe ignored");
    write_reg(7, IDX_STATUS, data);
    check_all("write-back clears");
    // Writes to an empty record clear AV and MV only where written
    one_event(8, `ELD_SEV_CE, 8'h01, random_addr());
    step(4);
    write_reg(8, IDX_STATUS, 64'h4700_0000);
    check_all("clear leaves AV");
    write_reg(8, IDX_STATUS, 64'h8000_0000);
    check_all("clear AV");
    // ADDR and MISC0 are plain RW with byte strobes
    write_reg(10, IDX_ADDR, 64'h0123_4567_89AB_CDEF);
    write_reg(10, IDX_ADDR, 64'hFFFF_FFFF_FFFF_FFFF, 8'h81);
    write_reg(10, IDX_MISC0, 64'h0000_80FE_0000_0000);
    one_event(10, `ELD_SEV_CE, 8'h01);
    one_event(10, `ELD_SEV_CE, 8'h01);
    write_reg(0, IDX_FR, 64'd0);
    check_all("RW registers");
    clear_all();
  endtask

  // A write-back clear meeting a new error, the error offered off cycles after the write
  task automatic test_race();
    logic [63:0] data;
    logic [ 1:0] sevs [3] = '{`ELD_SEV_CE, `ELD_SEV_UE, `ELD_SEV_CI};
    $display("write-back clear racing a new error");
    for (int s = 0; s < 3; s++) begin
      for (int off = -3; off <= 3; off++) begin
        int start_errors;
        start_errors = errors;
        one_event(1, `ELD_SEV_DE, `ELD_IERR_POISONED, random_addr());
        step(4);
        read_reg(1, IDX_STATUS, data);
        step(2);
        for (int t = -3; t <= 3; t++) begin
          if (t == 0) put_write(1, IDX_STATUS, data);
          if (t == off) put_event(0, 1, sevs[s], random_code(1, sevs[s]), random_addr());
          step();
        end
        step(4);
        read_reg(1, IDX_STATUS, data);
        $display("  severity %0d offset %0d: STATUS %h (V %b OF %b)%s", s, off, data[31:0],
                 data[30], data[27], errors == start_errors ? "" : " mismatch");
        clear_record(1);
      end
    end
    check_all("race");
  endtask

  task automatic test_same_cycle();
    $display("two and three sources in one cycle");
    // Two CEs into an empty record
    put_event(0, 2, `ELD_SEV_CE, 8'h10, random_addr());
    put_event(3, 2, `ELD_SEV_CE, 8'h13, random_addr());
    step();
    check_all("two CEs");
    clear_record(2);
    // Three sources, most severe in the middle channel
    put_event(0, 2, `ELD_SEV_DE, 8'h20, random_addr());
    put_event(1, 2, `ELD_SEV_CI, 8'h40, random_addr());
    put_event(2, 2, `ELD_SEV_UE, 8'h31, random_addr());
    step();
    check_all("three sources");
    clear_record(2);
    // Equal severities keep the lowest channel
    put_event(3, 11, `ELD_SEV_UE, 8'h02, random_addr());
    put_event(1, 11, `ELD_SEV_UE, 8'h03, random_addr(), 1'b1);
    put_event(2, 11, `ELD_SEV_CE, 8'h01, random_addr());
    step();
    check_all("equal severities");
    // Into a record already valid, more severe and less severe
    put_event(0, 11, `ELD_SEV_CE, 8'h01, random_addr());
    put_event(1, 11, `ELD_SEV_CE, 8'h01, random_addr());
    put_event(2, 5, `ELD_SEV_CE, 8'h14, random_addr());
    step();
    check_all("into a valid record");
    // Four channels into four records and all into one
    for (int c = 0; c < CHANNELS; c++) put_event(c, c + 4, `ELD_SEV_UE, 8'h33, random_addr());
    step();
    for (int c = 0; c < CHANNELS; c++) put_event(c, 6, 2'(c), random_code(6, 2'(c)), random_addr());
    step();
    check_all("all channels");
    clear_all();
  endtask

  task automatic test_injection();
    $display("fault injection");
    // Port records: every kind, several countdowns
    for (int k = 0; k < 8; k++) begin
      int r;
      r = k % PORT_RECORDS;
      write_reg(r, IDX_PFGCDN, 64'(k * 3));
      write_reg(r, IDX_PFGCTL, {60'd0, 3'(k), 1'b1});
      step(k * 3 + 6);
    end
    check_all("port injection");
    clear_all();
    // Table records: arm pulses for kinds 1 and 2, a wait for a stored write for 3 and 4
    for (int k = 1; k <= 4; k++) begin
      for (int r = PORT_RECORDS; r < RECORDS; r++) begin
        write_reg(r, IDX_MISC1, {$urandom(), $urandom()});
        write_reg(r, IDX_PFGCDN, 64'(r + k));
        write_reg(r, IDX_PFGCTL, {60'd0, 3'(k), 1'b1});
      end
      step(40);
    end
    check_all("table injection");
    // A PFGCTL write drops a wait, and a new target moves it
    for (int r = PORT_RECORDS; r < RECORDS; r++) begin
      write_reg(r, IDX_PFGCDN, 64'd2);
      write_reg(r, IDX_PFGCTL, {60'd0, 3'(3 + r % 2), 1'b1});
    end
    step(8);
    write_reg(PORT_RECORDS, IDX_MISC1, 64'h1_2345);
    write_reg(PORT_RECORDS + 1, IDX_PFGCTL, 64'h0);
    step(4);
    check_all("stored injection wait");
    // Disarm before zero and rearm while counting
    write_reg(2, IDX_PFGCDN, 64'd20);
    write_reg(2, IDX_PFGCTL, 64'h5);
    step(5);
    write_reg(2, IDX_PFGCTL, 64'h4);
    step(30);
    write_reg(2, IDX_PFGCTL, 64'h5);
    step(10);
    write_reg(2, IDX_PFGCTL, 64'h5);
    step(30);
    // Countdown of zero fires at once
    write_reg(9, IDX_PFGCDN, 64'd0);
    write_reg(9, IDX_PFGCTL, 64'h5);
    step(5);
    check_all("disarm and rearm");
    clear_all();
  endtask

  // Random events and register traffic against the model
  task automatic test_random(int cycles);
    logic [63:0] data;
    $display("random traffic, %0d cycles", cycles);
    for (int n = 0; n < cycles; n++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if ($urandom_range(99) < 15) begin
          int r;
          logic [1:0] s;
          r = ($urandom_range(3) == 0) ? $urandom_range(RECORDS - 1) : $urandom_range(3);
          s = 2'($urandom_range(3));
          put_event(c, r, s, random_code(r, s), random_addr(), 1'($urandom));
        end
      end
      case ($urandom_range(
          19
      ))
        0: put_read($urandom_range(RECORDS - 1), $urandom_range(7));
        1: begin
          // Write back the last value read, or all ones with V and CI alike
          data = ($urandom_range(1) == 0) ? last_read : 64'hFFFF_FFFF_FFFF_FFFF;
          put_write($urandom_range(3), IDX_STATUS, data);
        end
        2:
        put_write($urandom_range(RECORDS - 1), $urandom_range(1) ? IDX_CTLR : IDX_MISC0,
                  random_addr(), 8'($urandom));
        3: put_read($urandom_range(3), IDX_STATUS);
        default: ;
      endcase
      @(negedge clk);
      if (rec_rsp_valid) last_read = rec_rsp_rdata;
      idle_inputs();
    end
    check_all("random traffic");
  endtask

  task automatic test_reset_under_traffic();
    logic [63:0] data;
    $display("reset under traffic, then an access in the first cycle after it");
    for (int n = 0; n < 50; n++) begin
      put_event($urandom_range(CHANNELS - 1), $urandom_range(RECORDS - 1), 2'($urandom_range(3)),
                8'h01, random_addr());
      step();
    end
    rst = 1'b1;
    put_event(0, 1, `ELD_SEV_UE, 8'h30, random_addr());
    step(3);
    @(negedge clk);
    rst = 1'b0;
    // First cycle after reset: an event and a register write together
    put_event(1, 0, `ELD_SEV_UE, 8'h31, 64'h55);
    put_write(0, IDX_CTLR, 64'h30D);
    step();
    read_reg(0, IDX_FR, data);
    check_all("after reset");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    events_offered = 0;
    last_read = 0;
    rst = 1'b1;
    ev_valid = '0;
    ev_record = '0;
    ev_sev = '0;
    ev_ierr = '0;
    ev_addr = '0;
    ev_covered = '0;
    rec_req_valid = 1'b0;
    rec_req_write = 1'b0;
    rec_req_record = '0;
    rec_req_offset = '0;
    rec_req_wdata = '0;
    rec_req_wstrb = '0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    test_reset_values();
    test_severities();
    test_replacement();
    test_ce_counter();
    test_rate_mismatch();
    test_uet_and_irq();
    test_clear_rules();
    test_race();
    test_same_cycle();
    test_injection();
    test_hint_record();
    test_random(20000);
    test_reset_under_traffic();

    $display("%0d events offered, %0d cycles compared, %0d errors", events_offered, checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  // Bound checkers
  bind eld_err_record eld_err_record_checker #(.RECORD(RECORD)) u_checker (.*);
  bind eld_err_records eld_err_checker #(.NUM_EVENT_CHANNELS(NUM_EVENT_CHANNELS)) u_checker (.*);

endmodule
