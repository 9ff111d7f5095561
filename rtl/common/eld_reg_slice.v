// Register slice with a skid entry

module eld_reg_slice #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  wire             out_load;
  wire             push;

  // Both outputs come straight from flops, so neither side sees the other's logic
  assign s_ready  = !skid_valid_reg;
  assign m_valid  = out_valid_reg;
  assign m_data   = out_data_reg;
  assign out_load = m_ready || !out_valid_reg;
  assign push     = s_valid && !skid_valid_reg;

  // Load the output from the skid entry first, else from the input
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg  <= skid_valid_reg || s_valid;
      skid_valid_reg <= 1'b0;
    end else if (push) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
  end

  // Track the input while the skid entry is empty. Its enable then leaves out
  // m_ready, which arrives late from the consumer and fans out to every bit.
  always @(posedge clk) begin
    if (!skid_valid_reg) begin
      skid_data_reg <= s_data;
    end
  end

endmodule
