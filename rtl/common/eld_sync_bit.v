// Single-bit synchronizer

module eld_sync_bit #(
    parameter STAGES      = 2,
    parameter RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst,
    input  wire d,
    output wire q
);

  reg  [STAGES-1:0] sync_reg;
  wire [STAGES-1:0] sync_next;

  // Shift the input through the chain
  generate
    if (STAGES > 1) begin : g_chain
      assign sync_next = {sync_reg[STAGES-2:0], d};
    end else begin : g_single
      assign sync_next = d;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      sync_reg <= {STAGES{RESET_VALUE[0]}};
    end else begin
      sync_reg <= sync_next;
    end
  end

  assign q = sync_reg[STAGES-1];

endmodule
