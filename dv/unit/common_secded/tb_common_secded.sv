// SECDED encoder and decoder testbench

module common_secded_lane #(
    parameter int DATA_W       = 32,
    parameter int RANDOM_WORDS = 64,
    parameter int RANDOM_PAIRS = 20000
) (
    output logic done,
    output int   errors
);

  // Hamming bits from the definition: smallest r with 2**r >= DATA_W + r + 1
  function automatic int hamming_width();
    int r = 1;
    while ((1 << r) < DATA_W + r + 1) r++;
    return r;
  endfunction

  localparam int HAMMING_W = hamming_width();
  localparam int CHECK_W = HAMMING_W + 1;
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int LAST_POSITION = DATA_W + HAMMING_W;

  logic [DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [CODE_W-1:0] enc_codeword;
  logic [CODE_W-1:0] dec_codeword;
  logic [DATA_W-1:0] dec_data;
  logic dec_single;
  logic dec_double;
  logic [CHECK_W-1:0] dec_syndrome;

  // Position of each codeword bit in the Hamming numbering (0 is the overall bit)
  int position_of[CODE_W];

  eld_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data    (enc_data),
      .check   (enc_check),
      .codeword(enc_codeword)
  );

  eld_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .codeword    (dec_codeword),
      .data_out    (dec_data),
      .single_error(dec_single),
      .double_error(dec_double),
      .syndrome    (dec_syndrome)
  );

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] word = '0;
    for (int i = 0; i < DATA_W; i++) word[i] = 1'($urandom_range(1));
    return word;
  endfunction

  // Reference encoder: the XOR of the positions of all set bits must be zero
  // and the whole codeword must have even parity.
  function automatic logic [CODE_W-1:0] reference_encode(input logic [DATA_W-1:0] data);
    logic [CODE_W-1:0] codeword;
    int position_sum = 0;
    codeword = '0;
    codeword[DATA_W-1:0] = data;
    for (int i = 0; i < DATA_W; i++) if (data[i]) position_sum ^= position_of[i];
    for (int j = 0; j < HAMMING_W; j++) codeword[DATA_W+j] = position_sum[j];
    codeword[CODE_W-1] = ^codeword[CODE_W-2:0];
    return codeword;
  endfunction

  task automatic check_decode(input logic [CODE_W-1:0] sent, input logic [CODE_W-1:0] flips,
                              input string what);
    int flip_count = $countones(flips);
    int position_sum = 0;
    logic expect_single;
    logic expect_double;
    logic [DATA_W-1:0] expect_data;
    for (int b = 0; b < CODE_W; b++) if (flips[b]) position_sum ^= position_of[b];
    expect_single = (flip_count == 1);
    expect_double = (flip_count == 2);
    dec_codeword  = sent ^ flips;
    // A corrected word is the sent data; an uncorrectable one is passed through unchanged
    expect_data   = (flip_count <= 1) ? sent[DATA_W-1:0] : dec_codeword[DATA_W-1:0];
    #1;
    if (dec_single !== expect_single || dec_double !== expect_double ||
        dec_data !== expect_data ||
        dec_syndrome !== {1'(flip_count % 2), HAMMING_W'(position_sum)}) begin
      $error("DATA_W %0d %s: flips %h gave single %b double %b syndrome %h data %h", DATA_W, what,
             flips, dec_single, dec_double, dec_syndrome, dec_data);
      errors++;
    end
  endtask

  initial begin
    int position;
    int pairs;
    logic [CODE_W-1:0] sent;
    logic [CODE_W-1:0] flips;
    done = 1'b0;
    errors = 0;

    // Number the codeword bits
    position = 1;
    for (int i = 0; i < DATA_W; i++) begin
      while ((position & (position - 1)) == 0) position++;
      position_of[i] = position;
      position++;
    end
    for (int j = 0; j < HAMMING_W; j++) position_of[DATA_W+j] = 1 << j;
    position_of[CODE_W-1] = 0;
    if (position - 1 != LAST_POSITION) $fatal(1, "position numbering is inconsistent");

    if ($bits(enc_check) != CHECK_W || u_enc.CHECK_W != CHECK_W || u_dec.CHECK_W != CHECK_W) begin
      $error("DATA_W %0d: check width %0d, expected %0d", DATA_W, u_enc.CHECK_W, CHECK_W);
      errors++;
    end

    for (int word = 0; word < RANDOM_WORDS + 2; word++) begin
      enc_data = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
      #1;
      sent = reference_encode(enc_data);
      if (enc_codeword !== sent || enc_check !== sent[CODE_W-1:DATA_W]) begin
        $error("DATA_W %0d: encode(%h) = %h, expected %h", DATA_W, enc_data, enc_codeword, sent);
        errors++;
      end

      // Clean word, every single flip, every double flip for two words
      check_decode(sent, '0, "clean");
      for (int a = 0; a < CODE_W; a++) check_decode(sent, CODE_W'(1) << a, "single");
      if (word < 3) begin
        for (int a = 0; a < CODE_W; a++) begin
          for (int b = a + 1; b < CODE_W; b++) begin
            check_decode(sent, (CODE_W'(1) << a) | (CODE_W'(1) << b), "double");
          end
        end
      end
    end
    $display("DATA_W %0d: %0d words with all single flips, three with all double flips", DATA_W,
             RANDOM_WORDS + 2);

    // Random double flips
    for (pairs = 0; pairs < RANDOM_PAIRS; pairs++) begin
      automatic int a = $urandom_range(CODE_W - 1);
      automatic int b = $urandom_range(CODE_W - 2);
      if (b >= a) b++;
      enc_data = random_data();
      #1;
      sent = reference_encode(enc_data);
      check_decode(sent, (CODE_W'(1) << a) | (CODE_W'(1) << b), "random double");
    end
    $display("DATA_W %0d: %0d random double flips", DATA_W, RANDOM_PAIRS);

    // Forced-uncorrectable pattern of the tables
    enc_data = '0;
    #1;
    sent = reference_encode('0);
    check_decode(sent, CODE_W'(3), "forced pattern");
    if (!dec_double) begin
      $error("DATA_W %0d: encode(0) ^ 3 is not uncorrectable", DATA_W);
      errors++;
    end
    $display("DATA_W %0d: done, %0d errors", DATA_W, errors);
    done = 1'b1;
  end

endmodule

module tb_common_secded;

  logic done_32;
  logic done_96;
  logic done_218;
  int   errors_32;
  int   errors_96;
  int   errors_218;

  common_secded_lane #(
      .DATA_W(32)
  ) u_lane_32 (
      .done  (done_32),
      .errors(errors_32)
  );

  common_secded_lane #(
      .DATA_W(96)
  ) u_lane_96 (
      .done  (done_96),
      .errors(errors_96)
  );

  common_secded_lane #(
      .DATA_W(218)
  ) u_lane_218 (
      .done  (done_218),
      .errors(errors_218)
  );

  initial begin
    wait (done_32 === 1'b1 && done_96 === 1'b1 && done_218 === 1'b1);
    if (errors_32 + errors_96 + errors_218 != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
