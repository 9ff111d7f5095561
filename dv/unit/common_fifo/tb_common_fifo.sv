// Synchronous FIFO testbench

module common_fifo_lane #(
    parameter string NAME  = "fifo",
    parameter int    WIDTH = 16,
    parameter int    DEPTH = 16
) (
    input  logic clk,
    output logic done
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst;
  logic               s_valid;
  logic               s_ready;
  logic [  WIDTH-1:0] s_data;
  logic               m_valid;
  logic               m_ready;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] expected      [$];
  int                 accepted;
  int                 popped;
  int                 valid_percent;
  int                 ready_percent;
  int                 errors;

  eld_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom_range(1));
    return word;
  endfunction

  // Score both ports on every edge
  always @(posedge clk) begin
    if (!rst) begin
      if (int'(count) != expected.size()) begin
        $error("%s: count %0d, scoreboard holds %0d", NAME, count, expected.size());
        errors++;
      end
      if (m_valid && m_ready) begin
        if (expected.size() == 0) begin
          $error("%s: pop from an empty scoreboard", NAME);
          errors++;
        end else begin
          if (m_data !== expected[0]) begin
            $error("%s: popped %h, expected %h", NAME, m_data, expected[0]);
            errors++;
          end
          void'(expected.pop_front());
        end
        popped++;
      end
      if (s_valid && s_ready) begin
        expected.push_back(s_data);
        accepted++;
      end
    end
  end

  task automatic drive_random(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      if (!s_valid || s_ready) begin
        s_valid = ($urandom_range(99) < valid_percent);
        s_data  = random_word();
      end
      m_ready = ($urandom_range(99) < ready_percent);
    end
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    s_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    expected.delete();
  endtask

  initial begin
    int streamed;
    done = 1'b0;
    errors = 0;
    accepted = 0;
    popped = 0;
    rst = 1'b1;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Access in the first cycle after reset
    s_valid = 1'b1;
    s_data = random_word();
    m_ready = 1'b1;
    @(negedge clk);
    if (accepted != 1) begin
      $error("%s: write in the first cycle after reset was not accepted", NAME);
      errors++;
    end
    s_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (popped != 1) begin
      $error("%s: first word after reset did not come out", NAME);
      errors++;
    end

    // Random traffic at several loads
    for (int phase = 0; phase < 6; phase++) begin
      valid_percent = (phase % 3 == 0) ? 90 : (phase % 3 == 1) ? 50 : 100;
      ready_percent = (phase < 3) ? 80 : 30;
      $display("%s: random phase %0d, valid %0d%%, ready %0d%%", NAME, phase, valid_percent,
               ready_percent);
      drive_random(4 * DEPTH + 2000);
    end

    // Fill to full, then drain
    $display("%s: fill and drain", NAME);
    valid_percent = 100;
    ready_percent = 0;
    drive_random(DEPTH + 10);
    if (int'(count) != DEPTH || s_ready) begin
      $error("%s: not full after %0d writes (count %0d)", NAME, DEPTH + 10, count);
      errors++;
    end
    valid_percent = 0;
    ready_percent = 100;
    drive_random(DEPTH + 10);
    if (count != 0 || m_valid) begin
      $error("%s: not empty after draining (count %0d)", NAME, count);
      errors++;
    end

    // Stream at one word per cycle
    $display("%s: throughput", NAME);
    valid_percent = 100;
    ready_percent = 100;
    drive_random(20);
    streamed = popped;
    drive_random(200);
    if (popped - streamed != 200) begin
      $error("%s: %0d words in 200 streaming cycles", NAME, popped - streamed);
      errors++;
    end

    // Reset in mid-traffic, then use the FIFO at once
    $display("%s: reset under traffic", NAME);
    valid_percent = 70;
    ready_percent = 40;
    drive_random(DEPTH + 37);
    apply_reset(3);
    s_valid = 1'b1;
    s_data  = random_word();
    m_ready = 1'b0;
    @(negedge clk);
    if (expected.size() != 1) begin
      $error("%s: write in the first cycle after a mid-traffic reset was lost", NAME);
      errors++;
    end
    drive_random(3000);

    // Drain and finish
    valid_percent = 0;
    ready_percent = 100;
    drive_random(DEPTH + 10);
    if (expected.size() != 0) begin
      $error("%s: %0d words never came out", NAME, expected.size());
      errors++;
    end
    $display("%s: %0d accepted, %0d popped, %0d errors", NAME, accepted, popped, errors);
    done = 1'b1;
  end

endmodule

module tb_common_fifo;

  logic clk;
  logic flops_done;
  logic ram_done;

  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  bind eld_fifo_flops eld_fifo_flops_checker #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W),
      .ADDR_W (ADDR_W)
  ) u_checker (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (s_valid),
      .s_ready   (s_ready),
      .m_valid   (m_valid),
      .m_ready   (m_ready),
      .m_data    (m_data),
      .count     (count),
      .wr_ptr_reg(wr_ptr_reg),
      .rd_ptr_reg(rd_ptr_reg)
  );

  bind eld_fifo_ram eld_fifo_ram_checker #(
      .WIDTH         (WIDTH),
      .DEPTH         (DEPTH),
      .COUNT_W       (COUNT_W),
      .OUTPUT_COUNT_W(OUTPUT_COUNT_W)
  ) u_checker (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .count         (count),
      .ram_count_reg (ram_count_reg),
      .inflight_reg  (inflight_reg),
      .output_count  (output_count),
      .output_push   (output_push),
      .output_s_ready(output_s_ready),
      .ram_read      (ram_read),
      .ram_write     (ram_write)
  );

  // Flops below 4,096 bits, register files above
  common_fifo_lane #(
      .NAME ("flops 16x16"),
      .WIDTH(16),
      .DEPTH(16)
  ) u_flops (
      .clk (clk),
      .done(flops_done)
  );

  common_fifo_lane #(
      .NAME ("ram 200x40"),
      .WIDTH(40),
      .DEPTH(200)
  ) u_ram (
      .clk (clk),
      .done(ram_done)
  );

  initial begin
    wait (flops_done && ram_done);
    if (u_flops.errors != 0 || u_ram.errors != 0) begin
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
