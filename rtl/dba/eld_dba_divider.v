// Restoring divider, one quotient bit per cycle

module eld_dba_divider #(
    parameter DIVIDEND_W = 16,
    parameter DIVISOR_W  = 18
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  start,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [ DIVISOR_W-1:0] divisor,
    output wire                  done,
    output wire [DIVIDEND_W-1:0] quotient
);

  localparam STEP_W = $clog2(DIVIDEND_W + 1);
  localparam integer DIVIDEND_VALUE = DIVIDEND_W;
  localparam [STEP_W-1:0] STEP_COUNT = DIVIDEND_VALUE[STEP_W-1:0];
  localparam [STEP_W-1:0] ONE_STEP = 1;

  reg  [    STEP_W-1:0] steps_reg;
  reg                   done_reg;
  reg  [ DIVISOR_W-1:0] remainder_reg;
  reg  [DIVIDEND_W-1:0] quotient_reg;
  reg  [ DIVISOR_W-1:0] divisor_reg;
  wire [   DIVISOR_W:0] shifted;
  wire [   DIVISOR_W:0] trial;
  wire                  fits;

  // Bring down the next dividend bit and try the divisor
  assign shifted = {remainder_reg, quotient_reg[DIVIDEND_W-1]};
  assign trial = shifted - {1'b0, divisor_reg};
  assign fits = !trial[DIVISOR_W];

  always @(posedge clk) begin
    if (rst) begin
      steps_reg <= {STEP_W{1'b0}};
      done_reg  <= 1'b0;
    end else if (start) begin
      steps_reg <= STEP_COUNT;
      done_reg  <= 1'b0;
    end else if (steps_reg != {STEP_W{1'b0}}) begin
      steps_reg <= steps_reg - ONE_STEP;
      done_reg  <= (steps_reg == ONE_STEP);
    end
  end

  always @(posedge clk) begin
    if (start) begin
      remainder_reg <= {DIVISOR_W{1'b0}};
      quotient_reg  <= dividend;
      divisor_reg   <= divisor;
    end else if (steps_reg != {STEP_W{1'b0}}) begin
      remainder_reg <= fits ? trial[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
      quotient_reg  <= {quotient_reg[DIVIDEND_W-2:0], fits};
    end
  end

  assign done = done_reg;
  assign quotient = quotient_reg;

endmodule
