// Asynchronous FIFO

module eld_async_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 16,
    parameter STAGES = 2
) (
    input  wire             wr_clk,
    input  wire             wr_rst,
    input  wire             wr_flush,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_overflow,
    input  wire             rd_clk,
    input  wire             rd_rst,
    input  wire             rd_flush,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam PTR_W = ADDR_W + 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [PTR_W-1:0] FULL_COUNT = DEPTH_VALUE[PTR_W-1:0];
  localparam [PTR_W-1:0] ONE = 1;

  // Storage
  reg  [WIDTH-1:0] mem              [0:DEPTH-1];

  // Write side
  reg  [PTR_W-1:0] wr_ptr_bin_reg;
  reg  [PTR_W-1:0] wr_ptr_bin_next;
  reg  [PTR_W-1:0] wr_ptr_gray_reg;
  wire [PTR_W-1:0] wr_ptr_gray_next;
  reg              wr_full_reg;
  wire             wr_full_next;
  reg              wr_overflow_reg;
  wire             wr_overflow_next;
  wire [PTR_W-1:0] wr_rd_ptr_gray;
  wire [PTR_W-1:0] wr_rd_ptr_bin;
  wire             wr_accept;

  // Read side
  reg  [PTR_W-1:0] rd_ptr_bin_reg;
  reg  [PTR_W-1:0] rd_ptr_bin_next;
  reg  [PTR_W-1:0] rd_ptr_gray_reg;
  wire [PTR_W-1:0] rd_ptr_gray_next;
  reg              rd_empty_reg;
  wire             rd_empty_next;
  wire [PTR_W-1:0] rd_wr_ptr_gray;
  wire [PTR_W-1:0] rd_wr_ptr_bin;
  wire             rd_pop;

  function [PTR_W-1:0] bin_to_gray;
    input [PTR_W-1:0] bin;
    begin
      bin_to_gray = bin ^ (bin >> 1);
    end
  endfunction

  function [PTR_W-1:0] gray_to_bin;
    input [PTR_W-1:0] gray;
    integer i;
    begin
      gray_to_bin[PTR_W-1] = gray[PTR_W-1];
      for (i = PTR_W - 2; i >= 0; i = i - 1) begin
        gray_to_bin[i] = gray_to_bin[i+1] ^ gray[i];
      end
    end
  endfunction

  // A side in reset holds its pointers at zero, so reset both sides
  // together. To reset one side alone, assert the other side's flush within
  // STAGES + 1 of its cycles after that reset starts and hold it until the
  // reset ends, and make the reset last at least 3 * (STAGES + 1) cycles of
  // the slower clock. Words written while the read side flushes are dropped.

  // Cross the pointers
  eld_sync_vector #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_sync_rd_ptr (
      .clk(wr_clk),
      .d  (rd_ptr_gray_reg),
      .q  (wr_rd_ptr_gray)
  );

  eld_sync_vector #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_sync_wr_ptr (
      .clk(rd_clk),
      .d  (wr_ptr_gray_reg),
      .q  (rd_wr_ptr_gray)
  );

  assign wr_rd_ptr_bin = gray_to_bin(wr_rd_ptr_gray);
  assign rd_wr_ptr_bin = gray_to_bin(rd_wr_ptr_gray);

  // Advance the write pointer, or move it onto the read pointer to flush
  assign wr_ready = !wr_rst && !wr_flush && !wr_full_reg;
  assign wr_accept = wr_valid && wr_ready;

  always @(*) begin
    if (wr_flush) begin
      wr_ptr_bin_next = wr_rd_ptr_bin;
    end else if (wr_accept) begin
      wr_ptr_bin_next = wr_ptr_bin_reg + ONE;
    end else begin
      wr_ptr_bin_next = wr_ptr_bin_reg;
    end
  end

  assign wr_ptr_gray_next = bin_to_gray(wr_ptr_bin_next);
  assign wr_full_next = ((wr_ptr_bin_next - wr_rd_ptr_bin) == FULL_COUNT);

  // Drop a word offered while full and flag it
  assign wr_overflow_next = wr_valid && wr_full_reg && !wr_flush;

  always @(posedge wr_clk) begin
    if (wr_rst) begin
      wr_ptr_bin_reg <= {PTR_W{1'b0}};
      wr_ptr_gray_reg <= {PTR_W{1'b0}};
      wr_full_reg <= 1'b0;
      wr_overflow_reg <= 1'b0;
    end else begin
      wr_ptr_bin_reg <= wr_ptr_bin_next;
      wr_ptr_gray_reg <= wr_ptr_gray_next;
      wr_full_reg <= wr_full_next;
      wr_overflow_reg <= wr_overflow_next;
    end
  end

  // Store the word
  always @(posedge wr_clk) begin
    if (wr_accept) begin
      mem[wr_ptr_bin_reg[ADDR_W-1:0]] <= wr_data;
    end
  end

  assign wr_overflow = wr_overflow_reg;

  // Advance the read pointer, or move it onto the write pointer to flush
  assign rd_valid = !rd_rst && !rd_flush && !rd_empty_reg;
  assign rd_pop = rd_valid && rd_ready;

  always @(*) begin
    if (rd_flush) begin
      rd_ptr_bin_next = rd_wr_ptr_bin;
    end else if (rd_pop) begin
      rd_ptr_bin_next = rd_ptr_bin_reg + ONE;
    end else begin
      rd_ptr_bin_next = rd_ptr_bin_reg;
    end
  end

  assign rd_ptr_gray_next = bin_to_gray(rd_ptr_bin_next);
  assign rd_empty_next = (rd_ptr_gray_next == rd_wr_ptr_gray);

  always @(posedge rd_clk) begin
    if (rd_rst) begin
      rd_ptr_bin_reg <= {PTR_W{1'b0}};
      rd_ptr_gray_reg <= {PTR_W{1'b0}};
      rd_empty_reg <= 1'b1;
    end else begin
      rd_ptr_bin_reg <= rd_ptr_bin_next;
      rd_ptr_gray_reg <= rd_ptr_gray_next;
      rd_empty_reg <= rd_empty_next;
    end
  end

  // Show the head word
  assign rd_data = mem[rd_ptr_bin_reg[ADDR_W-1:0]];

endmodule
