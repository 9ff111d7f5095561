// Reset synchronizer

module eld_sync_reset #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_in,
    output wire rst_out
);

  reg  [STAGES-1:0] sync_reg;
  wire [STAGES-1:0] sync_next;

  // Shift zeros in after release
  generate
    if (STAGES > 1) begin : g_chain
      assign sync_next = {sync_reg[STAGES-2:0], 1'b0};
    end else begin : g_single
      assign sync_next = 1'b0;
    end
  endgenerate

  // This is the one asynchronous reset of the design. It asserts rst_out at
  // once and releases it STAGES edges after rst_in falls.
  always @(posedge clk or posedge rst_in) begin
    if (rst_in) begin
      sync_reg <= {STAGES{1'b1}};
    end else begin
      sync_reg <= sync_next;
    end
  end

  assign rst_out = sync_reg[STAGES-1];

endmodule
