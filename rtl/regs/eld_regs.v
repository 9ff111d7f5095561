// Register block

`include "eld_defs.vh"

module eld_regs #(
    parameter NUM_PORTS       = 8,
    parameter ONUS_PER_PORT   = 256,
    parameter ALLOCS_PER_PORT = 1024
) (
    input  wire                                    clk,
    input  wire                                    rst,
    // AXI4-Lite
    input  wire                                    s_axil_awvalid,
    output wire                                    s_axil_awready,
    input  wire [            `ELD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                             2:0] s_axil_awprot,
    input  wire                                    s_axil_wvalid,
    output wire                                    s_axil_wready,
    input  wire [            `ELD_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                             7:0] s_axil_wstrb,
    output wire                                    s_axil_bvalid,
    input  wire                                    s_axil_bready,
    output wire [                             1:0] s_axil_bresp,
    input  wire                                    s_axil_arvalid,
    output wire                                    s_axil_arready,
    input  wire [            `ELD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                             2:0] s_axil_arprot,
    output wire                                    s_axil_rvalid,
    input  wire                                    s_axil_rready,
    output wire [            `ELD_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                             1:0] s_axil_rresp,
    // Global configuration
    output reg                                     dba_enable,
    output reg  [                             1:0] map_lead,
    output reg  [                             3:0] sup_tolerance,
    output reg  [                             7:0] sup_margin,
    output reg  [                             7:0] sup_release,
    output reg  [                            11:0] sup_filter,
    output reg  [                             1:0] sup_rogue_count,
    output reg  [                  `ELD_POS_W-1:0] quiet_words,
    output reg                                     scrub_enable,
    output reg  [                            15:0] scrub_interval,
    output reg  [                  `ELD_EQD_W-1:0] eqd_target,
    // Per-port configuration
    output wire [              `ELD_MAX_PORTS-1:0] port_enable,
    output wire [   `ELD_MAX_PORTS*`ELD_POS_W-1:0] port_capacity,
    output wire [            `ELD_MAX_PORTS*8-1:0] port_guard,
    output wire [  `ELD_MAX_PORTS*`ELD_RATE_W-1:0] port_min_grant,
    output wire [   `ELD_MAX_PORTS*`ELD_AGE_W-1:0] port_age_limit,
    output wire [`ELD_MAX_PORTS*`ELD_OFFSET_W-1:0] port_offset,
    output wire [   `ELD_MAX_PORTS*`ELD_OCC_W-1:0] port_occ_max,
    output wire [   `ELD_MAX_PORTS*`ELD_OCC_W-1:0] port_occ_max25,
    output wire [            `ELD_MAX_PORTS*2-1:0] port_window_kind,
    output wire [   `ELD_MAX_PORTS*`ELD_ONU_W-1:0] port_window_onu,
    output wire [   `ELD_MAX_PORTS*`ELD_POS_W-1:0] port_window_length,
    output wire [              `ELD_MAX_PORTS-1:0] port_window_rate,
    // Commit and window hand-off
    output wire [              `ELD_MAX_PORTS-1:0] commit_pending,
    input  wire [              `ELD_MAX_PORTS-1:0] commit_taken,
    input  wire [              `ELD_MAX_PORTS-1:0] window_taken,
    // Global status
    input  wire                                    init_done,
    input  wire                                    line_up,
    input  wire                                    pass_running,
    input  wire [                `ELD_FRAME_W-1:0] frame_number,
    input  wire [                            31:0] pass_cycles_last,
    input  wire [                            31:0] pass_cycles_max,
    input  wire [                            31:0] dba_passes,
    input  wire [                            15:0] dba_overruns,
    input  wire [                            15:0] disc_dropped,
    input  wire                                    irq_fhi,
    input  wire                                    irq_eri,
    input  wire                                    irq_cri,
    // Discovery FIFO head
    input  wire                                    disc_valid,
    input  wire [                            63:0] disc_sn,
    input  wire [                 `ELD_PORT_W-1:0] disc_port,
    input  wire [                  `ELD_POS_W-1:0] disc_position,
    input  wire [                `ELD_FRAME_W-1:0] disc_frame,
    output reg                                     disc_pop,
    // Per-port status
    input  wire [ `ELD_MAX_PORTS*`ELD_FRAME_W-1:0] commit_frame,
    input  wire [              `ELD_MAX_PORTS-1:0] commit_bank,
    input  wire [              `ELD_MAX_PORTS-1:0] copy_busy,
    input  wire [ `ELD_MAX_PORTS*`ELD_ALLOC_W-1:0] rotation,
    input  wire [           `ELD_MAX_PORTS*32-1:0] burst_count,
    input  wire [           `ELD_MAX_PORTS*32-1:0] reports_written,
    input  wire [           `ELD_MAX_PORTS*32-1:0] reports_discarded,
    input  wire [           `ELD_MAX_PORTS*32-1:0] drift_written,
    input  wire [           `ELD_MAX_PORTS*32-1:0] maps_sent,
    input  wire [           `ELD_MAX_PORTS*32-1:0] maps_withheld,
    input  wire [           `ELD_MAX_PORTS*32-1:0] packets_sent,
    input  wire [           `ELD_MAX_PORTS*32-1:0] packets_closed,
    input  wire [           `ELD_MAX_PORTS*32-1:0] ranging_ranged,
    input  wire [           `ELD_MAX_PORTS*32-1:0] ranging_failed,
    input  wire [           `ELD_MAX_PORTS*32-1:0] lost_events,
    // Hint counters
    input  wire [                            31:0] count_admitted,
    input  wire [                            31:0] count_late,
    input  wire [                            31:0] count_range,
    input  wire [                            31:0] hint_ignored,
    input  wire [                            31:0] hint_used_last,
    input  wire [                            31:0] hint_used_total,
    // Host table access
    output reg                                     host_req_valid,
    input  wire                                    host_req_ready,
    output wire                                    host_req_write,
    output reg  [                             2:0] host_req_table,
    output reg                                     host_req_active,
    output reg  [                 `ELD_PORT_W-1:0] host_req_port,
    output reg  [                `ELD_ALLOC_W-1:0] host_req_index,
    output reg                                     host_req_word,
    output reg                                     host_req_high,
    output wire [                            63:0] host_req_wdata,
    output wire [                             7:0] host_req_wstrb,
    input  wire                                    host_rsp_valid,
    input  wire [                            63:0] host_rsp_rdata,
    input  wire [                             1:0] host_rsp_resp,
    // Error record access
    output reg                                     rec_req_valid,
    output wire                                    rec_req_write,
    output wire [                             3:0] rec_req_record,
    output wire [                             2:0] rec_req_offset,
    output wire [                            63:0] rec_req_wdata,
    output wire [                             7:0] rec_req_wstrb,
    input  wire                                    rec_rsp_valid,
    input  wire [                            63:0] rec_rsp_rdata,
    input  wire [            `ELD_NUM_RECORDS-1:0] errgsr
);

  // Registers missing from the shared offsets
  localparam [11:0] REG_DISCOVERY_INFO = 12'h060;
  localparam [11:0] REG_EQD_TARGET = 12'h068;

  // Table windows by address bits 19:17
  localparam [19:0] BASE_SLA_SHADOW = `ELD_REGION_SLA_SHADOW;
  localparam [19:0] BASE_REPORT = `ELD_REGION_REPORT;
  localparam [19:0] BASE_STATE = `ELD_REGION_STATE;
  localparam [19:0] BASE_ONU = `ELD_REGION_ONU;
  localparam [19:0] BASE_SLA_ACTIVE = `ELD_REGION_SLA_ACTIVE;
  localparam [19:0] BASE_HINT = `ELD_REGION_HINT;
  localparam [19:0] BASE_STATE_HIGH = `ELD_REGION_STATE_HIGH;
  localparam [2:0] WINDOW_REGISTERS = 3'd0;
  localparam [2:0] WINDOW_SLA_SHADOW = BASE_SLA_SHADOW[19:17];
  localparam [2:0] WINDOW_REPORT = BASE_REPORT[19:17];
  localparam [2:0] WINDOW_STATE = BASE_STATE[19:17];
  localparam [2:0] WINDOW_ONU = BASE_ONU[19:17];
  localparam [2:0] WINDOW_SLA_ACTIVE = BASE_SLA_ACTIVE[19:17];
  localparam [2:0] WINDOW_HINT = BASE_HINT[19:17];
  localparam [2:0] WINDOW_STATE_HIGH = BASE_STATE_HIGH[19:17];

  // Identification
  localparam integer ONU_LOG2_VALUE = $clog2(ONUS_PER_PORT);
  localparam integer ALLOC_LOG2_VALUE = $clog2(ALLOCS_PER_PORT);
  localparam [3:0] ONU_LOG2 = ONU_LOG2_VALUE[3:0];
  localparam [3:0] ALLOC_LOG2 = ALLOC_LOG2_VALUE[3:0];
  localparam [3:0] PORT_COUNT = NUM_PORTS[3:0];
  localparam [10:0] ALLOC_COUNT = ALLOCS_PER_PORT[10:0];
  localparam [8:0] ONU_COUNT = ONUS_PER_PORT[8:0];
  localparam [63:0] ID_VALUE = {
    `ELD_ID_MAGIC, `ELD_ID_VERSION, PORT_COUNT, ONU_LOG2, ALLOC_LOG2, 12'h000
  };
  localparam [63:0] ERRDEVID_VALUE = `ELD_NUM_RECORDS;

  // Global register images, reset values and writable bits
  localparam [2:0] CTRL_MASK = 3'b111;
  localparam [33:0] SUP_CFG_RESET = {2'd2, 12'd32, 8'd4, 8'd8, 4'd2};
  localparam [15:0] QUIET_RESET = 16'd96;
  localparam [31:0] SCRUB_RESET = 32'h0100_0000;
  localparam [31:0] SCRUB_MASK = 32'hFFFF_0001;

  // Limits of the effective values
  localparam [8:0] RESPONSE_WORDS = `ELD_RESPONSE_MAX_WORDS;
  localparam [15:0] QUIET_MAX = `ELD_FRAME_WORDS;
  localparam [15:0] INTERVAL_MIN = `ELD_SCRUB_INTERVAL_MIN;

  // Fields
  localparam CTRL_DBA_ENABLE = 0;
  localparam CTRL_LEAD_LSB = 1;
  localparam SUP_TOLERANCE_LSB = 0;
  localparam SUP_MARGIN_LSB = 4;
  localparam SUP_RELEASE_LSB = 12;
  localparam SUP_FILTER_LSB = 20;
  localparam SUP_ROGUE_LSB = 32;
  localparam SCRUB_ENABLE = 0;
  localparam SCRUB_INTERVAL_LSB = 16;

  // Decoded targets
  localparam [2:0] TARGET_DECERR = 3'd0;
  localparam [2:0] TARGET_GLOBAL = 3'd1;
  localparam [2:0] TARGET_PORT = 3'd2;
  localparam [2:0] TARGET_RECORD = 3'd3;
  localparam [2:0] TARGET_ERRGSR = 3'd4;
  localparam [2:0] TARGET_ERRDEVID = 3'd5;
  localparam [2:0] TARGET_TABLE = 3'd6;
  localparam [2:0] TARGET_REFUSED = 3'd7;

  // Request states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_DECODE = 3'd1;
  localparam [2:0] STATE_EXECUTE = 3'd2;
  localparam [2:0] STATE_TABLE_REQ = 3'd3;
  localparam [2:0] STATE_TABLE_WAIT = 3'd4;
  localparam [2:0] STATE_RECORD = 3'd5;

  localparam [`ELD_MAX_PORTS-1:0] PORT_MASK = (1 << NUM_PORTS) - 1;

  wire                        req_valid;
  wire                        req_ready;
  wire                        req_write;
  wire [`ELD_AXIL_ADDR_W-1:0] req_addr;
  wire [                63:0] req_wdata;
  wire [                 7:0] req_wstrb;

  reg  [                 2:0] state_reg;
  reg  [                 2:0] state_next;
  reg                         write_reg;
  // The map ignores addr[2:0]
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`ELD_AXIL_ADDR_W-1:0] addr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [                63:0] wdata_reg;
  reg  [                 7:0] wstrb_reg;
  reg  [                 2:0] target_reg;
  reg  [                 2:0] target_next;
  reg                         rsp_valid_reg;
  reg  [                63:0] rsp_rdata_reg;
  reg  [                 1:0] rsp_resp_reg;

  reg  [                 2:0] ctrl_reg;
  reg  [                33:0] sup_cfg_reg;
  reg  [                15:0] quiet_reg;
  reg  [  `ELD_MAX_PORTS-1:0] commit_reg;
  reg  [  `ELD_MAX_PORTS-1:0] commit_next;
  reg  [                31:0] scrub_reg;
  reg  [      `ELD_EQD_W-1:0] eqd_target_reg;

  reg  [                63:0] global_rdata;
  wire [                63:0] port_rdata_lanes[0:`ELD_MAX_PORTS-1];
  wire [                63:0] port_rdata;
  wire [                63:0] byte_mask;
  // No global register is wider than 34 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                63:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                11:0] global_offset;
  wire [                 6:0] bank_offset;
  wire [     `ELD_PORT_W-1:0] port_select;
  wire                        execute;
  wire                        global_write;
  wire                        table_read_only;
  wire [                11:0] filter_raw;
  wire [                 7:0] margin_raw;
  wire [                 7:0] release_raw;
  wire [                 8:0] filter_floor;
  wire [                15:0] interval_raw;
  wire [                 1:0] lead_raw;
  reg  [                11:0] filter_reg;
  reg  [                 7:0] margin_reg;
  reg  [                 7:0] release_reg;
  wire [                13:0] quiet_floor;

  eld_axil_slave u_slave (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_req_valid   (req_valid),
      .m_req_ready   (req_ready),
      .m_req_write   (req_write),
      .m_req_addr    (req_addr),
      .m_req_wdata   (req_wdata),
      .m_req_wstrb   (req_wstrb),
      .s_rsp_valid   (rsp_valid_reg),
      .s_rsp_rdata   (rsp_rdata_reg),
      .s_rsp_resp    (rsp_resp_reg)
  );

  assign req_ready = (state_reg == STATE_IDLE);

  // Split the held address
  assign global_offset = {addr_reg[11:3], 3'b000};
  assign bank_offset = {addr_reg[6:3], 3'b000};
  assign port_select = addr_reg[9:7];

  // Decode the held address
  always @* begin
    target_next = TARGET_DECERR;
    case (addr_reg[19:17])
      WINDOW_REGISTERS: begin
        if (addr_reg[16:13] != 4'd0) begin
          target_next = TARGET_DECERR;
        end else if (addr_reg[12] == 1'b0) begin
          if (addr_reg[11:10] == 2'd0) begin
            if (global_offset <= `ELD_REG_HINT_USE) begin
              target_next = TARGET_GLOBAL;
            end
          end else if (addr_reg[11:10] == 2'd1) begin
            if (({1'b0, port_select} < PORT_COUNT) && (bank_offset <= `ELD_PREG_OCC_MAX25)) begin
              target_next = TARGET_PORT;
            end
          end
        end else begin
          if ((addr_reg[11:10] == 2'd0) && (addr_reg[9:6] < `ELD_NUM_RECORDS)) begin
            target_next = TARGET_RECORD;
          end else if (global_offset == `ELD_REG_ERRGSR) begin
            target_next = TARGET_ERRGSR;
          end else if (global_offset == `ELD_REG_ERRDEVID) begin
            target_next = TARGET_ERRDEVID;
          end
        end
      end
      WINDOW_SLA_SHADOW, WINDOW_REPORT, WINDOW_STATE, WINDOW_SLA_ACTIVE, WINDOW_HINT,
      WINDOW_STATE_HIGH: begin
        if (({1'b0, addr_reg[16:14]} < PORT_COUNT) && ({1'b0, addr_reg[13:4]} < ALLOC_COUNT)) begin
          target_next = TARGET_TABLE;
        end
      end
      WINDOW_ONU: begin
        if ((addr_reg[16:14] == 3'd0) && ({1'b0, addr_reg[13:11]} < PORT_COUNT) &&
            ({1'b0, addr_reg[10:3]} < ONU_COUNT)) begin
          target_next = TARGET_TABLE;
        end
      end
    endcase

    // Refuse table writes to read-only windows or without every strobe
    if ((target_next == TARGET_TABLE) && write_reg &&
        (table_read_only || (wstrb_reg != 8'hFF))) begin
      target_next = TARGET_REFUSED;
    end
  end

  assign table_read_only = (addr_reg[19:17] != WINDOW_SLA_SHADOW) && (addr_reg[19:17] != WINDOW_ONU);

  // Sequence one request at a time
  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (req_valid) begin
          state_next = STATE_DECODE;
        end
      end
      STATE_DECODE: state_next = STATE_EXECUTE;
      STATE_EXECUTE: begin
        if (target_reg == TARGET_TABLE) begin
          state_next = STATE_TABLE_REQ;
        end else if (target_reg == TARGET_RECORD) begin
          state_next = STATE_RECORD;
        end else begin
          state_next = STATE_IDLE;
        end
      end
      STATE_TABLE_REQ: begin
        if (host_req_ready) begin
          state_next = host_rsp_valid ? STATE_IDLE : STATE_TABLE_WAIT;
        end
      end
      STATE_TABLE_WAIT: begin
        if (host_rsp_valid) begin
          state_next = STATE_IDLE;
        end
      end
      STATE_RECORD: begin
        if (rec_rsp_valid && !rec_req_valid) begin
          state_next = STATE_IDLE;
        end
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= STATE_IDLE;
      target_reg     <= TARGET_DECERR;
      host_req_valid <= 1'b0;
      rec_req_valid  <= 1'b0;
      rsp_valid_reg  <= 1'b0;
      disc_pop       <= 1'b0;
    end else begin
      state_reg     <= state_next;
      rsp_valid_reg <= 1'b0;
      disc_pop      <= 1'b0;
      rec_req_valid <= 1'b0;
      if (state_reg == STATE_DECODE) begin
        target_reg <= target_next;
      end
      if ((state_reg == STATE_EXECUTE) && (target_reg == TARGET_TABLE)) begin
        host_req_valid <= 1'b1;
      end else if (host_req_ready) begin
        host_req_valid <= 1'b0;
      end
      if ((state_reg == STATE_EXECUTE) && (target_reg == TARGET_RECORD)) begin
        rec_req_valid <= 1'b1;
      end
      // Respond from the register file, a table or a record
      if ((state_reg == STATE_EXECUTE) && (target_reg != TARGET_TABLE) &&
          (target_reg != TARGET_RECORD)) begin
        rsp_valid_reg <= 1'b1;
      end
      if (((state_reg == STATE_TABLE_REQ) && host_req_ready && host_rsp_valid) ||
          ((state_reg == STATE_TABLE_WAIT) && host_rsp_valid)) begin
        rsp_valid_reg <= 1'b1;
      end
      if ((state_reg == STATE_RECORD) && rec_rsp_valid && !rec_req_valid) begin
        rsp_valid_reg <= 1'b1;
      end
      // Pop the discovery head on a read that returns it
      if (execute && !write_reg && (target_reg == TARGET_GLOBAL) &&
          (global_offset == REG_DISCOVERY_INFO) && disc_valid) begin
        disc_pop <= 1'b1;
      end
    end
  end

  // Hold the request while it is served
  always @(posedge clk) begin
    if (req_valid && req_ready) begin
      write_reg <= req_write;
      addr_reg  <= req_addr;
      wdata_reg <= req_wdata;
      wstrb_reg <= req_wstrb;
    end
  end

  // Capture the response
  always @(posedge clk) begin
    if (state_reg == STATE_EXECUTE) begin
      case (target_reg)
        TARGET_GLOBAL: begin
          rsp_rdata_reg <= write_reg ? 64'd0 : global_rdata;
          rsp_resp_reg  <= `ELD_RESP_OKAY;
        end
        TARGET_PORT: begin
          rsp_rdata_reg <= write_reg ? 64'd0 : port_rdata;
          rsp_resp_reg  <= `ELD_RESP_OKAY;
        end
        TARGET_ERRGSR: begin
          rsp_rdata_reg <= write_reg ? 64'd0 : {{(64 - `ELD_NUM_RECORDS) {1'b0}}, errgsr};
          rsp_resp_reg  <= `ELD_RESP_OKAY;
        end
        TARGET_ERRDEVID: begin
          rsp_rdata_reg <= write_reg ? 64'd0 : ERRDEVID_VALUE;
          rsp_resp_reg  <= `ELD_RESP_OKAY;
        end
        TARGET_REFUSED: begin
          rsp_rdata_reg <= 64'd0;
          rsp_resp_reg  <= `ELD_RESP_SLVERR;
        end
        default: begin
          rsp_rdata_reg <= 64'd0;
          rsp_resp_reg  <= `ELD_RESP_DECERR;
        end
      endcase
    end else if ((state_reg == STATE_TABLE_REQ) || (state_reg == STATE_TABLE_WAIT)) begin
      rsp_rdata_reg <= write_reg ? 64'd0 : host_rsp_rdata;
      rsp_resp_reg  <= host_rsp_resp;
    end else if (state_reg == STATE_RECORD) begin
      rsp_rdata_reg <= write_reg ? 64'd0 : rec_rsp_rdata;
      rsp_resp_reg  <= `ELD_RESP_OKAY;
    end
  end

  // Table request fields
  assign host_req_write = write_reg;

  // Register the table fields in the decode cycle, ahead of host_req_valid, so that the
  // tables and their arbiters start from flops
  always @(posedge clk) begin
    if (state_reg == STATE_DECODE) begin
      host_req_table  <= (addr_reg[19:17] == WINDOW_SLA_SHADOW) ? {1'b0, `ELD_TBL_SLA} :
                         (addr_reg[19:17] == WINDOW_REPORT) ? {1'b0, `ELD_TBL_REPORT} :
                         (addr_reg[19:17] == WINDOW_STATE) ? {1'b0, `ELD_TBL_STATE} :
                         (addr_reg[19:17] == WINDOW_STATE_HIGH) ? {1'b0, `ELD_TBL_STATE} :
                         (addr_reg[19:17] == WINDOW_ONU) ? {1'b0, `ELD_TBL_ONU} :
                         (addr_reg[19:17] == WINDOW_HINT) ? `ELD_TBL_HINT : {1'b0, `ELD_TBL_SLA};
      host_req_active <= (addr_reg[19:17] == WINDOW_SLA_ACTIVE);
      host_req_port <= (addr_reg[19:17] == WINDOW_ONU) ? addr_reg[13:11] : addr_reg[16:14];
      host_req_index <= (addr_reg[19:17] == WINDOW_ONU) ? {2'b00, addr_reg[10:3]} : addr_reg[13:4];
      host_req_word <= (addr_reg[19:17] == WINDOW_ONU) ? 1'b0 : addr_reg[3];
      host_req_high <= (addr_reg[19:17] == WINDOW_STATE_HIGH);
    end
  end

  assign host_req_wdata = wdata_reg;
  assign host_req_wstrb = wstrb_reg;

  // Record request fields
  assign rec_req_write  = write_reg;
  assign rec_req_record = addr_reg[9:6];
  assign rec_req_offset = addr_reg[5:3];
  assign rec_req_wdata  = wdata_reg;
  assign rec_req_wstrb  = wstrb_reg;

  // Expand the byte strobes
  genvar b;
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_mask
      assign byte_mask[8*b+:8] = {8{wstrb_reg[b]}};
    end
  endgenerate

  assign merged = (wdata_reg & byte_mask) | (global_rdata & ~byte_mask);
  assign execute = (state_reg == STATE_EXECUTE);
  assign global_write = execute && write_reg && (target_reg == TARGET_GLOBAL);

  // Read the global registers. The discovery head's storage is not reset and
  // keeps a popped entry, so its fields read as zero while the FIFO is empty.
  always @* begin
    case (global_offset)
      `ELD_REG_ID: global_rdata = ID_VALUE;
      `ELD_REG_CTRL: global_rdata = {61'd0, ctrl_reg};
      `ELD_REG_STATUS: global_rdata = {61'd0, pass_running, line_up, init_done};
      `ELD_REG_FRAME: global_rdata = {32'd0, frame_number};
      `ELD_REG_PASS_CYCLES: global_rdata = {pass_cycles_max, pass_cycles_last};
      `ELD_REG_SUP_CFG: global_rdata = {30'd0, sup_cfg_reg};
      `ELD_REG_QUIET: global_rdata = {48'd0, quiet_reg};
      `ELD_REG_COMMIT: global_rdata = {56'd0, commit_reg};
      `ELD_REG_SCRUB: global_rdata = {32'd0, scrub_reg};
      `ELD_REG_IRQ: global_rdata = {61'd0, irq_cri, irq_eri, irq_fhi};
      `ELD_REG_DISCOVERY: global_rdata = disc_valid ? disc_sn : 64'd0;
      `ELD_REG_DBA_STATS: global_rdata = {disc_dropped, dba_overruns, dba_passes};
      REG_DISCOVERY_INFO:
      global_rdata = disc_valid ? {1'b1, 12'd0, disc_port, disc_position, disc_frame} : 64'd0;
      REG_EQD_TARGET: global_rdata = {46'd0, eqd_target_reg};
      `ELD_REG_HINTS: global_rdata = {count_late, count_admitted};
      `ELD_REG_HINT_DISCARDS: global_rdata = {hint_ignored, count_range};
      `ELD_REG_HINT_USE: global_rdata = {hint_used_total, hint_used_last};
      default: global_rdata = 64'd0;
    endcase
  end

  // Set commit requests; a set in the cycle of a take stays pending
  always @* begin
    commit_next = commit_reg & ~commit_taken;
    if (global_write && (global_offset == `ELD_REG_COMMIT) && wstrb_reg[0]) begin
      commit_next = commit_next | (wdata_reg[`ELD_MAX_PORTS-1:0] & PORT_MASK);
    end
  end

  // Write the global registers
  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg       <= 3'd0;
      sup_cfg_reg    <= SUP_CFG_RESET;
      quiet_reg      <= QUIET_RESET;
      commit_reg     <= {`ELD_MAX_PORTS{1'b0}};
      scrub_reg      <= SCRUB_RESET;
      eqd_target_reg <= {`ELD_EQD_W{1'b0}};
    end else begin
      commit_reg <= commit_next;
      if (global_write) begin
        case (global_offset)
          `ELD_REG_CTRL:    ctrl_reg <= merged[2:0] & CTRL_MASK;
          `ELD_REG_SUP_CFG: sup_cfg_reg <= merged[33:0];
          `ELD_REG_QUIET:   quiet_reg <= merged[15:0];
          `ELD_REG_SCRUB:   scrub_reg <= merged[31:0] & SCRUB_MASK;
          REG_EQD_TARGET:   eqd_target_reg <= merged[`ELD_EQD_W-1:0];
          default:          ;
        endcase
      end
    end
  end

  assign commit_pending = commit_reg;

  // Turn the global images into effective values
  assign filter_raw = sup_cfg_reg[SUP_FILTER_LSB+:12];
  assign margin_raw = sup_cfg_reg[SUP_MARGIN_LSB+:8];
  assign release_raw = sup_cfg_reg[SUP_RELEASE_LSB+:8];
  assign filter_floor = {1'b0, release_raw} + RESPONSE_WORDS;
  assign interval_raw = scrub_reg[SCRUB_INTERVAL_LSB+:16];
  assign lead_raw = ctrl_reg[CTRL_LEAD_LSB+:2];

  // Raise the filter over one window response, a stage ahead of the quiet interval that uses it
  always @(posedge clk) begin
    if (rst) begin
      filter_reg  <= SUP_CFG_RESET[SUP_FILTER_LSB+:12];
      margin_reg  <= SUP_CFG_RESET[SUP_MARGIN_LSB+:8];
      release_reg <= SUP_CFG_RESET[SUP_RELEASE_LSB+:8];
    end else begin
      filter_reg  <= (filter_raw < {3'd0, filter_floor}) ? {3'd0, filter_floor} : filter_raw;
      margin_reg  <= margin_raw;
      release_reg <= release_raw;
    end
  end

  assign quiet_floor = {{1'b0, filter_reg} + {5'd0, margin_reg}, 1'b0};

  always @(posedge clk) begin
    if (rst) begin
      dba_enable      <= 1'b0;
      map_lead        <= 2'd0;
      sup_tolerance   <= SUP_CFG_RESET[SUP_TOLERANCE_LSB+:4];
      sup_margin      <= SUP_CFG_RESET[SUP_MARGIN_LSB+:8];
      sup_release     <= SUP_CFG_RESET[SUP_RELEASE_LSB+:8];
      sup_filter      <= SUP_CFG_RESET[SUP_FILTER_LSB+:12];
      sup_rogue_count <= 2'd2;
      quiet_words     <= QUIET_RESET;
      scrub_enable    <= 1'b0;
      scrub_interval  <= SCRUB_RESET[SCRUB_INTERVAL_LSB+:16];
      eqd_target      <= {`ELD_EQD_W{1'b0}};
    end else begin
      dba_enable      <= ctrl_reg[CTRL_DBA_ENABLE];
      map_lead        <= (lead_raw > `ELD_MAX_LEAD) ? `ELD_MAX_LEAD : lead_raw;
      sup_tolerance   <= sup_cfg_reg[SUP_TOLERANCE_LSB+:4];
      sup_margin      <= margin_reg;
      sup_release     <= release_reg;
      sup_filter      <= filter_reg;
      sup_rogue_count <= (sup_cfg_reg[SUP_ROGUE_LSB+:2] == 2'd1) ? 2'd1 : 2'd2;
      if (quiet_reg > QUIET_MAX) begin
        quiet_words <= QUIET_MAX;
      end else if (quiet_reg > {2'b00, quiet_floor}) begin
        quiet_words <= quiet_reg;
      end else begin
        quiet_words <= {2'b00, quiet_floor};
      end
      scrub_enable   <= scrub_reg[SCRUB_ENABLE];
      scrub_interval <= (interval_raw < INTERVAL_MIN) ? INTERVAL_MIN : interval_raw;
      eqd_target     <= eqd_target_reg;
    end
  end

  // Port banks
  genvar p;
  generate
    for (p = 0; p < `ELD_MAX_PORTS; p = p + 1) begin : g_port
      eld_regs_port u_port (
          .clk(clk),
          .rst(rst),
          .write_en(execute && write_reg && (target_reg == TARGET_PORT) && (port_select == p)),
          .reg_offset(bank_offset),
          .wdata(wdata_reg),
          .wstrb(wstrb_reg),
          .rdata(port_rdata_lanes[p]),
          .commit_pending(commit_reg[p]),
          .commit_frame(commit_frame[`ELD_FRAME_W*p+:`ELD_FRAME_W]),
          .commit_bank(commit_bank[p]),
          .copy_busy(copy_busy[p]),
          .rotation(rotation[`ELD_ALLOC_W*p+:`ELD_ALLOC_W]),
          .burst_count(burst_count[32*p+:32]),
          .reports_written(reports_written[32*p+:32]),
          .reports_discarded(reports_discarded[32*p+:32]),
          .drift_written(drift_written[32*p+:32]),
          .maps_sent(maps_sent[32*p+:32]),
          .maps_withheld(maps_withheld[32*p+:32]),
          .packets_sent(packets_sent[32*p+:32]),
          .packets_closed(packets_closed[32*p+:32]),
          .ranging_ranged(ranging_ranged[32*p+:32]),
          .ranging_failed(ranging_failed[32*p+:32]),
          .lost_events(lost_events[32*p+:32]),
          .window_taken(window_taken[p]),
          .port_enable(port_enable[p]),
          .capacity(port_capacity[`ELD_POS_W*p+:`ELD_POS_W]),
          .guard(port_guard[8*p+:8]),
          .min_grant(port_min_grant[`ELD_RATE_W*p+:`ELD_RATE_W]),
          .age_limit(port_age_limit[`ELD_AGE_W*p+:`ELD_AGE_W]),
          .offset(port_offset[`ELD_OFFSET_W*p+:`ELD_OFFSET_W]),
          .occ_max(port_occ_max[`ELD_OCC_W*p+:`ELD_OCC_W]),
          .occ_max25(port_occ_max25[`ELD_OCC_W*p+:`ELD_OCC_W]),
          .window_kind(port_window_kind[2*p+:2]),
          .window_onu(port_window_onu[`ELD_ONU_W*p+:`ELD_ONU_W]),
          .window_length(port_window_length[`ELD_POS_W*p+:`ELD_POS_W]),
          .window_rate(port_window_rate[p])
      );
    end
  endgenerate

  assign port_rdata = port_rdata_lanes[port_select];

endmodule
