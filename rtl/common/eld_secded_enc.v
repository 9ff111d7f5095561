// SECDED encoder

module eld_secded_enc #(
    parameter DATA_W  = 32,
    parameter CHECK_W = eld_secded_check_width(DATA_W)
) (
    input  wire [        DATA_W-1:0] data,
    output wire [       CHECK_W-1:0] check,
    output wire [CHECK_W+DATA_W-1:0] codeword
);

  `include "eld_secded_width.vh"

  // Extended Hamming code. Codeword positions 1 to DATA_W + HAMMING_W hold
  // Hamming bit j at position 2**j and the data bits in order at the other
  // positions. Check bit HAMMING_W is the parity of all data and Hamming
  // bits, so every codeword has even parity.
  localparam HAMMING_W = CHECK_W - 1;

  function integer data_position;
    input integer data_index;
    integer position;
    integer count;
    begin
      data_position = 0;
      count = 0;
      for (position = 1; position <= DATA_W + HAMMING_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == data_index) begin
            data_position = position;
          end
          count = count + 1;
        end
      end
    end
  endfunction

  function [DATA_W-1:0] hamming_mask;
    input integer check_index;
    integer data_index;
    begin
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin
        hamming_mask[data_index] = ((data_position(data_index) >> check_index) & 1) != 0;
      end
    end
  endfunction

  wire [HAMMING_W-1:0] hamming;
  wire                 overall;

  // Compute the Hamming bits
  genvar check_index;
  generate
    for (check_index = 0; check_index < HAMMING_W; check_index = check_index + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = hamming_mask(check_index);
      assign hamming[check_index] = ^(data & MASK);
    end
  endgenerate

  // Add the overall parity
  assign overall = ^{data, hamming};

  assign check = {overall, hamming};
  assign codeword = {check, data};

endmodule
