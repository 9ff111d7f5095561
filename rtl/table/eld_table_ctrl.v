// Table RAM controller

`include "eld_defs.vh"

module eld_table_ctrl #(
    parameter        NUM_PORTS      = 8,
    parameter        LOCAL_W        = 10,
    parameter        GLOBAL_LOCAL_W = 10,
    parameter        DATA_W         = 96,
    parameter        CHECK_W        = 8,
    parameter [63:0] EV_ADDR_FLAGS  = 64'h0,
    parameter        DEPTH          = NUM_PORTS << LOCAL_W,
    parameter        ADDR_W         = $clog2(DEPTH),
    // Cycles a host or scrubber access waits behind write port A before the
    // port yields it one cycle, 0 for never
    parameter        WRITE_YIELD    = 0
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // Write port A
    input  wire              wa_valid,
    output wire              wa_ready,
    input  wire [ADDR_W-1:0] wa_addr,
    input  wire [DATA_W-1:0] wa_data,

    // Write port B
    input  wire              wb_valid,
    output wire              wb_ready,
    input  wire [ADDR_W-1:0] wb_addr,
    input  wire [DATA_W-1:0] wb_data,

    // DBA read port
    input  wire              rd_valid,
    output wire              rd_ready,
    input  wire [ADDR_W-1:0] rd_addr,
    input  wire [       1:0] rd_flip,
    output wire              rd_rsp_valid,

    // Read-modify-write port
    input  wire              rmw_valid,
    output wire              rmw_ready,
    input  wire [ADDR_W-1:0] rmw_addr,
    input  wire [DATA_W-1:0] rmw_mask,
    input  wire [DATA_W-1:0] rmw_data,
    output wire              rmw_rsp_valid,
    output wire              rmw_rsp_dropped,

    // Host port
    input  wire              host_valid,
    output wire              host_ready,
    input  wire [       1:0] host_op,
    input  wire [ADDR_W-1:0] host_addr,
    input  wire [DATA_W-1:0] host_mask,
    input  wire [DATA_W-1:0] host_data,
    output wire              host_rsp_valid,
    output wire              host_rsp_ue,

    // Copy write port
    input  wire              cw_valid,
    output wire              cw_ready,
    input  wire [ADDR_W-1:0] cw_addr,
    input  wire [DATA_W-1:0] cw_data,
    input  wire              cw_poison,

    // Copy read port
    input  wire              cr_valid,
    output wire              cr_ready,
    input  wire [ADDR_W-1:0] cr_addr,
    output wire              cr_rsp_valid,

    // Shared read response
    output wire [DATA_W-1:0] rsp_data,
    output wire              rsp_ue,

    // Scrubber pacing
    input wire scrub_tick,

    // Stored error injection
    input  wire              store_valid,
    input  wire [ADDR_W-1:0] store_addr,
    input  wire [       1:0] store_flip,
    output wire              store_taken,

    // Error events
    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [ 1:0] ev_sev,
    output wire [ 7:0] ev_ierr,
    output wire [63:0] ev_addr,
    output wire        ev_covered,
    output wire        ev_lost
);

  localparam CODE_W = DATA_W + CHECK_W;
  localparam PORT_W = `ELD_PORT_W;
  localparam EV_W = 2 + 8 + 1 + ADDR_W;
  localparam EV_DEPTH = 4;
  localparam integer LAST_ADDR_VALUE = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_ADDR_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ADDR_ONE = 1;

  // Host operations
  localparam [1:0] HOST_READ = 2'd0;
  localparam [1:0] HOST_WRITE = 2'd1;
  localparam [1:0] HOST_RMW = 2'd2;

  // Operations tracked through the read pipeline
  localparam OP_W = 4;
  localparam [OP_W-1:0] OP_NONE = 4'd0;
  localparam [OP_W-1:0] OP_DBA_READ = 4'd1;
  localparam [OP_W-1:0] OP_HOST_READ = 4'd2;
  localparam [OP_W-1:0] OP_RMW_READ = 4'd3;
  localparam [OP_W-1:0] OP_HOST_RMW_READ = 4'd4;
  localparam [OP_W-1:0] OP_COPY_READ = 4'd5;
  localparam [OP_W-1:0] OP_SCRUB_READ = 4'd6;
  localparam [OP_W-1:0] OP_HOST_WRITE = 4'd7;
  localparam [OP_W-1:0] OP_RMW_WRITE = 4'd8;
  localparam [OP_W-1:0] OP_HOST_RMW_WRITE = 4'd9;

  // Initialization
  reg                      init_active_reg;
  reg  [       ADDR_W-1:0] init_addr_reg;
  wire                     run;

  // Requests in priority order
  wire                     wa_yield;
  wire                     req_wa;
  wire                     req_wb;
  wire                     req_rd;
  wire                     req_rmw_wb;
  wire                     req_rmw;
  wire                     req_host;
  wire                     req_cw;
  wire                     req_cr;
  wire                     req_scrub_wb;
  wire                     req_scrub_rd;

  wire                     above_wb;
  wire                     above_rd;
  wire                     above_rmw_wb;
  wire                     above_rmw;
  wire                     above_host;
  wire                     above_cw;
  wire                     above_cr;
  wire                     above_scrub_wb;
  wire                     above_scrub_rd;

  wire                     grant_init;
  wire                     grant_wa;
  wire                     grant_wb;
  wire                     grant_rd;
  wire                     grant_rmw_wb;
  wire                     grant_rmw;
  wire                     grant_host;
  wire                     grant_host_read;
  wire                     grant_host_write;
  wire                     grant_host_rmw;
  wire                     grant_cw;
  wire                     grant_cr;
  wire                     grant_scrub_wb;
  wire                     grant_scrub_rd;

  // RAM side
  wire                     ram_en;
  wire                     ram_we;
  reg  [       ADDR_W-1:0] ram_addr;
  wire [       CODE_W-1:0] ram_wdata;
  wire [       CODE_W-1:0] ram_rdata;
  wire [       DATA_W-1:0] write_data;
  wire [       CODE_W-1:0] write_code;
  wire [       CODE_W-1:0] zero_code;
  wire [       CODE_W-1:0] forced_code;
  wire [       CODE_W-1:0] store_code;
  wire                     store_hit;
  wire                     rmw_hit;
  wire                     rmw_cancel;
  wire                     rmw_cancel_done;
  reg  [         OP_W-1:0] grant_op;

  // Read pipeline
  reg  [         OP_W-1:0] s1_op_reg;
  reg  [       ADDR_W-1:0] s1_addr_reg;
  reg  [              1:0] s1_flip_reg;
  reg  [         OP_W-1:0] s2_op_reg;
  reg  [       ADDR_W-1:0] s2_addr_reg;
  reg  [       CODE_W-1:0] s2_code_reg;
  reg  [         OP_W-1:0] s3_op_reg;
  reg  [       ADDR_W-1:0] s3_addr_reg;
  reg  [       DATA_W-1:0] s3_data_reg;
  reg                      s3_single_reg;
  reg                      s3_double_reg;
  wire [       DATA_W-1:0] decoded_data;
  wire                     decoded_single;
  wire                     decoded_double;
  wire                     s3_read;
  wire                     s3_rmw_read;
  wire                     s3_rmw_ok;

  // Read-modify-write
  reg                      rmw_busy_reg;
  reg  [       DATA_W-1:0] rmw_data_reg;
  reg  [       DATA_W-1:0] rmw_mask_reg;
  reg                      rmw_wb_valid_reg;
  reg                      rmw_host_reg;
  reg  [       ADDR_W-1:0] rmw_addr_reg;
  reg                      rmw_cancel_reg;
  reg  [       DATA_W-1:0] rmw_wb_data_reg;

  // Scrubber
  reg                      scrub_want_reg;
  reg                      scrub_busy_reg;
  reg  [       ADDR_W-1:0] scrub_walk_reg;
  reg  [       ADDR_W-1:0] scrub_target_reg;
  reg                      scrub_cancel_reg;
  reg                      scrub_wb_valid_reg;
  reg  [       DATA_W-1:0] scrub_wb_data_reg;
  wire                     scrub_hit;
  wire                     scrub_cancel;

  // Events
  reg  [              1:0] event_sev;
  reg  [              7:0] event_ierr;
  reg                      event_covered;
  wire                     event_push;
  wire                     event_push_ready;
  wire [         EV_W-1:0] event_head;
  wire [       ADDR_W-1:0] event_head_addr;
  // Unused: port bits above the build's size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W+PORT_W-1:0] event_wide_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       PORT_W-1:0] event_port;
  wire [      LOCAL_W-1:0] event_local;
  // Unused: the FIFO count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              2:0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign run = !rst && !init_active_reg;
  assign init_done = !init_active_reg;

  // Collect the requests
  assign req_wa = wa_valid && !wa_yield;
  assign req_wb = wb_valid;
  assign req_rd = rd_valid;
  assign req_rmw_wb = rmw_wb_valid_reg;
  assign req_rmw = rmw_valid && !rmw_busy_reg;
  assign req_host = host_valid && ((host_op != HOST_RMW) || !rmw_busy_reg);
  assign req_cw = cw_valid;
  assign req_cr = cr_valid && !rmw_busy_reg;
  assign req_scrub_wb = scrub_wb_valid_reg;
  assign req_scrub_rd = scrub_want_reg && !scrub_busy_reg;

  // Rank them by fixed priority
  assign above_wb = req_wa;
  assign above_rd = above_wb || req_wb;
  assign above_rmw_wb = above_rd || req_rd;
  assign above_rmw = above_rmw_wb || req_rmw_wb;
  assign above_host = above_rmw || req_rmw;
  assign above_cw = above_host || req_host;
  assign above_cr = above_cw || req_cw;
  assign above_scrub_wb = above_cr || req_cr;
  assign above_scrub_rd = above_scrub_wb || req_scrub_wb;

  assign grant_init = !rst && init_active_reg;
  assign grant_wa = run && req_wa;
  assign grant_wb = run && req_wb && !above_wb;
  assign grant_rd = run && req_rd && !above_rd;
  assign grant_rmw_wb = run && req_rmw_wb && !above_rmw_wb;
  assign grant_rmw = run && req_rmw && !above_rmw;
  assign grant_host = run && req_host && !above_host;
  assign grant_cw = run && req_cw && !above_cw;
  assign grant_cr = run && req_cr && !above_cr;
  assign grant_scrub_wb = run && req_scrub_wb && !above_scrub_wb;
  assign grant_scrub_rd = run && req_scrub_rd && !above_scrub_rd;

  assign grant_host_read = grant_host && (host_op == HOST_READ);
  assign grant_host_write = grant_host && (host_op == HOST_WRITE);
  assign grant_host_rmw = grant_host && (host_op == HOST_RMW);

  // Tell each client whether it can go
  assign wa_ready = run && !wa_yield;
  assign wb_ready = run && !above_wb;
  assign rd_ready = run && !above_rd;
  assign rmw_ready = run && !above_rmw && !rmw_busy_reg;
  assign host_ready = run && !above_host && ((host_op != HOST_RMW) || !rmw_busy_reg);
  assign cw_ready = run && !above_cw;
  assign cr_ready = run && !above_cr && !rmw_busy_reg;

  // Count the cycles that a host or scrubber access has waited behind port A
  generate
    if (WRITE_YIELD > 0) begin : g_yield
      localparam YIELD_W = $clog2(WRITE_YIELD + 1);
      localparam [YIELD_W-1:0] YIELD_LIMIT = WRITE_YIELD;
      localparam [YIELD_W-1:0] YIELD_ONE = 1;

      reg  [YIELD_W-1:0] yield_count_reg;
      wire               waiting;
      wire               waiting_granted;

      assign waiting = req_host || req_scrub_rd || req_scrub_wb;
      assign waiting_granted = grant_host || grant_scrub_rd || grant_scrub_wb;

      always @(posedge clk) begin
        if (rst) begin
          yield_count_reg <= {YIELD_W{1'b0}};
        end else if (!waiting || waiting_granted) begin
          yield_count_reg <= {YIELD_W{1'b0}};
        end else if (grant_wa) begin
          yield_count_reg <= yield_count_reg + YIELD_ONE;
        end
      end

      assign wa_yield = (yield_count_reg == YIELD_LIMIT);
    end else begin : g_no_yield
      assign wa_yield = 1'b0;
    end
  endgenerate

  // Drive the RAM
  assign ram_en = grant_init || grant_wa || grant_wb || grant_rd || grant_rmw_wb || grant_rmw ||
      grant_host || grant_cw || grant_cr || grant_scrub_wb || grant_scrub_rd;
  assign ram_we = grant_init || grant_wa || grant_wb || grant_rmw_wb || grant_host_write ||
      grant_cw || grant_scrub_wb;

  always @(*) begin
    ram_addr = {ADDR_W{1'b0}};
    if (grant_init) begin
      ram_addr = init_addr_reg;
    end else if (grant_wa) begin
      ram_addr = wa_addr;
    end else if (grant_wb) begin
      ram_addr = wb_addr;
    end else if (grant_rd) begin
      ram_addr = rd_addr;
    end else if (grant_rmw_wb) begin
      ram_addr = rmw_addr_reg;
    end else if (grant_rmw) begin
      ram_addr = rmw_addr;
    end else if (grant_host) begin
      ram_addr = host_addr;
    end else if (grant_cw) begin
      ram_addr = cw_addr;
    end else if (grant_cr) begin
      ram_addr = cr_addr;
    end else if (grant_scrub_wb || grant_scrub_rd) begin
      ram_addr = grant_scrub_wb ? scrub_target_reg : scrub_walk_reg;
    end
  end

  // Select the write data, one grant at a time
  assign write_data = ({DATA_W{grant_wa}} & wa_data) | ({DATA_W{grant_wb}} & wb_data) |
      ({DATA_W{grant_rmw_wb}} & rmw_wb_data_reg) | ({DATA_W{grant_host_write}} & host_data) |
      ({DATA_W{grant_cw}} & cw_data) | ({DATA_W{grant_scrub_wb}} & scrub_wb_data_reg);

  // The check bits are also part of the codeword
  /* verilator lint_off PINCONNECTEMPTY */
  eld_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data    (write_data),
      .check   (),
      .codeword(write_code)
  );

  eld_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_zero_enc (
      .data    ({DATA_W{1'b0}}),
      .check   (),
      .codeword(zero_code)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A poisoned copy writes a valid zero codeword with two data bits
  // flipped, so the entry decodes as a double error until rewritten.
  assign forced_code = zero_code ^ {{(CODE_W - 2) {1'b0}}, 2'b11};

  // Take an armed stored error with the first data write to its entry. The
  // check bits stay those of the data as written, so the entry holds a real
  // error. The walk after reset and the forced pattern carry no data.
  //
  // Each data write's grant is paired with its own address compare rather
  // than qualified by ram_we, which loads the write enable of every macro and
  // would put that net ahead of the stored flips in the write data.
  assign store_hit = (grant_wa && (wa_addr == store_addr)) ||
      (grant_wb && (wb_addr == store_addr)) || (grant_rmw_wb && (rmw_addr_reg == store_addr)) ||
      (grant_host_write && (host_addr == store_addr)) ||
      (grant_cw && !cw_poison && (cw_addr == store_addr)) ||
      (grant_scrub_wb && (scrub_target_reg == store_addr));
  assign store_taken = store_valid && store_hit;

  assign store_code = write_code ^ {{(CODE_W - 2) {1'b0}}, store_taken ? store_flip : 2'b00};

  assign ram_wdata = grant_init ? zero_code : (grant_cw && cw_poison) ? forced_code : store_code;

  eld_ram_1rw #(
      .DEPTH (DEPTH),
      .WIDTH (CODE_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Walk the table once after reset
  always @(posedge clk) begin
    if (rst) begin
      init_active_reg <= 1'b1;
      init_addr_reg   <= {ADDR_W{1'b0}};
    end else if (init_active_reg) begin
      init_addr_reg <= init_addr_reg + ADDR_ONE;
      if (init_addr_reg == LAST_ADDR) begin
        init_active_reg <= 1'b0;
      end
    end
  end

  // Tag the granted operation
  always @(*) begin
    grant_op = OP_NONE;
    if (grant_rd) begin
      grant_op = OP_DBA_READ;
    end else if (grant_rmw_wb) begin
      grant_op = rmw_host_reg ? OP_HOST_RMW_WRITE : OP_RMW_WRITE;
    end else if (grant_rmw) begin
      grant_op = OP_RMW_READ;
    end else if (grant_host_read) begin
      grant_op = OP_HOST_READ;
    end else if (grant_host_write) begin
      grant_op = OP_HOST_WRITE;
    end else if (grant_host_rmw) begin
      grant_op = OP_HOST_RMW_READ;
    end else if (grant_cr) begin
      grant_op = OP_COPY_READ;
    end else if (grant_scrub_rd) begin
      grant_op = OP_SCRUB_READ;
    end
  end

  // Register the RAM output, then decode, then register the result
  always @(posedge clk) begin
    if (rst) begin
      s1_op_reg <= OP_NONE;
      s2_op_reg <= OP_NONE;
      s3_op_reg <= OP_NONE;
    end else begin
      s1_op_reg <= grant_op;
      s2_op_reg <= s1_op_reg;
      s3_op_reg <= s2_op_reg;
    end
  end

  always @(posedge clk) begin
    s1_addr_reg   <= ram_addr;
    s1_flip_reg   <= grant_rd ? rd_flip : 2'b00;
    s2_addr_reg   <= s1_addr_reg;
    s2_code_reg   <= ram_rdata ^ {{(CODE_W - 2) {1'b0}}, s1_flip_reg};
    s3_addr_reg   <= s2_addr_reg;
    s3_data_reg   <= decoded_data;
    s3_single_reg <= decoded_single;
    s3_double_reg <= decoded_double;
  end

  // The syndrome is not recorded
  /* verilator lint_off PINCONNECTEMPTY */
  eld_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .codeword    (s2_code_reg),
      .data_out    (decoded_data),
      .single_error(decoded_single),
      .double_error(decoded_double),
      .syndrome    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s3_read = (s3_op_reg == OP_DBA_READ) || (s3_op_reg == OP_HOST_READ) ||
      (s3_op_reg == OP_RMW_READ) || (s3_op_reg == OP_HOST_RMW_READ) ||
      (s3_op_reg == OP_COPY_READ) || (s3_op_reg == OP_SCRUB_READ);
  assign s3_rmw_read = (s3_op_reg == OP_RMW_READ) || (s3_op_reg == OP_HOST_RMW_READ);
  assign s3_rmw_ok = s3_rmw_read && !s3_double_reg && !rmw_cancel;

  // Answer the clients
  assign rsp_data = s3_data_reg;
  assign rsp_ue = s3_double_reg;
  assign rd_rsp_valid = (s3_op_reg == OP_DBA_READ);
  assign cr_rsp_valid = (s3_op_reg == OP_COPY_READ);
  assign host_rsp_valid = (s3_op_reg == OP_HOST_READ) || (s3_op_reg == OP_HOST_WRITE) ||
      (s3_op_reg == OP_HOST_RMW_WRITE) || ((s3_op_reg == OP_HOST_RMW_READ) && s3_double_reg) ||
      (rmw_cancel_done && rmw_host_reg);
  assign host_rsp_ue = s3_double_reg &&
      ((s3_op_reg == OP_HOST_READ) || (s3_op_reg == OP_HOST_RMW_READ));
  assign rmw_rsp_valid = (s3_op_reg == OP_RMW_WRITE) ||
      ((s3_op_reg == OP_RMW_READ) && s3_double_reg) || (rmw_cancel_done && !rmw_host_reg);
  assign rmw_rsp_dropped = (s3_op_reg == OP_RMW_READ) && s3_double_reg;

  // Hold one read-modify-write until its write-back. Another write to the
  // entry in between cancels the write-back, which orders the update
  // before that write. Copy reads wait meanwhile, so that a copy-back never
  // reads an entry whose update is still pending.
  //
  // Each writer's address is compared beside the arbiter rather than after the
  // address mux, because the hit reaches the host response in the same cycle.
  // The grants are exclusive, so this matches a compare of ram_addr.
  assign rmw_hit = rmw_busy_reg &&
      ((grant_wa && (wa_addr == rmw_addr_reg)) || (grant_wb && (wb_addr == rmw_addr_reg)) ||
       (grant_host_write && (host_addr == rmw_addr_reg)) ||
       (grant_cw && (cw_addr == rmw_addr_reg)));
  assign rmw_cancel = rmw_cancel_reg || rmw_hit;
  assign rmw_cancel_done = (s3_rmw_read && !s3_double_reg && rmw_cancel) ||
      (rmw_wb_valid_reg && rmw_hit);

  always @(posedge clk) begin
    if (rst) begin
      rmw_busy_reg <= 1'b0;
      rmw_wb_valid_reg <= 1'b0;
      rmw_cancel_reg <= 1'b0;
    end else begin
      if (grant_rmw || grant_host_rmw) begin
        rmw_busy_reg <= 1'b1;
      end else if (grant_rmw_wb || (s3_rmw_read && (s3_double_reg || rmw_cancel)) ||
                   (rmw_wb_valid_reg && rmw_hit)) begin
        rmw_busy_reg <= 1'b0;
      end

      if (grant_rmw || grant_host_rmw) begin
        rmw_cancel_reg <= 1'b0;
      end else if (rmw_hit) begin
        rmw_cancel_reg <= 1'b1;
      end

      if (s3_rmw_ok) begin
        rmw_wb_valid_reg <= 1'b1;
      end else if (grant_rmw_wb || rmw_hit) begin
        rmw_wb_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_rmw) begin
      rmw_host_reg <= 1'b0;
      rmw_addr_reg <= rmw_addr;
      rmw_data_reg <= rmw_data;
      rmw_mask_reg <= rmw_mask;
    end else if (grant_host_rmw) begin
      rmw_host_reg <= 1'b1;
      rmw_addr_reg <= host_addr;
      rmw_data_reg <= host_data;
      rmw_mask_reg <= host_mask;
    end
    if (s3_rmw_ok) begin
      rmw_wb_data_reg <= (s3_data_reg & ~rmw_mask_reg) | (rmw_data_reg & rmw_mask_reg);
    end
  end

  // Watch for other writes to the entry under scrub
  assign scrub_hit = scrub_busy_reg &&
      ((grant_wa && (wa_addr == scrub_target_reg)) || (grant_wb && (wb_addr == scrub_target_reg)) ||
       (grant_rmw_wb && (rmw_addr_reg == scrub_target_reg)) ||
       (grant_host_write && (host_addr == scrub_target_reg)) ||
       (grant_cw && (cw_addr == scrub_target_reg)));
  assign scrub_cancel = scrub_cancel_reg || scrub_hit;

  // Scrub one entry per tick in idle cycles
  always @(posedge clk) begin
    if (rst) begin
      scrub_want_reg <= 1'b0;
      scrub_busy_reg <= 1'b0;
      scrub_walk_reg <= {ADDR_W{1'b0}};
      scrub_cancel_reg <= 1'b0;
      scrub_wb_valid_reg <= 1'b0;
    end else begin
      if (grant_scrub_rd) begin
        scrub_want_reg <= 1'b0;
      end else if (scrub_tick && run) begin
        scrub_want_reg <= 1'b1;
      end

      if (grant_scrub_rd) begin
        scrub_walk_reg <= (scrub_walk_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : scrub_walk_reg + ADDR_ONE;
      end

      if (grant_scrub_rd) begin
        scrub_cancel_reg <= 1'b0;
      end else if (scrub_hit) begin
        scrub_cancel_reg <= 1'b1;
      end

      if (grant_scrub_rd) begin
        scrub_busy_reg <= 1'b1;
      end else if (s3_op_reg == OP_SCRUB_READ) begin
        scrub_busy_reg <= s3_single_reg && !scrub_cancel;
      end else if (grant_scrub_wb || (scrub_wb_valid_reg && scrub_hit)) begin
        scrub_busy_reg <= 1'b0;
      end

      if ((s3_op_reg == OP_SCRUB_READ) && s3_single_reg && !scrub_cancel) begin
        scrub_wb_valid_reg <= 1'b1;
      end else if (grant_scrub_wb || scrub_hit) begin
        scrub_wb_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_scrub_rd) begin
      scrub_target_reg <= scrub_walk_reg;
    end
    if (s3_op_reg == OP_SCRUB_READ) begin
      scrub_wb_data_reg <= s3_data_reg;
    end
  end

  // Classify the error of each read
  always @(*) begin
    event_sev = `ELD_SEV_CE;
    event_ierr = `ELD_IERR_SINGLE_BIT;
    event_covered = 1'b0;
    if (s3_double_reg) begin
      event_sev = `ELD_SEV_UE;
      case (s3_op_reg)
        OP_HOST_READ: begin
          event_ierr = `ELD_IERR_HOST_READ;
          event_covered = 1'b1;
        end
        OP_RMW_READ, OP_HOST_RMW_READ: event_ierr = `ELD_IERR_RMW_DROPPED;
        OP_COPY_READ: event_ierr = `ELD_IERR_COPY_FORCED;
        default: event_ierr = `ELD_IERR_DOUBLE_BIT;
      endcase
    end
  end

  // Queue the events and count one that finds the queue full
  assign event_push = s3_read && (s3_single_reg || s3_double_reg);
  assign ev_lost = event_push && !event_push_ready;

  eld_fifo #(
      .WIDTH(EV_W),
      .DEPTH(EV_DEPTH)
  ) u_events (
      .clk    (clk),
      .rst    (rst),
      .s_valid(event_push),
      .s_ready(event_push_ready),
      .s_data ({event_sev, event_ierr, event_covered, s3_addr_reg}),
      .m_valid(ev_valid),
      .m_ready(ev_ready),
      .m_data (event_head),
      .count  (event_count)
  );

  // Turn the RAM address into the global index
  assign event_head_addr = event_head[ADDR_W-1:0];
  assign event_wide_addr = {{PORT_W{1'b0}}, event_head_addr};
  assign event_port = event_wide_addr[LOCAL_W+:PORT_W];
  assign event_local = event_wide_addr[LOCAL_W-1:0];

  assign ev_sev = event_head[EV_W-1-:2];
  assign ev_ierr = event_head[EV_W-3-:8];
  assign ev_covered = event_head[ADDR_W];
  assign ev_addr = EV_ADDR_FLAGS | ({{(64 - PORT_W) {1'b0}}, event_port} << GLOBAL_LOCAL_W) |
      {{(64 - LOCAL_W) {1'b0}}, event_local};

endmodule
