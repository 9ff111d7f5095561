// Asynchronous FIFO word order checker

module eld_async_fifo_order_checker #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 16,
    parameter int PTR_W  = 5,
    parameter int STAGES = 2
) (
    input logic             wr_clk,
    input logic             wr_rst,
    input logic             wr_flush,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst,
    input logic             rd_flush,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data
);

  localparam int SHADOW_DEPTH = 2 ** PTR_W;
  localparam int COUNT_W = PTR_W + 1;
  localparam int WAIT_LIMIT = STAGES + 1;
  localparam int WAIT_W = $clog2(WAIT_LIMIT + 2);
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  logic                    accept;
  logic                    pop;
  logic                    quiet;
  logic                    checking;
  logic [     COUNT_W-1:0] occupancy;
  logic [       WIDTH-1:0] expected;

  // Count accepted and popped words, each in its own domain. A reset or flush of
  // either side empties the FIFO, so it restarts that side's count. A word taken
  // while the read side resets or flushes may be dropped, so the order is not
  // followed again until the write side restarts.
  logic [     COUNT_W-1:0] accepted_reg;
  logic                    untracked_reg;
  logic [     COUNT_W-1:0] popped_reg;
  logic [       WIDTH-1:0] shadow_reg    [SHADOW_DEPTH];

  assign accept    = wr_valid && wr_ready;
  assign pop       = rd_valid && rd_ready;
  assign quiet     = !wr_rst && !rd_rst && !wr_flush && !rd_flush;
  assign checking  = quiet && !untracked_reg;
  assign occupancy = accepted_reg - popped_reg;
  assign expected  = shadow_reg[popped_reg[PTR_W-1:0]];

  always_ff @(posedge wr_clk) begin
    if (wr_rst || wr_flush) begin
      accepted_reg  <= '0;
      untracked_reg <= 1'b0;
    end else if (accept) begin
      accepted_reg <= accepted_reg + COUNT_W'(1);
      if (rd_rst || rd_flush) begin
        untracked_reg <= 1'b1;
      end
    end
  end

  always_ff @(posedge wr_clk) begin
    if (accept) begin
      shadow_reg[accepted_reg[PTR_W-1:0]] <= wr_data;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_rst || rd_flush) begin
      popped_reg <= '0;
    end else if (pop) begin
      popped_reg <= popped_reg + COUNT_W'(1);
    end
  end

  // Count the cycles each side waits while the other has already made way
  logic [WAIT_W-1:0] rd_wait_reg;
  logic [WAIT_W-1:0] wr_wait_reg;

  always_ff @(posedge rd_clk) begin
    if (checking && (occupancy != '0) && !rd_valid) begin
      rd_wait_reg <= (rd_wait_reg == WAIT_MAX) ? rd_wait_reg : rd_wait_reg + WAIT_W'(1);
    end else begin
      rd_wait_reg <= '0;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (checking && (occupancy < COUNT_W'(DEPTH)) && !wr_ready) begin
      wr_wait_reg <= (wr_wait_reg == WAIT_MAX) ? wr_wait_reg : wr_wait_reg + WAIT_W'(1);
    end else begin
      wr_wait_reg <= '0;
    end
  end

`ifdef FORMAL

  // Check every state of both domains
  always_comb begin
    if (checking) begin
      assert (occupancy <= COUNT_W'(DEPTH));
      if (accept) assert (occupancy < COUNT_W'(DEPTH));
      if (rd_valid) assert (occupancy != '0);
      if (rd_valid) assert (rd_data == expected);
      assert (rd_wait_reg <= WAIT_W'(WAIT_LIMIT));
      assert (wr_wait_reg <= WAIT_W'(WAIT_LIMIT));
    end
  end

  // Show a full FIFO, a pop of the last word of a full FIFO and both waits at the limit
  always_comb begin
    if (checking) begin
      cover (occupancy == COUNT_W'(DEPTH) && accepted_reg == COUNT_W'(DEPTH + 1));
      cover (pop && occupancy == COUNT_W'(1) && popped_reg == COUNT_W'(2 * DEPTH - 1));
      cover (rd_wait_reg == WAIT_W'(WAIT_LIMIT));
      cover (wr_wait_reg == WAIT_W'(WAIT_LIMIT));
    end
  end

`else

  // Never more than DEPTH words held, and no word taken into a full FIFO
  a_no_overflow_wr :
  assert property (@(posedge wr_clk) disable iff (!checking) occupancy <= COUNT_W'(DEPTH));
  a_no_overflow_rd :
  assert property (@(posedge rd_clk) disable iff (!checking) occupancy <= COUNT_W'(DEPTH));
  a_accept_room :
  assert property (@(posedge wr_clk) disable iff (!checking) accept |-> occupancy < COUNT_W'(DEPTH));

  // No word shown from an empty FIFO
  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!checking) rd_valid |-> occupancy != '0);

  // The head word is the oldest one not yet popped
  a_order :
  assert property (@(posedge rd_clk) disable iff (!checking) rd_valid |-> rd_data == expected);

  // Each side moves within STAGES + 1 of its own cycles once the other has
  a_rd_progress :
  assert property (@(posedge rd_clk) disable iff (!checking) rd_wait_reg <= WAIT_W'(WAIT_LIMIT));
  a_wr_progress :
  assert property (@(posedge wr_clk) disable iff (!checking) wr_wait_reg <= WAIT_W'(WAIT_LIMIT));

  // Count the checked pops for the test log
  int unsigned checked_count = 0;

  always_ff @(posedge rd_clk) begin
    if (checking && pop) begin
      checked_count <= checked_count + 1;
    end
  end

  final begin
    if (checked_count > 0) begin
      $display("%m: %0d pops checked in order", checked_count);
    end
  end

`endif

endmodule

bind eld_async_fifo eld_async_fifo_order_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .PTR_W (PTR_W),
    .STAGES(STAGES)
) u_order_checker (
    .wr_clk  (wr_clk),
    .wr_rst  (wr_rst),
    .wr_flush(wr_flush),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_clk  (rd_clk),
    .rd_rst  (rd_rst),
    .rd_flush(rd_flush),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data)
);
