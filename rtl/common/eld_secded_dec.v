// SECDED decoder

module eld_secded_dec #(
    parameter DATA_W  = 32,
    parameter CHECK_W = eld_secded_check_width(DATA_W)
) (
    input  wire [CHECK_W+DATA_W-1:0] codeword,
    output wire [        DATA_W-1:0] data_out,
    output wire                      single_error,
    output wire                      double_error,
    output wire [       CHECK_W-1:0] syndrome
);

  `include "eld_secded_width.vh"

  // Code construction as in eld_secded_enc
  localparam HAMMING_W = CHECK_W - 1;
  localparam integer LAST_POSITION_VALUE = DATA_W + HAMMING_W;
  localparam [HAMMING_W-1:0] LAST_POSITION = LAST_POSITION_VALUE[HAMMING_W-1:0];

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

  wire [   DATA_W-1:0] data;
  wire [HAMMING_W-1:0] hamming_in;
  wire [HAMMING_W-1:0] hamming;
  wire [HAMMING_W-1:0] position;
  wire                 parity_error;
  wire                 position_valid;

  assign data = codeword[DATA_W-1:0];
  assign hamming_in = codeword[DATA_W+:HAMMING_W];

  // Recompute the Hamming bits
  genvar check_index;
  generate
    for (check_index = 0; check_index < HAMMING_W; check_index = check_index + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = hamming_mask(check_index);
      assign hamming[check_index] = ^(data & MASK);
    end
  endgenerate

  // Locate the error
  assign position = hamming ^ hamming_in;
  assign parity_error = ^codeword;
  generate
    if (LAST_POSITION_VALUE < (2 ** HAMMING_W) - 1) begin : g_range
      assign position_valid = (position <= LAST_POSITION);
    end else begin : g_full_range
      assign position_valid = 1'b1;
    end
  endgenerate

  // An odd error count that points past the codeword has three or more flips
  assign single_error = parity_error && position_valid;
  assign double_error = (!parity_error && (position != {HAMMING_W{1'b0}})) || (parity_error && !position_valid);
  assign syndrome = {parity_error, position};

  // Correct one data bit
  genvar data_index;
  generate
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_correct
      localparam integer POSITION_VALUE = data_position(data_index);
      localparam [HAMMING_W-1:0] POSITION = POSITION_VALUE[HAMMING_W-1:0];
      assign data_out[data_index] = data[data_index] ^ (parity_error && (position == POSITION));
    end
  endgenerate

endmodule
