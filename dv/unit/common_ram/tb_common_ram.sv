// RAM wrapper testbench

module common_ram_1rw_lane #(
    parameter string NAME  = "1rw",
    parameter int    DEPTH = 64,
    parameter int    WIDTH = 32,
    parameter int    OPS   = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model          [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              expected_known;

  eld_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom_range(1));
    return word;
  endfunction

  // Read data is due one cycle after the read and holds until the next one
  always @(posedge clk) begin
    if (expected_known && rdata !== expected) begin
      $error("%s: rdata %h, expected %h", NAME, rdata, expected);
      errors++;
    end
    if (en && !we) begin
      expected <= model[addr];
      expected_known <= 1'b1;
    end
    if (en && we) begin
      model[addr] <= wdata;
    end
  end

  task automatic operate(input logic write, input int address);
    @(negedge clk);
    en = 1'b1;
    we = write;
    addr = ADDR_W'(address);
    wdata = random_word();
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    expected_known = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill every word
    for (int a = 0; a < DEPTH; a++) operate(1'b1, a);
    $display("%s: filled %0d words", NAME, DEPTH);

    // Random reads, writes and idle cycles
    for (int n = 0; n < OPS; n++) begin
      automatic int kind = $urandom_range(99);
      if (kind < 15) begin
        @(negedge clk);
        en   = 1'b0;
        we   = 1'($urandom_range(1));
        addr = ADDR_W'($urandom_range(DEPTH - 1));
      end else begin
        operate(kind < 55, $urandom_range(DEPTH - 1));
      end
    end

    // Read back every word
    for (int a = 0; a < DEPTH; a++) operate(1'b0, a);
    @(negedge clk);
    en = 1'b0;
    repeat (2) @(negedge clk);
    $display("%s: %0d random operations, %0d errors", NAME, OPS, errors);
    done = 1'b1;
  end

endmodule

module common_ram_1r1w_lane #(
    parameter string NAME  = "1r1w",
    parameter int    DEPTH = 64,
    parameter int    WIDTH = 32,
    parameter int    OPS   = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model          [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              expected_known;
  int                collisions;

  eld_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom_range(1));
    return word;
  endfunction

  // A read of the word written on the same edge returns the old word
  always @(posedge clk) begin
    if (expected_known && rd_data !== expected) begin
      $error("%s: rd_data %h, expected %h", NAME, rd_data, expected);
      errors++;
    end
    if (rd_en) begin
      expected <= model[rd_addr];
      expected_known <= 1'b1;
      if (wr_en && wr_addr == rd_addr) collisions++;
    end
    if (wr_en) begin
      model[wr_addr] <= wr_data;
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    collisions = 0;
    expected_known = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;

    // Fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(a);
      wr_data = random_word();
    end
    $display("%s: filled %0d words", NAME, DEPTH);

    // Random traffic with frequent same-address collisions
    for (int n = 0; n < OPS; n++) begin
      @(negedge clk);
      wr_en   = ($urandom_range(99) < 50);
      rd_en   = ($urandom_range(99) < 60);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      rd_addr = ($urandom_range(99) < 25) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(negedge clk);
    if (collisions == 0) begin
      $error("%s: no same-address collisions were exercised", NAME);
      errors++;
    end
    $display("%s: %0d random operations, %0d collisions, %0d errors", NAME, OPS, collisions,
             errors);
    done = 1'b1;
  end

endmodule

module tb_common_ram;

  localparam int LANES = 8;

  logic clk;
  logic [LANES-1:0] done;
  int errors[LANES];

  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  // Behavioural sizes and each macro tiling
  common_ram_1rw_lane #(
      .NAME ("1rw 64x32 flops"),
      .DEPTH(64),
      .WIDTH(32)
  ) u_1rw_flops (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  common_ram_1rw_lane #(
      .NAME ("1rw 3000x39 2048x39 rows"),
      .DEPTH(3000),
      .WIDTH(39)
  ) u_1rw_large_rows (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  common_ram_1rw_lane #(
      .NAME ("1rw 2048x70 2048x39 columns"),
      .DEPTH(2048),
      .WIDTH(70)
  ) u_1rw_large_cols (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  common_ram_1rw_lane #(
      .NAME ("1rw 300x70 256x64 tiles"),
      .DEPTH(300),
      .WIDTH(70)
  ) u_1rw_small (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  common_ram_1r1w_lane #(
      .NAME ("1r1w 64x32 flops"),
      .DEPTH(64),
      .WIDTH(32)
  ) u_1r1w_flops (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  common_ram_1r1w_lane #(
      .NAME ("1r1w 128x64 one macro"),
      .DEPTH(128),
      .WIDTH(64)
  ) u_1r1w_single (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  common_ram_1r1w_lane #(
      .NAME ("1r1w 300x70 128x64 tiles"),
      .DEPTH(300),
      .WIDTH(70)
  ) u_1r1w_tiles (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );
  common_ram_1r1w_lane #(
      .NAME ("1r1w 17x8 flops"),
      .DEPTH(17),
      .WIDTH(8)
  ) u_1r1w_odd (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );

  // Each lane must have the intended implementation
  initial begin
    if (u_1rw_flops.u_dut.USE_MACRO || !u_1rw_large_rows.u_dut.USE_MACRO ||
        u_1rw_large_rows.u_dut.USE_SMALL || u_1rw_large_cols.u_dut.USE_SMALL ||
        !u_1rw_small.u_dut.USE_SMALL || u_1r1w_flops.u_dut.USE_MACRO ||
        !u_1r1w_single.u_dut.USE_MACRO || !u_1r1w_tiles.u_dut.USE_MACRO) begin
      $fatal(1, "TEST FAILED: a lane does not have the intended tiling");
    end
  end

  initial begin
    int total;
    wait (&done === 1'b1);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
