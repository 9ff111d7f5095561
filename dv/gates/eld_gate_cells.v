// ASAP7 cells for two-state simulators

// The set-reset flip-flop of the reset synchronizers, which the kit models
// with a table that two-state simulators do not read. Both controls are
// active low and reset wins.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire RESETN,
    input wire SETN,
    input wire CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) begin
      QN <= 1'b1;
    end else if (!SETN) begin
      QN <= 1'b0;
    end else begin
      QN <= ~D;
    end
  end

endmodule
