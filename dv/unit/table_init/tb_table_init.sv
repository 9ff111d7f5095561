// Table initialization testbench at full size

`include "eld_defs.vh"

module tb_table_init;

  localparam int NUM_PORTS = 8;
  localparam int ONUS = 256;
  localparam int ALLOCS = 1024;
  localparam int NUM_TABLES = 4;
  localparam int SLA = 0;
  localparam int REPORT = 1;
  localparam int STATE = 2;
  localparam int ONU = 3;
  localparam int STATE_W = `ELD_STATE_DATA_W;

  logic                  clk;
  logic                  rst;
  logic [NUM_TABLES-1:0] init_done;
  logic [NUM_TABLES-1:0] rd_valid;
  logic [NUM_TABLES-1:0] rd_fire;
  logic [NUM_TABLES-1:0] rd_ready;
  logic [NUM_TABLES-1:0] rsp_valid;
  logic [NUM_TABLES-1:0] rsp_ue;
  logic [NUM_TABLES-1:0] rsp_nonzero;
  logic [NUM_TABLES-1:0] ev_valid;
  logic [NUM_TABLES-1:0] host_ready;
  logic [NUM_TABLES-1:0] host_rsp_valid;
  logic [          63:0] host_rdata     [NUM_TABLES];
  logic [           1:0] host_resp      [NUM_TABLES];
  logic [           2:0] rd_port;
  logic [           9:0] rd_index;
  logic                  rd_slot;
  logic                  host_valid;
  logic [           2:0] host_table;
  logic [           2:0] host_port;
  logic [           9:0] host_index;
  logic                  host_word;
  logic                  host_high;
  logic [          95:0] sla_data;
  logic [          31:0] report_data;
  logic [   STATE_W-1:0] state_data;
  logic [          31:0] onu_data;

  int                    errors;
  int                    cycle;
  int                    done_cycle     [NUM_TABLES];
  int                    responses      [NUM_TABLES];
  int                    host_answers;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  eld_table_sla #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_sla (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done[SLA]),
      .dba_rd_valid  (rd_valid[SLA]),
      .dba_rd_ready  (rd_ready[SLA]),
      .dba_rd_port   (rd_port),
      .dba_rd_index  (rd_index),
      .dba_rsp_valid (rsp_valid[SLA]),
      .dba_rsp_data  (sla_data),
      .dba_rsp_ue    (rsp_ue[SLA]),
      .commit_apply  (8'h00),
      .active_bank   (),
      .copy_busy     (),
      .host_req_valid(host_valid),
      .host_req_ready(host_ready[SLA]),
      .host_req_write(1'b0),
      .host_req_table(host_table),
      .host_req_port (host_port),
      .host_req_index(host_index),
      .host_req_word (host_word),
      .host_req_wdata(64'h0),
      .host_req_wstrb(8'h00),
      .host_rsp_valid(host_rsp_valid[SLA]),
      .host_rsp_rdata(host_rdata[SLA]),
      .host_rsp_resp (host_resp[SLA]),
      .scrub_enable  (1'b0),
      .scrub_interval(16'd256),
      .inject_arm    (1'b0),
      .inject_double (1'b0),
      .store_wait(1'b0),
      .store_double(1'b0),
      .store_target(17'd0),
      .store_taken(),
      .ev_valid      (ev_valid[SLA]),
      .ev_ready      (1'b1),
      .ev_record     (),
      .ev_sev        (),
      .ev_ierr       (),
      .ev_addr       (),
      .ev_covered    (),
      .ev_lost       ()
  );

  eld_table_report #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_report (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done[REPORT]),
      .dba_rd_valid  (rd_valid[REPORT]),
      .dba_rd_ready  (rd_ready[REPORT]),
      .dba_rd_port   (rd_port),
      .dba_rd_index  (rd_index),
      .dba_rd_slot   (rd_slot),
      .dba_rsp_valid (rsp_valid[REPORT]),
      .dba_rsp_data  (report_data),
      .dba_rsp_ue    (rsp_ue[REPORT]),
      .ing_wr_valid  (1'b0),
      .ing_wr_ready  (),
      .ing_wr_port   (3'd0),
      .ing_wr_index  (10'd0),
      .ing_wr_slot   (1'b0),
      .ing_wr_data   (32'h0),
      .host_req_valid(host_valid),
      .host_req_ready(host_ready[REPORT]),
      .host_req_write(1'b0),
      .host_req_table(host_table),
      .host_req_port (host_port),
      .host_req_index(host_index),
      .host_req_word (host_word),
      .host_req_wdata(64'h0),
      .host_req_wstrb(8'h00),
      .host_rsp_valid(host_rsp_valid[REPORT]),
      .host_rsp_rdata(host_rdata[REPORT]),
      .host_rsp_resp (host_resp[REPORT]),
      .scrub_enable  (1'b0),
      .scrub_interval(16'd256),
      .inject_arm    (1'b0),
      .inject_double (1'b0),
      .store_wait(1'b0),
      .store_double(1'b0),
      .store_target(17'd0),
      .store_taken(),
      .ev_valid      (ev_valid[REPORT]),
      .ev_ready      (1'b1),
      .ev_record     (),
      .ev_sev        (),
      .ev_ierr       (),
      .ev_addr       (),
      .ev_covered    (),
      .ev_lost       ()
  );

  eld_table_state #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_state (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done[STATE]),
      .dba_rd_valid  (rd_valid[STATE]),
      .dba_rd_ready  (rd_ready[STATE]),
      .dba_rd_port   (rd_port),
      .dba_rd_index  (rd_index),
      .dba_rsp_valid (rsp_valid[STATE]),
      .dba_rsp_data  (state_data),
      .dba_rsp_ue    (rsp_ue[STATE]),
      .dba_wr_valid  (1'b0),
      .dba_wr_ready  (),
      .dba_wr_port   (3'd0),
      .dba_wr_index  (10'd0),
      .dba_wr_data   ('0),
      .host_req_valid(host_valid),
      .host_req_ready(host_ready[STATE]),
      .host_req_write(1'b0),
      .host_req_table(host_table),
      .host_req_port (host_port),
      .host_req_index(host_index),
      .host_req_word (host_word),
      .host_req_high (host_high),
      .host_req_wdata(64'h0),
      .host_req_wstrb(8'h00),
      .host_rsp_valid(host_rsp_valid[STATE]),
      .host_rsp_rdata(host_rdata[STATE]),
      .host_rsp_resp (host_resp[STATE]),
      .scrub_enable  (1'b0),
      .scrub_interval(16'd256),
      .inject_arm    (1'b0),
      .inject_double (1'b0),
      .store_wait(1'b0),
      .store_double(1'b0),
      .store_target(17'd0),
      .store_taken(),
      .ev_valid      (ev_valid[STATE]),
      .ev_ready      (1'b1),
      .ev_record     (),
      .ev_sev        (),
      .ev_ierr       (),
      .ev_addr       (),
      .ev_covered    (),
      .ev_lost       ()
  );

  eld_table_onu #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS),
      .ALLOCS_PER_PORT(ALLOCS)
  ) u_onu (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done[ONU]),
      .dba_rd_valid   (rd_valid[ONU]),
      .dba_rd_ready   (rd_ready[ONU]),
      .dba_rd_port    (rd_port),
      .dba_rd_onu     (rd_index[7:0]),
      .dba_rsp_valid  (rsp_valid[ONU]),
      .dba_rsp_data   (onu_data),
      .dba_rsp_ue     (rsp_ue[ONU]),
      .rmw_valid      (1'b0),
      .rmw_ready      (),
      .rmw_port       (3'd0),
      .rmw_onu        (8'd0),
      .rmw_eqd        (18'd0),
      .rmw_rsp_valid  (),
      .rmw_rsp_dropped(),
      .host_req_valid (host_valid),
      .host_req_ready (host_ready[ONU]),
      .host_req_write (1'b0),
      .host_req_table (host_table),
      .host_req_port  (host_port),
      .host_req_index (host_index),
      .host_req_word  (host_word),
      .host_req_wdata (64'h0),
      .host_req_wstrb (8'h00),
      .host_rsp_valid (host_rsp_valid[ONU]),
      .host_rsp_rdata (host_rdata[ONU]),
      .host_rsp_resp  (host_resp[ONU]),
      .scrub_enable   (1'b0),
      .scrub_interval (16'd256),
      .inject_arm     (1'b0),
      .inject_double  (1'b0),
      .store_wait(1'b0),
      .store_double(1'b0),
      .store_target(17'd0),
      .store_taken(),
      .ev_valid       (ev_valid[ONU]),
      .ev_ready       (1'b1),
      .ev_record      (),
      .ev_sev         (),
      .ev_ierr        (),
      .ev_addr        (),
      .ev_covered     (),
      .ev_lost        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_nonzero = {onu_data != '0, state_data != '0, report_data != '0, sla_data != '0};

  // Check every read and every event
  always @(posedge clk) begin
    if (!rst) begin
      for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
        if (!init_done[table_index] && (rd_ready[table_index] || host_ready[table_index])) begin
          $error("table %0d ready during initialization", table_index);
          errors++;
        end
        if (init_done[table_index] && done_cycle[table_index] < 0) begin
          done_cycle[table_index] = cycle;
        end
        if (rsp_valid[table_index]) begin
          responses[table_index]++;
          if (rsp_ue[table_index] || rsp_nonzero[table_index]) begin
            $error("table %0d read back ue %b or nonzero data", table_index, rsp_ue[table_index]);
            errors++;
          end
        end
        if (ev_valid[table_index]) begin
          $error("table %0d recorded an error after initialization", table_index);
          errors++;
        end
        if (host_rsp_valid[table_index] && table_index == STATE) host_answers++;
        if (host_rsp_valid[table_index] &&
            (host_resp[table_index] !== `ELD_RESP_OKAY || host_rdata[table_index] !== '0)) begin
          $error("table %0d host read %h resp %b", table_index, host_rdata[table_index],
                 host_resp[table_index]);
          errors++;
        end
      end
      cycle = cycle + 1;
    end
  end

  // Note each accepted DBA read for the next negative edge
  always @(posedge clk) begin
    rd_fire <= rd_valid & rd_ready;
  end

  // Read every entry of one table on its DBA port, each read held until
  // taken, since a report read waits for the clear of the one before
  task automatic read_all(int table_index, int ports, int per_port, int slots);
    for (int slot = 0; slot < slots; slot++) begin
      for (int port = 0; port < ports; port++) begin
        for (int index = 0; index < per_port; index++) begin
          rd_valid = '0;
          rd_valid[table_index] = 1'b1;
          rd_port = 3'(port);
          rd_index = 10'(index);
          rd_slot = 1'(slot);
          do @(negedge clk); while (!rd_fire[table_index]);
        end
      end
    end
    rd_valid = '0;
    repeat (6) @(negedge clk);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst = 1'b1;
    rd_valid = '0;
    rd_port = '0;
    rd_index = '0;
    rd_slot = 1'b0;
    host_valid = 1'b0;
    host_table = '0;
    host_port = '0;
    host_index = '0;
    host_word = 1'b0;
    host_high = 1'b0;
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      done_cycle[table_index] = -1;
      responses[table_index]  = 0;
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Offer a read to every table from the first cycle
    $display("table_init: initialization at full size");
    rd_valid = '1;
    while (init_done != '1) @(negedge clk);
    @(negedge clk);
    rd_valid = '0;
    repeat (6) @(negedge clk);
    $display("table_init: done after %0d %0d %0d %0d cycles", done_cycle[SLA], done_cycle[REPORT],
             done_cycle[STATE], done_cycle[ONU]);
    if (done_cycle[SLA] != NUM_PORTS * ALLOCS || done_cycle[REPORT] != NUM_PORTS * ALLOCS ||
        done_cycle[STATE] != NUM_PORTS * ALLOCS || done_cycle[ONU] != NUM_PORTS * ONUS) begin
      $error("initialization does not take one cycle an entry");
      errors++;
    end
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      responses[table_index] = 0;
    end

    // Every entry reads back as zero with good check bits
    $display("table_init: read back every entry");
    read_all(SLA, NUM_PORTS, ALLOCS, 1);
    read_all(REPORT, NUM_PORTS, ALLOCS, 2);
    read_all(STATE, NUM_PORTS, ALLOCS, 1);
    read_all(ONU, NUM_PORTS, ONUS, 1);
    if (responses[SLA] != NUM_PORTS * ALLOCS || responses[REPORT] != 2 * NUM_PORTS * ALLOCS ||
        responses[STATE] != NUM_PORTS * ALLOCS || responses[ONU] != NUM_PORTS * ONUS) begin
      $error("responses %0d %0d %0d %0d", responses[SLA], responses[REPORT], responses[STATE],
             responses[ONU]);
      errors++;
    end

    // Sample the SLA shadow bank through the host window
    $display("table_init: sample the shadow bank");
    for (int sample = 0; sample < 256; sample ++) begin
      @(negedge clk);
      host_valid = 1'b1;
      host_table = 3'd0;
      host_port  = 3'($urandom_range(NUM_PORTS - 1));
      host_index = 10'($urandom_range(ALLOCS - 1));
      host_word  = 1'($urandom_range(1));
      @(negedge clk);
      host_valid = 1'b0;
      repeat (5) @(negedge clk);
    end

    // Sample all four words of the state table through its two windows
    $display("table_init: sample the state table");
    host_answers = 0;
    for (int sample = 0; sample < 256; sample++) begin
      @(negedge clk);
      host_valid = 1'b1;
      host_table = 3'd3;
      host_port  = 3'($urandom_range(NUM_PORTS - 1));
      host_index = 10'($urandom_range(ALLOCS - 1));
      host_word  = 1'(sample % 2);
      host_high  = 1'((sample / 2) % 2);
      @(negedge clk);
      host_valid = 1'b0;
      host_high  = 1'b0;
      repeat (5) @(negedge clk);
    end
    if (host_answers != 256) begin
      $error("%0d state host reads answered of 256", host_answers);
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
