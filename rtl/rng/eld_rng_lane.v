// Window response check, one lane

`include "eld_defs.vh"

module eld_rng_lane #(
    parameter ONUS_PER_PORT = 256
) (
    input wire                  clk,
    input wire                  rst,
    input wire [`ELD_EQD_W-1:0] eqd_target,

    // Window responses from the supervisor lane
    input wire                    s_win_valid,
    input wire [             1:0] s_win_kind,
    input wire [  `ELD_ONU_W-1:0] s_win_onu,
    input wire [`ELD_FRAME_W-1:0] s_win_frame,
    input wire [  `ELD_POS_W-1:0] s_win_delim,
    input wire [             3:0] s_win_index,
    input wire [            31:0] s_win_data,

    // Good discovery response waiting for the FIFO
    output wire                    disc_valid,
    input  wire                    disc_taken,
    output wire [            63:0] disc_sn,
    output wire [  `ELD_POS_W-1:0] disc_delim,
    output wire [`ELD_FRAME_W-1:0] disc_frame,
    output wire                    disc_overrun,

    // Equalization delay from a good ranging response
    output wire                  range_valid,
    input  wire                  range_taken,
    output wire [`ELD_ONU_W-1:0] range_onu,
    output wire [`ELD_EQD_W-1:0] range_eqd
);

  localparam integer ONU_MASK_VALUE = ONUS_PER_PORT - 1;
  localparam [`ELD_ONU_W-1:0] ONU_MASK = ONU_MASK_VALUE[`ELD_ONU_W-1:0];

  // Round trip is the delimiter position less the preamble and delimiter
  localparam [`ELD_POS_W-1:0] RESPONSE_HEAD = 16'd17;

  // Words held so far of the response under assembly
  localparam [1:0] HELD_NONE = 2'd0;
  localparam [1:0] HELD_ONE = 2'd1;
  localparam [1:0] HELD_TWO = 2'd2;

  localparam [3:0] INDEX_FIRST = 4'd0;
  localparam [3:0] INDEX_SECOND = 4'd1;
  localparam [3:0] INDEX_THIRD = 4'd2;

  reg  [             1:0] held_reg;
  reg  [             1:0] held_next;
  reg  [            31:0] word0_reg;
  reg  [            31:0] word1_reg;
  reg  [            15:0] crc_reg;
  reg  [            15:0] crc_next;

  reg                     disc_valid_reg;
  reg  [            63:0] disc_sn_reg;
  reg  [  `ELD_POS_W-1:0] disc_delim_reg;
  reg  [`ELD_FRAME_W-1:0] disc_frame_reg;
  reg                     disc_overrun_reg;
  reg                     range_valid_reg;
  reg  [  `ELD_ONU_W-1:0] range_onu_reg;
  reg  [  `ELD_EQD_W-1:0] range_eqd_reg;

  wire                    is_discovery;
  wire                    is_ranging;
  wire [            15:0] crc_final;
  wire                    crc_good;
  wire                    onu_match;
  wire                    disc_done;
  wire                    range_done;
  wire                    head_only;
  wire [    `ELD_EQD_W:0] eqd_wide;
  wire [  `ELD_EQD_W-1:0] eqd;

  // Advance the CRC by one bit, MSB first
  function [15:0] crc_bit;
    input [15:0] crc;
    input bit_in;
    begin
      crc_bit = {crc[14:0], 1'b0} ^ ((crc[15] ^ bit_in) ? `ELD_CRC16_POLY : 16'h0000);
    end
  endfunction

  // Advance the CRC over a whole word
  function [15:0] crc_word;
    input [15:0] crc;
    input [31:0] data;
    integer i;
    begin
      crc_word = crc;
      for (i = 31; i >= 0; i = i - 1) begin
        crc_word = crc_bit(crc_word, data[i]);
      end
    end
  endfunction

  // Advance the CRC over the upper half of a word
  function [15:0] crc_half;
    input [15:0] crc;
    input [15:0] data;
    integer i;
    begin
      crc_half = crc;
      for (i = 15; i >= 0; i = i - 1) begin
        crc_half = crc_bit(crc_half, data[i]);
      end
    end
  endfunction

  assign is_discovery = (s_win_kind == `ELD_WIN_DISCOVERY);
  assign is_ranging = (s_win_kind == `ELD_WIN_RANGING);

  // Close the CRC on the last word, which holds the received one in its lower half
  assign crc_final = crc_half(crc_reg, s_win_data[31:16]);
  assign crc_good = (crc_final == s_win_data[15:0]);
  assign onu_match = ((word0_reg[`ELD_ONU_W-1:0] & ONU_MASK) == (s_win_onu & ONU_MASK));

  assign disc_done = s_win_valid && is_discovery && (s_win_index == INDEX_THIRD) &&
      (held_reg == HELD_TWO) && crc_good;
  assign range_done = s_win_valid && is_ranging && (s_win_index == INDEX_SECOND) &&
      (held_reg == HELD_ONE) && crc_good && onu_match;

  // Assemble words in index order, starting again at every first word
  always @(*) begin
    held_next = held_reg;
    crc_next  = crc_reg;
    if (s_win_valid) begin
      held_next = HELD_NONE;
      if (s_win_index == INDEX_FIRST) begin
        held_next = HELD_ONE;
        crc_next  = crc_word(`ELD_CRC16_INIT, s_win_data);
      end else if (is_discovery && (s_win_index == INDEX_SECOND) && (held_reg == HELD_ONE)) begin
        held_next = HELD_TWO;
        crc_next  = crc_word(crc_reg, s_win_data);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      held_reg <= HELD_NONE;
    end else begin
      held_reg <= held_next;
    end
  end

  always @(posedge clk) begin
    crc_reg <= crc_next;
    if (s_win_valid && (s_win_index == INDEX_FIRST)) begin
      word0_reg <= s_win_data;
    end
    if (s_win_valid && (s_win_index == INDEX_SECOND)) begin
      word1_reg <= s_win_data;
    end
  end

  // Hold a good discovery response until the arbiter takes it
  always @(posedge clk) begin
    if (rst) begin
      disc_valid_reg   <= 1'b0;
      disc_overrun_reg <= 1'b0;
    end else begin
      disc_overrun_reg <= disc_done && disc_valid_reg && !disc_taken;
      if (disc_done) begin
        disc_valid_reg <= 1'b1;
      end else if (disc_taken) begin
        disc_valid_reg <= 1'b0;
      end
    end
  end

  // A response that finds the slot still full is dropped and counted, to keep
  // FIFO order per port. It needs responses closer together than a preamble.
  always @(posedge clk) begin
    if (disc_done && (!disc_valid_reg || disc_taken)) begin
      disc_sn_reg <= {word0_reg, word1_reg};
      disc_delim_reg <= s_win_delim;
      disc_frame_reg <= s_win_frame;
    end
  end

  // Saturate the equalization delay at zero, and the round trip too. Both
  // subtractions are folded into one sum of three terms to fit the cycle.
  assign head_only = (s_win_delim < RESPONSE_HEAD);
  assign eqd_wide = {1'b0, eqd_target} + {{(`ELD_EQD_W + 1 - `ELD_POS_W) {1'b0}}, RESPONSE_HEAD}
      - {{(`ELD_EQD_W + 1 - `ELD_POS_W) {1'b0}}, s_win_delim};
  assign eqd = head_only ? eqd_target : (eqd_wide[`ELD_EQD_W] ? {`ELD_EQD_W{1'b0}} : eqd_wide[`ELD_EQD_W-1:0]);

  // Hold a ranging result until the writer takes it; a newer one replaces it
  always @(posedge clk) begin
    if (rst) begin
      range_valid_reg <= 1'b0;
    end else if (range_done) begin
      range_valid_reg <= 1'b1;
    end else if (range_taken) begin
      range_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (range_done) begin
      range_onu_reg <= s_win_onu & ONU_MASK;
      range_eqd_reg <= eqd;
    end
  end

  assign disc_valid = disc_valid_reg;
  assign disc_sn = disc_sn_reg;
  assign disc_delim = disc_delim_reg;
  assign disc_frame = disc_frame_reg;
  assign disc_overrun = disc_overrun_reg;
  assign range_valid = range_valid_reg;
  assign range_onu = range_onu_reg;
  assign range_eqd = range_eqd_reg;

endmodule
