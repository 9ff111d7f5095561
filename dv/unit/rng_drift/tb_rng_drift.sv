// Drift tracking unit testbench

`include "eld_defs.vh"

module tb_rng_drift;

  localparam NUM_PORTS = 8;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  reg  [NUM_PORTS-1:0]      drift_valid = '0;
  wire [NUM_PORTS-1:0]      drift_ready;
  reg  [11*NUM_PORTS-1:0]   drift_onu = '0;
  reg  [9*NUM_PORTS-1:0]    drift_offset = '0;
  reg  [18*NUM_PORTS-1:0]   drift_eqd = '0;
  wire                      rmw_valid;
  reg                       rmw_ready = 1'b0;
  wire [2:0]                rmw_port;
  wire [7:0]                rmw_onu;
  wire [17:0]               rmw_eqd;
  wire [32*NUM_PORTS-1:0]   drift_written;

  eld_rng_drift #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .s_drift_valid (drift_valid),
      .s_drift_ready (drift_ready),
      .s_drift_onu   (drift_onu),
      .s_drift_offset(drift_offset),
      .s_drift_eqd   (drift_eqd),
      .m_rmw_valid   (rmw_valid),
      .m_rmw_ready   (rmw_ready),
      .m_rmw_port    (rmw_port),
      .m_rmw_onu     (rmw_onu),
      .m_rmw_eqd     (rmw_eqd),
      .drift_written (drift_written)
  );

  // Expected writes per port, in sample order
  int unsigned expected[NUM_PORTS][$];
  int taken[NUM_PORTS];
  int errors = 0;
  int seen = 0;
  bit running = 1'b1;

  // Compute the absolute delay the specification gives
  function automatic int unsigned absolute(input int eqd, input int offset);
    int value;
    value = eqd - offset;
    if (value < 0) value = 0;
    if (value > 262143) value = 262143;
    return value;
  endfunction

  always @(posedge clk) begin
    int unsigned want;
    int offset;
    if (!rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (drift_valid[p] && drift_ready[p]) begin
          offset = $signed(drift_offset[p*9+:9]);
          expected[p].push_back({p[2:0], drift_onu[p*11+:8], 18'(absolute(drift_eqd[p*18+:18], offset))});
          taken[p]++;
          drift_valid[p] <= 1'b0;
        end
        if (running && (!drift_valid[p] || drift_ready[p]) && $urandom_range(0, 3) == 0) begin
          drift_valid[p] <= 1'b1;
          drift_onu[p*11+:11] <= {p[2:0], 8'($urandom_range(0, 255))};
          drift_offset[p*9+:9] <= 9'($urandom_range(0, 511));
          drift_eqd[p*18+:18] <= ($urandom_range(0, 3) == 0) ? 18'($urandom_range(0, 200)) :
                                 ($urandom_range(0, 3) == 0) ? 18'(262143 - $urandom_range(0, 200)) :
                                 18'($urandom);
        end
      end
      if (rmw_valid && rmw_ready) begin
        if (expected[rmw_port].size() == 0) begin
          $error("unexpected write port %0d", rmw_port);
          errors++;
        end else begin
          want = expected[rmw_port].pop_front();
          if ({rmw_port, rmw_onu, rmw_eqd} !== want[28:0]) begin
            $error("port %0d: got onu %0d eqd %0d, expected onu %0d eqd %0d", rmw_port, rmw_onu, rmw_eqd,
                   want[25:18], want[17:0]);
            errors++;
          end
        end
        seen++;
      end
      rmw_ready <= ($urandom_range(0, 99) < 60);
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    $display("tb_rng_drift: random samples on %0d lanes with a slow table", NUM_PORTS);
    repeat (20000) @(posedge clk);
    running = 1'b0;
    repeat (200) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (expected[p].size() != 0) begin
        $error("port %0d: %0d writes missing", p, expected[p].size());
        errors++;
      end
      if (drift_written[p*32+:32] != taken[p]) begin
        $error("port %0d: counter %0d, samples taken %0d", p, drift_written[p*32+:32], taken[p]);
        errors++;
      end
    end
    $display("tb_rng_drift: %0d writes checked", seen);
    if (errors != 0 || seen < 1000) $fatal(1, "tb_rng_drift: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
