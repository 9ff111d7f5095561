// Round-robin arbiter

module eld_rng_round_robin #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [WIDTH-1:0] request,
    input  wire             enable,
    output wire [WIDTH-1:0] grant
);

  reg  [  WIDTH-1:0] turn_reg;
  wire [  WIDTH-1:0] turn_next;
  wire [2*WIDTH-1:0] doubled;
  wire [2*WIDTH-1:0] first;
  wire [  WIDTH-1:0] pick;

  // Take the first request at or after the turn, wrapping once
  assign doubled = {request, request} & ~({turn_reg, turn_reg} - 1'b1);
  assign first = doubled & ~(doubled - 1'b1);
  assign pick = first[WIDTH-1:0] | first[2*WIDTH-1:WIDTH];
  assign grant = enable ? pick : {WIDTH{1'b0}};

  // Move the turn past the lane served
  generate
    if (WIDTH > 1) begin : g_rotate
      assign turn_next = {grant[WIDTH-2:0], grant[WIDTH-1]};
    end else begin : g_single
      assign turn_next = grant;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= {{(WIDTH - 1) {1'b0}}, 1'b1};
    end else if (|grant) begin
      turn_reg <= turn_next;
    end
  end

endmodule
