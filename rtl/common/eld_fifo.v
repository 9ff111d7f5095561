// Show-ahead synchronous FIFO

module eld_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam FLOPS_MAX_BITS = 4096;

  generate
    if ((WIDTH * DEPTH) <= FLOPS_MAX_BITS) begin : g_flops
      eld_fifo_flops #(
          .WIDTH  (WIDTH),
          .DEPTH  (DEPTH),
          .COUNT_W(COUNT_W)
      ) u_fifo (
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
    end else begin : g_ram
      eld_fifo_ram #(
          .WIDTH  (WIDTH),
          .DEPTH  (DEPTH),
          .COUNT_W(COUNT_W)
      ) u_fifo (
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
    end
  endgenerate

endmodule
