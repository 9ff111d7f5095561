// Window response check, one lane

`include "eld_defs.vh"

module eld_rng_lane #(
    parameter ONUS_PER_PORT = 256
) (
    input wire                  clk,
    input wire                  rst,
    input wire [`ELD_EQD_W-1:0] eqd_target,

    // Good discovery responses from the supervisor lane
    input wire                    s_disc_valid,
    input wire [            63:0] s_disc_sn,
    input wire [  `ELD_POS_W-1:0] s_disc_xr,
    input wire [`ELD_FRAME_W-1:0] s_disc_frame,

    // Ranged ONUs from the supervisor lane
    input wire                  s_range_valid,
    input wire [`ELD_ONU_W-1:0] s_range_onu,
    input wire [`ELD_POS_W-1:0] s_range_xr,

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

  reg                     disc_valid_reg;
  reg  [            63:0] disc_sn_reg;
  reg  [  `ELD_POS_W-1:0] disc_delim_reg;
  reg  [`ELD_FRAME_W-1:0] disc_frame_reg;
  reg                     disc_overrun_reg;
  reg                     range_valid_reg;
  reg  [  `ELD_ONU_W-1:0] range_onu_reg;
  reg  [  `ELD_EQD_W-1:0] range_eqd_reg;

  wire                    head_only;
  wire [    `ELD_EQD_W:0] eqd_wide;
  wire [  `ELD_EQD_W-1:0] eqd;

  // Hold a good discovery response until the arbiter takes it
  always @(posedge clk) begin
    if (rst) begin
      disc_valid_reg   <= 1'b0;
      disc_overrun_reg <= 1'b0;
    end else begin
      disc_overrun_reg <= s_disc_valid && disc_valid_reg && !disc_taken;
      if (s_disc_valid) begin
        disc_valid_reg <= 1'b1;
      end else if (disc_taken) begin
        disc_valid_reg <= 1'b0;
      end
    end
  end

  // A response that finds the slot still full is dropped and counted, to keep
  // FIFO order per port. It needs responses closer together than a preamble.
  always @(posedge clk) begin
    if (s_disc_valid && (!disc_valid_reg || disc_taken)) begin
      disc_sn_reg <= s_disc_sn;
      disc_delim_reg <= s_disc_xr;
      disc_frame_reg <= s_disc_frame;
    end
  end

  // Saturate the equalization delay at zero, and the round trip too. Both
  // subtractions are folded into one sum of three terms to fit the cycle.
  assign head_only = (s_range_xr < RESPONSE_HEAD);
  assign eqd_wide = {1'b0, eqd_target} + {{(`ELD_EQD_W + 1 - `ELD_POS_W) {1'b0}}, RESPONSE_HEAD}
      - {{(`ELD_EQD_W + 1 - `ELD_POS_W) {1'b0}}, s_range_xr};
  assign eqd = head_only ? eqd_target : (eqd_wide[`ELD_EQD_W] ? {`ELD_EQD_W{1'b0}} : eqd_wide[`ELD_EQD_W-1:0]);

  // Hold a ranging result until the writer takes it; a newer one replaces it
  always @(posedge clk) begin
    if (rst) begin
      range_valid_reg <= 1'b0;
    end else if (s_range_valid) begin
      range_valid_reg <= 1'b1;
    end else if (range_taken) begin
      range_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_range_valid) begin
      range_onu_reg <= s_range_onu & ONU_MASK;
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
