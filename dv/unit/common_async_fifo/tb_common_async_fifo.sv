// Asynchronous FIFO testbench

module tb_common_async_fifo;

  localparam int WIDTH = 40;
  localparam int DEPTH = 16;

  // Line clock 311.04 MHz, core clock 480 MHz
  localparam realtime WR_HALF_PERIOD = 1.6075ns;
  localparam realtime RD_HALF_PERIOD = 1.0417ns;

  logic             wr_clk;
  logic             wr_rst;
  logic             wr_flush;
  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic             wr_overflow;
  logic             rd_clk;
  logic             rd_rst;
  logic             rd_flush;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] expected         [$];
  int               accepted;
  int               popped;
  int               dropped;
  int               overflows;
  int               errors;
  int               wr_valid_percent;
  int               rd_ready_percent;
  logic             started;

  initial wr_clk = 1'b0;
  always #(WR_HALF_PERIOD) wr_clk = !wr_clk;
  initial begin
    rd_clk = 1'b0;
    #0.37ns;
    forever #(RD_HALF_PERIOD) rd_clk = !rd_clk;
  end

  eld_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk     (wr_clk),
      .wr_rst     (wr_rst),
      .wr_flush   (wr_flush),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_overflow(wr_overflow),
      .rd_clk     (rd_clk),
      .rd_rst     (rd_rst),
      .rd_flush   (rd_flush),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data)
  );

  bind eld_async_fifo eld_async_fifo_checker #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_checker (
      .wr_clk         (wr_clk),
      .wr_rst         (wr_rst),
      .wr_flush       (wr_flush),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_overflow    (wr_overflow),
      .wr_full_reg    (wr_full_reg),
      .wr_ptr_bin_reg (wr_ptr_bin_reg),
      .wr_ptr_gray_reg(wr_ptr_gray_reg),
      .rd_clk         (rd_clk),
      .rd_rst         (rd_rst),
      .rd_flush       (rd_flush),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_data        (rd_data),
      .rd_ptr_bin_reg (rd_ptr_bin_reg),
      .rd_ptr_gray_reg(rd_ptr_gray_reg)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom()});
  endfunction

  // Score the write side and count dropped offers
  always @(posedge wr_clk) begin
    if (!wr_rst && !wr_flush && wr_valid) begin
      if (wr_ready) begin
        expected.push_back(wr_data);
        accepted++;
      end else begin
        dropped++;
      end
    end
    if (started && wr_overflow) begin
      overflows++;
    end
  end

  // Score the read side
  always @(posedge rd_clk) begin
    if (!rd_rst && rd_valid && rd_ready) begin
      if (expected.size() == 0) begin
        $error("pop from an empty scoreboard");
        errors++;
      end else begin
        if (rd_data !== expected[0]) begin
          $error("popped %h, expected %h", rd_data, expected[0]);
          errors++;
        end
        void'(expected.pop_front());
      end
      popped++;
    end
  end

  // Drive a new offer whenever the last one was taken or dropped
  always @(negedge wr_clk) begin
    if (wr_rst) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= ($urandom_range(99) < wr_valid_percent);
      wr_data  <= random_word();
    end
  end

  always @(negedge rd_clk) begin
    rd_ready <= ($urandom_range(99) < rd_ready_percent);
  end

  task automatic run_phase(input int wr_percent, input int rd_percent, input int wr_cycles);
    wr_valid_percent = wr_percent;
    rd_ready_percent = rd_percent;
    $display("%t phase: write %0d%%, read %0d%%, %0d line cycles", $realtime, wr_percent,
             rd_percent, wr_cycles);
    repeat (wr_cycles) @(posedge wr_clk);
  endtask

  task automatic drain();
    wr_valid_percent = 0;
    rd_ready_percent = 100;
    repeat (DEPTH * 4 + 20) @(posedge rd_clk);
    if (expected.size() != 0) begin
      $error("%0d words never came out", expected.size());
      errors++;
    end
  endtask

  initial begin
    started = 1'b0;
    errors = 0;
    accepted = 0;
    popped = 0;
    dropped = 0;
    overflows = 0;
    wr_valid_percent = 0;
    rd_ready_percent = 0;
    wr_flush = 1'b0;
    rd_flush = 1'b0;
    wr_rst = 1'b1;
    rd_rst = 1'b1;
    repeat (5) @(posedge wr_clk);
    wr_rst  <= 1'b0;
    started <= 1'b1;
    @(posedge rd_clk);
    rd_rst <= 1'b0;

    // Normal operation drains faster than the line fills
    run_phase(100, 100, 3000);
    run_phase(70, 80, 3000);
    if (dropped != 0) begin
      $error("%0d words dropped while the reader kept up", dropped);
      errors++;
    end

    // Overflow when the reader stalls
    run_phase(100, 20, 3000);
    run_phase(60, 5, 3000);
    run_phase(50, 50, 3000);
    drain();
    if (dropped == 0) begin
      $error("stall phases produced no overflow");
      errors++;
    end

    // Both sides reset together in mid-traffic
    run_phase(90, 30, 500);
    @(posedge wr_clk);
    wr_rst <= 1'b1;
    rd_rst <= 1'b1;
    repeat (4) @(posedge wr_clk);
    expected.delete();
    wr_rst <= 1'b0;
    rd_rst <= 1'b0;
    run_phase(90, 60, 3000);
    drain();

    // Read side reset alone, write side flushed across it
    run_phase(90, 30, 300);
    @(posedge rd_clk);
    rd_rst <= 1'b1;
    @(posedge wr_clk);
    wr_flush <= 1'b1;
    repeat (10) @(posedge wr_clk);
    rd_rst <= 1'b0;
    repeat (3) @(posedge wr_clk);
    expected.delete();
    wr_flush <= 1'b0;
    run_phase(90, 60, 3000);
    drain();

    // Write side reset alone, read side flushed across it
    run_phase(90, 30, 300);
    wr_valid_percent = 0;
    @(posedge wr_clk);
    wr_rst <= 1'b1;
    @(posedge rd_clk);
    rd_flush <= 1'b1;
    repeat (10) @(posedge wr_clk);
    expected.delete();
    wr_rst <= 1'b0;
    repeat (3) @(posedge rd_clk);
    rd_flush <= 1'b0;
    run_phase(90, 60, 3000);
    drain();

    repeat (4) @(posedge wr_clk);
    if (overflows != dropped) begin
      $error("%0d overflow pulses for %0d dropped words", overflows, dropped);
      errors++;
    end
    $display("%0d accepted, %0d popped, %0d dropped, %0d overflow pulses, %0d errors", accepted,
             popped, dropped, overflows, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule
