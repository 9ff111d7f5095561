// Synchronizer testbench

module common_sync_pulse_lane #(
    parameter string   NAME       = "pulse",
    parameter realtime SRC_PERIOD = 3.215ns,
    parameter realtime DST_PERIOD = 2.083ns,
    parameter int      PULSES     = 3000
) (
    output logic done,
    output int   errors
);

  // Pulses must be at least two destination periods apart
  localparam int SPACING = int'($ceil(2.0 * DST_PERIOD / SRC_PERIOD)) + 1;

  logic src_clk;
  logic src_rst;
  logic src_pulse;
  logic dst_clk;
  logic dst_rst;
  logic dst_pulse;
  int   sent;
  int   received;

  initial src_clk = 1'b0;
  always #(SRC_PERIOD / 2) src_clk = !src_clk;
  initial begin
    dst_clk = 1'b0;
    #(DST_PERIOD / 3);
    forever #(DST_PERIOD / 2) dst_clk = !dst_clk;
  end

  eld_sync_pulse u_dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_pulse(dst_pulse)
  );

  always @(posedge src_clk) if (!src_rst && src_pulse) sent++;

  // Never more pulses out than in
  always @(posedge dst_clk) begin
    if (!dst_rst && dst_pulse) begin
      received++;
      if (received > sent) begin
        $error("%s: pulse %0d out before it was sent", NAME, received);
        errors++;
      end
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    sent = 0;
    received = 0;
    src_pulse = 1'b0;
    src_rst = 1'b1;
    dst_rst = 1'b1;
    repeat (6) @(posedge src_clk);
    src_rst <= 1'b0;
    @(posedge dst_clk);
    dst_rst <= 1'b0;
    repeat (6) @(posedge src_clk);

    // Random spacing, often at the minimum
    for (int n = 0; n < PULSES; n++) begin
      @(posedge src_clk);
      src_pulse <= 1'b1;
      @(posedge src_clk);
      src_pulse <= 1'b0;
      repeat (SPACING - 2 + (($urandom_range(2) == 0) ? 0 : $urandom_range(6))) @(posedge src_clk);
    end
    repeat (8) @(posedge src_clk);
    repeat (8) @(posedge dst_clk);
    if (received != sent) begin
      $error("%s: %0d pulses sent, %0d received", NAME, sent, received);
      errors++;
    end

    // A destination reset alone makes no pulse
    received = 0;
    sent = 0;
    @(posedge src_clk);
    src_pulse <= 1'b1;
    @(posedge src_clk);
    src_pulse <= 1'b0;
    repeat (8) @(posedge dst_clk);
    dst_rst <= 1'b1;
    repeat (4) @(posedge dst_clk);
    dst_rst <= 1'b0;
    repeat (8) @(posedge dst_clk);
    if (received != 1) begin
      $error("%s: %0d pulses around a destination reset, expected 1", NAME, received);
      errors++;
    end
    $display("%s: %0d pulses at spacing %0d or more, %0d errors", NAME, PULSES, SPACING, errors);
    done = 1'b1;
  end

endmodule

module common_sync_handshake_lane #(
    parameter string   NAME       = "handshake",
    parameter realtime SRC_PERIOD = 2.083ns,
    parameter realtime DST_PERIOD = 3.215ns,
    parameter int      WORDS      = 2000
) (
    output logic done,
    output int   errors
);

  localparam int WIDTH = 48;

  logic             src_clk;
  logic             src_rst;
  logic             src_valid;
  logic             src_ready;
  logic [WIDTH-1:0] src_data;
  logic             dst_clk;
  logic             dst_rst;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;

  logic [WIDTH-1:0] accepted   [$];
  int               delivered;
  int               last_index;
  logic             relaxed;

  initial src_clk = 1'b0;
  always #(SRC_PERIOD / 2) src_clk = !src_clk;
  initial begin
    dst_clk = 1'b0;
    #(DST_PERIOD / 5);
    forever #(DST_PERIOD / 2) dst_clk = !dst_clk;
  end

  eld_sync_handshake #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // Record accepted words and offer new ones
  always @(posedge src_clk) begin
    if (src_valid && src_ready) accepted.push_back(src_data);
    if (src_rst && src_ready) begin
      $error("%s: source ready during its reset", NAME);
      errors++;
    end
  end

  always @(negedge src_clk) begin
    if (!src_valid || src_ready) begin
      src_valid <= !src_rst && ($urandom_range(99) < 60);
      src_data  <= WIDTH'({$urandom(), $urandom()});
    end
  end

  // Each delivery is the next accepted word. Across a reset of one side
  // alone, a word may repeat or be dropped, but order holds.
  always @(posedge dst_clk) begin
    if (!dst_rst && dst_valid) begin
      int index;
      index = -1;
      if (!relaxed) begin
        if (last_index + 1 < accepted.size() && accepted[last_index+1] === dst_data) begin
          index = last_index + 1;
        end
      end else begin
        for (int i = (last_index < 0) ? 0 : last_index; i < accepted.size(); i++) begin
          if (accepted[i] === dst_data) begin
            index = i;
            break;
          end
        end
      end
      if (index < 0) begin
        $error("%s: delivered %h out of order or never accepted", NAME, dst_data);
        errors++;
      end else begin
        last_index = index;
      end
      delivered++;
    end
  end

  task automatic settle();
    force src_valid = 1'b0;
    repeat (20) @(posedge dst_clk);
    repeat (20) @(posedge src_clk);
    release src_valid;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    delivered = 0;
    last_index = -1;
    relaxed = 1'b0;
    src_valid = 1'b0;
    src_data = '0;
    src_rst = 1'b1;
    dst_rst = 1'b1;
    repeat (6) @(posedge src_clk);
    src_rst <= 1'b0;
    @(posedge dst_clk);
    dst_rst <= 1'b0;

    // Plain traffic: every word arrives once, in order
    wait (accepted.size() >= WORDS);
    settle();
    if (delivered != accepted.size() || last_index != accepted.size() - 1) begin
      $error("%s: %0d accepted, %0d delivered", NAME, accepted.size(), delivered);
      errors++;
    end
    if (dst_data !== accepted[$]) begin
      $error("%s: destination holds %h, last accepted %h", NAME, dst_data, accepted[$]);
      errors++;
    end
    $display("%s: %0d words delivered in order", NAME, delivered);

    // A reset of each side alone in mid-traffic
    relaxed = 1'b1;
    for (int round = 0; round < 40; round++) begin
      repeat ($urandom_range(30, 5)) @(posedge src_clk);
      if (round % 2 == 0) begin
        @(posedge dst_clk);
        dst_rst <= 1'b1;
        repeat ($urandom_range(6, 1)) @(posedge dst_clk);
        dst_rst <= 1'b0;
      end else begin
        @(posedge src_clk);
        src_rst <= 1'b1;
        repeat ($urandom_range(6, 1)) @(posedge src_clk);
        src_rst <= 1'b0;
      end
    end
    repeat (50) @(posedge src_clk);
    settle();
    if (dst_data !== accepted[$]) begin
      $error("%s: after resets the destination holds %h, last accepted %h", NAME, dst_data,
             accepted[$]);
      errors++;
    end
    $display("%s: %0d accepted, %0d delivered with resets, %0d errors", NAME, accepted.size(),
             delivered, errors);
    done = 1'b1;
  end

endmodule

module tb_common_sync;

  logic [3:0] done;
  int errors[4];
  int reset_errors;
  logic reset_done;

  common_sync_pulse_lane #(
      .NAME("pulse line to core"),
      .SRC_PERIOD(3.215ns),
      .DST_PERIOD(2.083ns)
  ) u_pulse_up (
      .done  (done[0]),
      .errors(errors[0])
  );
  common_sync_pulse_lane #(
      .NAME("pulse core to line"),
      .SRC_PERIOD(2.083ns),
      .DST_PERIOD(3.215ns)
  ) u_pulse_down (
      .done  (done[1]),
      .errors(errors[1])
  );
  common_sync_handshake_lane #(
      .NAME("handshake core to line"),
      .SRC_PERIOD(2.083ns),
      .DST_PERIOD(3.215ns)
  ) u_handshake_down (
      .done  (done[2]),
      .errors(errors[2])
  );
  common_sync_handshake_lane #(
      .NAME("handshake line to core"),
      .SRC_PERIOD(3.215ns),
      .DST_PERIOD(2.083ns)
  ) u_handshake_up (
      .done  (done[3]),
      .errors(errors[3])
  );

  // Reset synchronizer: asserts at once, releases after STAGES edges
  localparam int STAGES = 2;
  logic clk;
  logic rst_in;
  logic rst_out;

  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  eld_sync_reset #(
      .STAGES(STAGES)
  ) u_reset (
      .clk    (clk),
      .rst_in (rst_in),
      .rst_out(rst_out)
  );

  initial begin
    reset_errors = 0;
    reset_done = 1'b0;
    rst_in = 1'b1;
    repeat (4) @(posedge clk);
    for (int n = 0; n < 50; n++) begin
      #0.3ns;
      rst_in = 1'b0;
      for (int edge_count = 0; edge_count < STAGES; edge_count++) begin
        if (rst_out !== 1'b1) begin
          $error("reset released after %0d edges", edge_count);
          reset_errors++;
        end
        @(posedge clk);
        #0.01ns;
      end
      if (rst_out !== 1'b0) begin
        $error("reset not released after %0d edges", STAGES);
        reset_errors++;
      end
      repeat ($urandom_range(5)) @(posedge clk);
      repeat ($urandom_range(9, 1)) #0.1ns;
      rst_in = 1'b1;
      #0.05ns;
      if (rst_out !== 1'b1) begin
        $error("reset did not assert before a clock edge");
        reset_errors++;
      end
      repeat ($urandom_range(3, 1)) @(posedge clk);
    end
    $display("reset synchronizer: 50 pulses, %0d errors", reset_errors);
    reset_done = 1'b1;
  end

  initial begin
    int total;
    wait (&done === 1'b1 && reset_done === 1'b1);
    total = reset_errors;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule
