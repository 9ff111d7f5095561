// Multi-bit synchronizer for Gray-coded values

module eld_sync_vector #(
    parameter WIDTH  = 4,
    parameter STAGES = 2
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // Only one bit of d may change between samples, so every bit has its own
  // synchronizer and bus skew does not matter. The chains are not reset so
  // that a side leaving reset sees the other side's true value at once.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
      eld_sync_bit #(
          .STAGES     (STAGES),
          .RESET_VALUE(1'b0)
      ) u_sync (
          .clk(clk),
          .rst(1'b0),
          .d  (d[bit_index]),
          .q  (q[bit_index])
      );
    end
  endgenerate

endmodule
