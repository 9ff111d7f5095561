// Asynchronous FIFO proof

module eld_async_fifo_formal #(
    parameter int WIDTH  = 4,
    parameter int DEPTH  = 4,
    parameter int STAGES = 2
) (
    input logic             wr_clk,
    input logic             rd_clk,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_ready
);

  logic             rst;
  logic             wr_ready;
  logic             wr_overflow;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;

  eld_async_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .STAGES(STAGES)
  ) u_fifo (
      .wr_clk     (wr_clk),
      .wr_rst     (rst),
      .wr_flush   (1'b0),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_overflow(wr_overflow),
      .rd_clk     (rd_clk),
      .rd_rst     (rst),
      .rd_flush   (1'b0),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data)
  );

  // Reset both sides together until each side's synchronizers have taken STAGES + 1
  // samples of the other side's cleared pointer. This is what the FIFO's rule of
  // 3 * (STAGES + 1) cycles of the slower clock provides. The clocks are free inputs,
  // so every ratio and phase between them is covered.
  localparam int RESET_EDGES = STAGES + 1;

  logic       wr_seen_reg = 1'b0;
  logic       rd_seen_reg = 1'b0;
  logic [2:0] wr_edges_reg = '0;
  logic [2:0] rd_edges_reg = '0;

  always_ff @(posedge wr_clk) begin
    wr_seen_reg <= 1'b1;
    if (rd_seen_reg && (wr_edges_reg != 3'(RESET_EDGES))) wr_edges_reg <= wr_edges_reg + 3'd1;
  end

  always_ff @(posedge rd_clk) begin
    rd_seen_reg <= 1'b1;
    if (wr_seen_reg && (rd_edges_reg != 3'(RESET_EDGES))) rd_edges_reg <= rd_edges_reg + 3'd1;
  end

  assign rst = (wr_edges_reg != 3'(RESET_EDGES)) || (rd_edges_reg != 3'(RESET_EDGES));

endmodule
